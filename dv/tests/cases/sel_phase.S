// A branch that changes its mind: in each phase of 8 to 39 passes, the length drawn at random
// so the change cannot be learned, it goes one way, and the next phase the other way. Its
// block B follows block A, whose select entry chooses the block after B. Once B's counter
// flips, the update queue rewrites A's entry with the replacement selector, so the next pair
// through B should need no misselect.

#define PHASES 200
#define STATE_SEED 0x2545f4914f6cdd1d

  .option norvc
  .option norelax

  .text
  .globl main
  .balign 4
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, PHASES
  li s1, 0
  li s2, STATE_SEED
  li s3, 0
  li s6, 0

phase:
  xori s3, s3, 1
  // xorshift64 for the phase length
  slli t0, s2, 13
  xor s2, s2, t0
  srli t0, s2, 7
  xor s2, s2, t0
  slli t0, s2, 17
  xor s2, s2, t0
  andi s4, s2, 31
  addi s4, s4, 8

  .balign 32
pass:
  // block A, and the sum the pass must add, 1 plus 2 or 3
  addi s1, s1, 1
  addi s6, s6, 4
  sub s6, s6, s3
  j block_b

  .balign 32
block_b:
  beqz s3, 1f
  addi s1, s1, 2
  j 2f
  .balign 32
1:
  addi s1, s1, 3
2:
  addi s4, s4, -1
  bnez s4, pass

  addi s0, s0, -1
  bnez s0, phase

  sub a0, s1, s6
  ld ra, 8(sp)
  addi sp, sp, 16
  ret
