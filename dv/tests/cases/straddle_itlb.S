// Straight-line S-mode code over eight 4 KiB pages, each page ending in the lower half of a
// 32-bit addi. The next page is first touched by that upper half, so its ITLB miss falls on
// the second half only, while the first half's page is in use. sfence.vma empties the ITLB
// before every round.

#include "case_sv39.h"

#define ROUNDS 3
#define PAGES 8
#define GROUPS 255
#define PT_BASE 0x80040000
#define ROOT PT_BASE
#define MID (PT_BASE + 0x1000)
#define LEAF (PT_BASE + 0x2000)
#define CHAIN_PA 0x80200000
#define CHAIN_VA 0x40000000

#define ASID 9
#define SATP SV39_SATP(ASID, ROOT)

  .option rvc
  .option norelax

  .text
  .globl main
  .balign 4
main:
  sv39_on SATP
  mret_to_s CHAIN_VA
  mret

  .section .vm_mega, "ax"
chain:
  li s0, ROUNDS
  li s1, 0
  j round
round:
  sfence.vma zero, zero
  j pages
  .balign 4096
pages:
  c.nop
  .rept PAGES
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
  // at page offset 0xffe, its upper half on the next page
  addi s1, s1, 5
  .option rvc
  .endr

  addi s0, s0, -1
  bnez s0, round
  li a0, 0
  li a7, LK_SYS_EXIT
  ecall

  .section .vm_pt, "a"
  .balign 4096
  .skip 8
  .quad PTE(MID, PTE_V)
  .skip 510 * 8
  .quad PTE(LEAF, PTE_V)
  .skip 511 * 8
  .set page, 0
  .rept PAGES + 2
  .quad PTE(CHAIN_PA + page * 0x1000, LEAF_RX)
  .set page, page + 1
  .endr
  .skip (512 - PAGES - 2) * 8
