// Forward branches, each seen once, taken from the last word of a cold line into the middle
// of the next one. The fall-through and the prefetched lines behind it are refilled for the
// squashed path, and the redirected fetch then runs through those same lines.
//
// With SV39 the chunks run in S-mode at 0x4000_0000 on 4 KiB pages that map them to their load
// address 0x8020_0000, so every fill is for a translated line, and every 32 chunks the code
// crosses into a page that needs an L2 TLB walk.

#define CHUNKS 200

#ifdef SV39
#include "case_sv39.h"

#define PT_BASE 0x80040000
#define ROOT PT_BASE
#define MID (PT_BASE + 0x1000)
#define LEAF (PT_BASE + 0x2000)
#define CODE_VA 0x40000000
#define CODE_PA 0x80200000
#define CODE_PAGES 8
#define ASID 4
#define SATP SV39_SATP(ASID, ROOT)
#endif

  .option norvc
  .option norelax

  .text
  .globl main
  .balign 4
main:
  li s0, 1
  li s1, 0
  li s2, 0
#ifdef SV39
  sv39_on SATP
  mret_to_s CODE_VA
  mret

  .section .vm_mega, "ax"
#else
  j chunk_0
#endif

  .balign 64
chunk_0:
  .rept CHUNKS
  // line k: straight-line code ending in the branch
  .rept 15
  addi s1, s1, 1
  .endr
  bnez s0, 1f

  // line k+1: fall-through half on the squashed path, target in its second half
  .rept 8
  addi s2, s2, 1
  .endr
1:
  .rept 8
  addi s1, s1, 2
  .endr
  .endr

  // s2 counts fall-through instructions that ran, which must be none
  mv a0, s2
#ifdef SV39
  li a7, LK_SYS_EXIT
  ecall

  // Root, one middle table and one leaf table for the code pages
  .section .vm_pt, "a"
  .balign 4096
  .skip 8
  .quad PTE(MID, PTE_V)
  .skip 510 * 8
  .quad PTE(LEAF, PTE_V)
  .skip 511 * 8
  .set page, 0
  .rept CODE_PAGES
  .quad PTE(CODE_PA + page * 0x1000, LEAF_RX)
  .set page, page + 1
  .endr
  .skip (512 - CODE_PAGES) * 8
#else
  ret
#endif
