// shape_long of two_exits.S settled on its jump exit, and one of its branch exits once in sixteen
// passes

#define ITERATIONS 640
#define PERIOD_MASK 15

  .option rvc
  .option norelax

  .text
  .globl main
  .balign 4
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, 0
  li s1, 0
  li s2, 0
  li s3, 0

loop:
  // a and b are set, except in the last pass of sixteen, which clears a and, every other time, b
  andi t0, s0, PERIOD_MASK
  addi t0, t0, -PERIOD_MASK
  snez t0, t0
  srli t1, s0, 4
  andi t1, t1, 1
  or a0, t0, t1
  xori t1, t1, 1
  or a1, t0, t1

  // Each flag adds one history bit whatever its direction, so the passes keep one length
  .option push
  .option norvc
  bnez a0, 1f
  addi s2, s2, 1
1:
  bnez a1, flags_done
  addi s3, s3, 1
flags_done:
  .option pop

  // 72 taken blocks put the flags past the 64 history bits of the call's select row, and T4
  // with its 160 bits still sees them
  .rept 72
  beq zero, zero, 1f
  c.nop
1:
  .endr

  jal ra, shape_long
  addi s0, s0, 1
  li t0, ITERATIONS
  bne s0, t0, loop

  // s1 counts the jump exit, s2 and s3 the passes with a or b clear
  add t0, s1, s2
  add t0, t0, s3
  addi a0, t0, -ITERATIONS
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  // three exits to one target beyond the next-plus-one line
  .balign 64
shape_long:
  .option push
  .option norvc
  beqz a0, 2f
  beqz a1, 2f
  addi s1, s1, 1
  j 2f
  .option pop
  .skip 400
2:
  ret
