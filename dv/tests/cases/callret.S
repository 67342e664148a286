// Calls and returns in consecutive blocks, pop-then-push, and recursion past the return stack

#define ITERATIONS 200
#define DEPTH_BASE 36

  .text
  .option norvc
  .globl main
  .balign 64
main:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)
  sd s1, 8(sp)
  li s0, ITERATIONS
  li s1, 0

  // The call sits in the last word of an aligned block and its target starts with the
  // return, so the call block and the return block are predicted back to back
  .balign 32
loop:
  addi s1, s1, 1
  addi s1, s1, 2
  addi s1, s1, 3
  addi s1, s1, 4
  addi s1, s1, 5
  addi s1, s1, 6
  addi s1, s1, 7
  jal ra, leaf
  addi s1, s1, -28

  // Pop then push: jalr ra through t0, both link registers
  jal t0, coroutine
resume_a:
  addi s1, s1, 3
  jalr zero, 0(ra)
coroutine:
  jalr ra, 0(t0)
  addi s1, s1, -3

  // Compressed call and return, the call in the first half of a block
  .option rvc
  c.addi s1, 1
  call leaf_rvc
  c.addi s1, -1
  .option norvc

  // Every eighth pass recurses deeper than the return stack
  andi t1, s0, 7
  bnez t1, 1f
  andi a0, s0, 15
  addi a0, a0, DEPTH_BASE
  jal ra, depth
1:
  addi s0, s0, -1
  bnez s0, loop

  mv a0, s1
  ld s1, 8(sp)
  ld s0, 16(sp)
  ld ra, 24(sp)
  addi sp, sp, 32
  ret

  .balign 32
leaf:
  jalr zero, 0(ra)

  .balign 32
  .option rvc
leaf_rvc:
  c.nop
  c.jr ra
  .option norvc

  .balign 32
depth:
  beqz a0, 2f
  addi sp, sp, -16
  sd ra, 8(sp)
  addi a0, a0, -1
  jal ra, depth
  ld ra, 8(sp)
  addi sp, sp, 16
2:
  ret
