// satp switched between two roots of one ASID that map page 1 to different code. Page 1 has
// just been fetched, so after each switch only the sfence.vma that follows takes its old
// translation out of the ITLB. That sfence.vma names page 1 by address, by ASID or by both,
// in turn. The testbench is told the operand values, so it sends them as they are.

#include "case_sv39.h"

#define ROUNDS 90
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
#define LOOP_OFFSET 0x100

  .option norvc
  .option norelax

  .text
  .globl main
  .balign 4
main:
  sv39_on SATP(ROOT_OLD)
  mret_to_s PAGE0
  mret

  // Page 0: setup, a first pass through page 1, then the switch loop
  .section .vm_page0, "ax"
  li s0, ROUNDS
  li s1, 0
  li s2, 0
  li s3, SATP(ROOT_OLD)
  li s4, SATP(ROOT_NEW)
  li s5, PAGE1
  li s6, ASID
  jr s5

  .org LOOP_OFFSET
switch_loop:
  mv t0, s3
  mv s3, s4
  mv s4, t0
  csrw satp, s3

  // s2 counts 0, 1, 2: by address, by ASID, by both
  addi s2, s2, 1
  li t1, 3
  bltu s2, t1, 1f
  li s2, 0
1:
  beqz s2, by_address
  addi t1, s2, -1
  beqz t1, by_asid
  sfence.vma s5, s6
  jr s5
by_address:
  sfence.vma s5, zero
  jr s5
by_asid:
  sfence.vma zero, s6
  jr s5

#include "case_two_roots.h"
