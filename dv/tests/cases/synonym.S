// Eight virtual pages on one physical code page. Each jump goes to the next instruction pair
// through the next page, so every line is fetched through all eight pages, four of them
// indexing other cache sets (synonyms) and four the same set. fence.i makes every round cold
// while the predictor, which has learned the jumps, runs ahead into the misses.

#include "case_sv39.h"

#define ROUNDS 60
#define CHUNKS 64
#define PAGES 8
#define PT_BASE 0x80040000
#define ROOT PT_BASE
#define MID (PT_BASE + 0x1000)
#define LEAF (PT_BASE + 0x2000)
#define CODE_PA 0x80031000

#define ASID 7
#define SATP SV39_SATP(ASID, ROOT)

#define PAGE0 0x40600000

  .option norvc
  .option norelax

  .text
  .globl main
  .balign 4
main:
  sv39_on SATP
  mret_to_s PAGE0
  mret

  .section .vm_page0, "ax"
  li s0, ROUNDS
  li s1, 0
  j chunks

  // chunk i runs in page i mod 8 and jumps to chunk i+1 one page up, or back to page 0
  .org 0x100
chunks:
  .set chunk, 0
  .rept CHUNKS
  addi s1, s1, 1
  .if (chunk % PAGES) == PAGES - 1
  jal x0, . + 4 - (PAGES - 1) * 0x1000
  .else
  jal x0, . + 4 + 0x1000
  .endif
  .set chunk, chunk + 1
  .endr

  addi s0, s0, -1
  fence.i
  bnez s0, chunks
  li a0, 0
  li a7, LK_SYS_EXIT
  ecall

  .section .vm_pt, "a"
  .balign 4096
  .skip 8
  .quad PTE(MID, PTE_V)
  .skip 510 * 8
  .skip 3 * 8
  .quad PTE(LEAF, PTE_V)
  .skip 508 * 8
  .rept PAGES
  .quad PTE(CODE_PA, LEAF_RX)
  .endr
  .skip (512 - PAGES) * 8
