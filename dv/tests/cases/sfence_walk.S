// satp switched between two roots of one ASID that map page 1 to different code. The switch
// and its sfence.vma sit at the end of page 0, so fetch runs into page 1 and walks it under
// the old root before the write retires. That walk must never serve the code after the
// sfence.vma, whether it answers before, with or after it.

#include "case_sv39.h"

#define ROUNDS 96
#define RAM_BASE 0x80000000
#define PT_BASE 0x80040000
#define ROOT_OLD PT_BASE
#define ROOT_NEW (PT_BASE + 0x1000)
#define MID_OLD (PT_BASE + 0x2000)
#define MID_NEW (PT_BASE + 0x3000)
#define LEAF_OLD (PT_BASE + 0x4000)
#define LEAF_NEW (PT_BASE + 0x5000)
#define PAGE0_PA 0x80031000
#define PAGE1_OLD_PA 0x80030000
#define PAGE1_NEW_PA 0x80032000

#define ASID 5
#define SATP(root) SV39_SATP(ASID, root)

#define PAGE0 0x40600000
#define PAGE1 0x40601000
#define LOOP_OFFSET 0xf00

  .option norvc
  .option norelax

  .text
  .globl main
  .balign 4
main:
  // Sv39 on the old root, then S-mode in page 0
  sv39_on SATP(ROOT_OLD)
  mret_to_s PAGE0
  mret

  // Page 0: setup, then the switch loop at the end of the page
  .section .vm_page0, "ax"
page0_start:
  li s0, ROUNDS
  li s1, 0
  li s3, SATP(ROOT_NEW)
  li s4, SATP(ROOT_OLD)
  li s5, PAGE1
  j switch_loop

  .org LOOP_OFFSET
switch_loop:
  // page 1 out of the ITLB, so the run-ahead fetch below has to walk it
  sfence.vma s5, zero
  mv t0, s3
  mv s3, s4
  mv s4, t0
  csrw satp, s3
  .rept (0x1000 - 4 - LOOP_OFFSET - 20) / 4
  nop
  .endr
  sfence.vma zero, zero

#include "case_two_roots.h"
