// S-mode code without translation at the top of a PMP region that ends at a page boundary.
// The page ends in the lower half of a 32-bit addi, so only its upper half is outside the
// region and the addi must fault with an access fault on its second half.

#include "case_sv39.h"

#define REGION_END 0x80033000
#define CODE_START 0x80032000
#define GROUPS 255
#define SUM (GROUPS * 7 + 6)
#define FAULT_PC (REGION_END - 2)
#define LAST_PC (REGION_END - 4)
#define CAUSE_FETCH_ACCESS 1
#define PMP_TOR_RWX 0x0f

  .text
  .globl main
  .globl case_fault_trap
  .globl case_fault_after
  .set case_fault_after, LAST_PC
  .balign 4
main:
  la t0, case_fault_trap
  csrw mtvec, t0

  // S-mode may use everything below the region end and nothing above it
  li t0, REGION_END >> 2
  csrw pmpaddr0, t0
  li t0, PMP_TOR_RWX
  csrw pmpcfg0, t0
  csrw satp, zero

  mret_to_s CODE_START
  li s1, 0
  mret

  .balign 4
case_fault_trap:
  csrr t0, mcause
  li t1, CAUSE_FETCH_ACCESS
  bne t0, t1, 1f
  li t1, FAULT_PC
  csrr t0, mepc
  bne t0, t1, 1f
  li t1, SUM
  bne s1, t1, 1f
  li a0, 0
  j lk_exit
1:
  li a0, 1
  j lk_exit

  // Straight-line code filling the page, mixed widths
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
  .option pop
