// Pairs that settle on the first of two exits to one target, and the second exit once in sixteen

#define ITERATIONS 480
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

loop:
  // a0 = 0 takes the first exit, a0 = 1 and a1 = 0 the second
  andi t0, s0, PERIOD_MASK
  addi t0, t0, -PERIOD_MASK
  seqz a0, t0
  li a1, 0

  .option push
  .option norvc
  bnez a0, flag_set
  addi s2, s2, 1
flag_set:
  .option pop

  // 72 taken blocks put the flag past the 64 history bits of X's select row, and T4 with its
  // 160 bits still sees it
  .rept 72
  beq zero, zero, 1f
  c.nop
1:
  .endr

  // The flag branch mispredicts at every flag pass and the pair phase after the restart is not
  // fixed. X2 lies an odd number of blocks after X, so one of the two shapes has its X as the
  // last block of a pair. 72 fillers keep B1's exit out of X2's select row.
  jal ra, shape
  .rept 72
  beq zero, zero, 1f
  c.nop
1:
  .endr
  jal ra, shape_again
  addi s0, s0, 1
  li t0, ITERATIONS
  bne s0, t0, loop

  // s2 counts the passes without the flag, s1 the fall-through of the exits, never taken
  li t0, ITERATIONS - ITERATIONS / (PERIOD_MASK + 1)
  add t1, s1, s2
  sub a0, t1, t0
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  // B1 with both exits to T in one line, twice
  .balign 64
shape:
  .option push
  .option norvc
  beqz a0, 2f
  beqz a1, 2f
  addi s1, s1, 1
2:
  ret
  .option pop

  .balign 64
shape_again:
  .option push
  .option norvc
  beqz a0, 3f
  beqz a1, 3f
  addi s1, s1, 1
3:
  ret
  .option pop
