// Forward branches, each seen once, taken from the last word of a cold line into the middle
// of the next one. The fall-through and the prefetched lines behind it are refilled for the
// squashed path, and the redirected fetch then runs through those same lines.

#define CHUNKS 200

  .option norvc
  .option norelax

  .text
  .globl main
  .balign 4
main:
  li s0, 1
  li s1, 0
  li s2, 0
  j chunk_0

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
  ret
