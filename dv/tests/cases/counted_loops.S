// Counted loops of 3, 8, 21 and 64 trips, each with a body of one fetch block and of two,
// run for WARM passes and then for MEASURE passes from counted_window

#define WARM 24
#define MEASURE 16
#define TRIPS_PER_PASS (2 * (3 + 8 + 21 + 64))

  .option norvc
  .option norelax

  // Body of one block: head to branch in 16 bytes
  .macro loop_one trips, name
  li t0, \trips
  .balign 32
1:
  addi t0, t0, -1
  addi s1, s1, 1
  xor t1, t1, t0
counted_exit_\name:
  bnez t0, 1b
  .endm

  // Body of two blocks: the branch is the fourth instruction of the second block
  .macro loop_two trips, name
  li t0, \trips
  .balign 32
1:
  addi t0, t0, -1
  addi s1, s1, 1
  .rept 9
  xor t1, t1, t0
  .endr
counted_exit_\name:
  bnez t0, 1b
  .endm

  .text
  .globl main
  .balign 4
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  sd s0, 0(sp)
  li s1, 0

  li s0, WARM
  jal ra, passes

  .globl counted_window
counted_window:
  li s0, MEASURE
  jal ra, passes

  // every trip adds one to s1
  li t0, (WARM + MEASURE) * TRIPS_PER_PASS
  sub a0, s1, t0
  ld s0, 0(sp)
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  // s0 passes over the eight loops
  .balign 32
passes:
  loop_one 3, one_3
  loop_one 8, one_8
  loop_one 21, one_21
  loop_one 64, one_64
  loop_two 3, two_3
  loop_two 8, two_8
  loop_two 21, two_21
  loop_two 64, two_64
  addi s0, s0, -1
  bnez s0, passes
  ret
