// Each round flushes the ITLB, walks pages 0 and 1 again, and then runs in page 1 across three
// sfence.vma that name neither page: page 2 by address, ASID 6, and both. Page 1 must keep
// hitting after each of them. The testbench is told the operand values.

#include "case_sv39.h"

#define ROUNDS 60
#define PT_BASE 0x80040000
#define ROOT PT_BASE
#define MID (PT_BASE + 0x1000)
#define LEAF (PT_BASE + 0x2000)
#define PAGE0_PA 0x80031000
#define PAGE1_PA 0x80030000

#define ASID 5
#define OTHER_ASID 6

#define PAGE0 0x40600000
#define PAGE1 0x40601000
#define PAGE2 0x40602000
#define LOOP_OFFSET 0x100

  .option norvc
  .option norelax

  .macro page1_work
  .rept 6
  addi s1, s1, 1
  .endr
  .endm

  .text
  .globl main
  .balign 4
main:
  sv39_on SV39_SATP(ASID, ROOT)
  mret_to_s PAGE0
  mret

  // Page 0: setup, then one full flush per round
  .section .vm_page0, "ax"
  li s0, ROUNDS
  li s1, 0
  li s5, PAGE1
  li s6, OTHER_ASID
  li s7, PAGE2
  j round

  .org LOOP_OFFSET
round:
  sfence.vma zero, zero
  addi s1, s1, 1
  jr s5

  // Page 1: three sfence.vma that spare it
  .section .vm_page1, "ax"
  page1_work
  sfence.vma s7, zero
  page1_work
  sfence.vma zero, s6
  page1_work
  sfence.vma s7, s6
  page1_work
  addi s0, s0, -1
  beqz s0, 1f
  li t0, PAGE0 + LOOP_OFFSET
  jr t0

  // 25 additions per round
1:
  li t0, ROUNDS * 25
  sub a0, s1, t0
  li a7, LK_SYS_EXIT
  ecall

  .section .vm_pt, "a"
  .balign 4096
  // root, VPN[2] 1
  .skip 8
  .quad PTE(MID, PTE_V)
  .skip 510 * 8
  // middle table, VPN[1] 3
  .skip 3 * 8
  .quad PTE(LEAF, PTE_V)
  .skip 508 * 8
  // leaf table: pages 0 and 1, page 2 left unmapped
  .quad PTE(PAGE0_PA, LEAF_RX)
  .quad PTE(PAGE1_PA, LEAF_RX)
  .skip 510 * 8
