// Two conditional branches of one block taken to one target in different iterations, the
// shape of if (a && b), in four layouts

#define ITERATIONS 700
#define PERIODIC 300
#define PERIOD 7
#define STATE_SEED 0x2545f4914f6cdd1d

  .option rvc
  .option norelax

  .section .rodata
  // bit 0 is a, bit 1 is b: first branch taken, second taken, or both fall through
pattern:
  .byte 0, 1, 3, 2, 3, 1, 0

  .text
  .globl main
  .balign 4
main:
  addi sp, sp, -48
  sd ra, 40(sp)
  sd s0, 32(sp)
  sd s2, 24(sp)
  sd s3, 16(sp)
  sd s4, 8(sp)
  sd s5, 0(sp)
  li s0, ITERATIONS
  li s1, 0
  li s2, STATE_SEED
  li s3, 0
  la s4, pattern
  li s5, 0

loop:
  li t0, ITERATIONS - PERIODIC
  blt s0, t0, random

  // periodic phase, so the tagged tables can learn it
  add t0, s4, s3
  lbu t0, 0(t0)
  addi s3, s3, 1
  li t1, PERIOD
  bne s3, t1, 1f
  li s3, 0
1:
  andi a0, t0, 1
  andi a1, t0, 2
  j call_shapes

  // xorshift64, a and b each zero one time in four
random:
  slli t0, s2, 13
  xor s2, s2, t0
  srli t0, s2, 7
  xor s2, s2, t0
  slli t0, s2, 17
  xor s2, s2, t0
  andi a0, s2, 3
  srli t0, s2, 2
  andi a1, t0, 3

call_shapes:
  snez t0, a0
  snez t1, a1
  and t0, t0, t1
  add s5, s5, t0
  jal ra, shape_same_line
  jal ra, shape_next_line
  jal ra, shape_long
  jal ra, shape_block_end
  addi s0, s0, -1
  bnez s0, loop

  // every shape adds one when a and b are both set
  slli t0, s5, 2
  sub a0, s1, t0
  ld s5, 0(sp)
  ld s4, 8(sp)
  ld s3, 16(sp)
  ld s2, 24(sp)
  ld s0, 32(sp)
  ld ra, 40(sp)
  addi sp, sp, 48
  ret

  // 32-bit branches, target in the same line
  .balign 64
shape_same_line:
  .option push
  .option norvc
  beqz a0, 1f
  beqz a1, 1f
  addi s1, s1, 1
1:
  ret
  .option pop

  // compressed branches at the end of a line, target in the next line
  .balign 64
  .skip 40
shape_next_line:
  c.beqz a0, 1f
  c.beqz a1, 1f
  c.addi s1, 1
  .rept 10
  c.nop
  .endr
1:
  ret

  // target beyond the next-plus-one line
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

  // second branch in the last slot of its block, target in the next block
  .balign 32
shape_block_end:
  .rept 8
  c.nop
  .endr
  .option push
  .option norvc
  beqz a0, 3f
  .option pop
  .rept 4
  c.nop
  .endr
  .option push
  .option norvc
  beqz a1, 3f
  .option pop
  c.addi s1, 1
3:
  ret
