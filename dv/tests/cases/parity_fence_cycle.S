// fence.i, a jump, then a short loop in the same line. The jump is never learned, because the
// fence.i cuts its block, so align redirects fetch onto the loop, which then runs from the cache
// while the fence.i resolves. A flip into that line just before the fence.i cycle is read in it.

#define ROUNDS 600
#define TURNS 12

  .option norvc
  .option norelax

  .text
  .globl main
  .balign 4
main:
  li s0, ROUNDS
  li s1, 0

  .balign 64
round:
  fence.i
  j 1f
1:
  li t0, TURNS
2:
  addi s1, s1, 1
  addi t0, t0, -1
  bnez t0, 2b
  addi s0, s0, -1
  bnez s0, round

  li t0, ROUNDS * TURNS
  sub a0, s1, t0
  ret
