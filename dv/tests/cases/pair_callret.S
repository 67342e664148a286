// Calls whose target block holds nothing but a few instructions and the return, so the call
// block and the return block are predicted as one pair and meet in the return stack in one
// cycle. Two call sites, one compressed return.

#define ITERATIONS 3000

  .option norvc
  .option norelax

  .text
  .globl main
  .balign 32
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, ITERATIONS
  li s1, 0

  .balign 32
loop:
  addi s1, s1, 1
  jal ra, leaf_a
  addi s1, s1, 2
  jal ra, leaf_b
  addi s0, s0, -1
  bnez s0, loop

  // every iteration adds 1 + 2 + 10 + 20
  li t0, ITERATIONS * 33
  sub a0, s1, t0
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  .balign 32
leaf_a:
  addi s1, s1, 10
  ret

  .balign 32
  .option rvc
leaf_b:
  c.addi s1, 10
  c.addi s1, 10
  c.jr ra
  .option norvc
