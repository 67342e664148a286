// Rounds of data-dependent branches on a xorshift sequence, so that the back end redirects to
// the same few targets again and again. The restart blocks after the first branch fall through
// or leave through a near conditional, which can give a restart pair a second block. Those in
// the leaf end in its return, which gives none.

#define ROUNDS 700
#define SEED 0x2545f4914f6cdd1d

  .option norvc
  .option norelax

  .text
  .globl main
  .balign 4
main:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)
  sd s1, 8(sp)
  sd s3, 0(sp)
  li s0, ROUNDS
  li s1, 0
  li s3, SEED

  .balign 32
round:
  // xorshift64
  slli t0, s3, 13
  xor s3, s3, t0
  srli t0, s3, 7
  xor s3, s3, t0
  slli t0, s3, 17
  xor s3, s3, t0
  andi t1, s3, 1
  bnez t1, near_side

  // Falls through into the next 32 bytes
  .globl fall_side
fall_side:
  addi s1, s1, 1
  xor t2, t2, s1
  addi s1, s1, 1
  xor t2, t2, s1
  addi s1, s1, 1
  xor t2, t2, s1
  addi s1, s1, 1
  xor t2, t2, s1
  addi s1, s1, 1
  xor t2, t2, s1
  addi s1, s1, 1
  xor t2, t2, s1
  j second

  // Leaves through a near conditional that is always taken, because s3 is never zero
  .balign 16
  .globl near_side
near_side:
  addi s1, s1, 2
  xor t2, t2, s1
  bnez s3, 1f
  addi s1, s1, 100
1:
  addi s1, s1, 2
  xor t2, t2, s1

second:
  jal ra, leaf
  addi s0, s0, -1
  bnez s0, round

  li a0, 0
  ld s3, 0(sp)
  ld s1, 8(sp)
  ld s0, 16(sp)
  ld ra, 24(sp)
  addi sp, sp, 32
  ret

  // Both ways end in the return
  .balign 32
leaf:
  srli t1, s3, 1
  andi t1, t1, 1
  bnez t1, 1f
  addi s1, s1, 3
  ret
1:
  addi s1, s1, 5
  ret
