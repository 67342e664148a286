// S-mode code in the last 4 KiB page of the lower half of Sv39 that runs off its end

#include "case_sv39.h"

#define PT_BASE 0x80040000
#define ROOT PT_BASE
#define MID (PT_BASE + 0x1000)
#define LEAF (PT_BASE + 0x2000)
#define CODE_PA 0x80032000
#define RAM_BASE 0x80000000

#define ASID 3
#define SATP SV39_SATP(ASID, ROOT)

#define TOP_PAGE 0x3ffffff000
#define PAGE_END 0x4000000000
#define CAUSE_FETCH_PAGE 12

// With STRADDLE the page ends in the lower half of an addi, so that instruction faults
#ifdef STRADDLE
#define FAULT_PC (PAGE_END - 2)
#define LAST_PC (PAGE_END - 4)
#define GROUPS 255
#define SUM (GROUPS * 7 + 6)
#else
#define FAULT_PC PAGE_END
#define LAST_PC (PAGE_END - 2)
#define GROUPS 256
#define SUM (GROUPS * 7)
#endif

  .text
  .globl main
  .globl case_fault_trap
  .globl case_fault_after
  .set case_fault_after, LAST_PC
  .balign 4
main:
  la t0, case_fault_trap
  csrw mtvec, t0

  sv39_on SATP

  // S-mode at the start of the top page
  mret_to_s TOP_PAGE
  li s1, 0
  mret

  // The instruction at FAULT_PC must trap with an instruction page fault on PAGE_END
  .balign 4
case_fault_trap:
  csrr t0, mcause
  li t1, CAUSE_FETCH_PAGE
  bne t0, t1, 1f
  li t1, FAULT_PC
  csrr t0, mepc
  bne t0, t1, 1f
  li t1, PAGE_END
  csrr t0, mtval
  bne t0, t1, 1f
  li t1, SUM
  bne s1, t1, 1f
  li a0, 0
  j lk_exit
1:
  li a0, 1
  j lk_exit

  // Straight-line code filling the page, mixed widths, the last instruction compressed
  .section .vm_alt, "ax"
  .option push
  .option rvc
  .option norelax
  .rept GROUPS
  .option norvc
  addi s1, s1, 1
  .option rvc
  c.addi s1, 1
  c.addi s1, 1
  .option norvc
  addi s1, s1, 2
  .option rvc
  c.addi s1, 1
  c.addi s1, 1
  .endr
#ifdef STRADDLE
  .option norvc
  addi s1, s1, 1
  .option rvc
  c.addi s1, 1
  c.addi s1, 1
  .option norvc
  addi s1, s1, 2
  .option rvc
  c.addi s1, 1
  // lower half of addi s1, s1, 1
  .2byte 0x8493
#endif
  .option pop

  // Root entry 256 holds a 1 GiB leaf, so a fetch at PAGE_END that skipped the canonical
  // check would translate through VPN[2] = 256 instead of faulting
  .section .vm_pt, "a"
  .balign 4096
  .skip 255 * 8
  .quad PTE(MID, PTE_V)
  .quad PTE(RAM_BASE, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
  .skip (512 - 257) * 8
  .skip 511 * 8
  .quad PTE(LEAF, PTE_V)
  .skip 511 * 8
  .quad PTE(CODE_PA, PTE_V | PTE_R | PTE_X | PTE_A)
