// The first block after X leaves one way or the other by bit 1 of the pass count, which the
// pattern block writes into the history 12 bits before X's lookup snapshot. In between, nine
// chain blocks add a fixed pattern of history and path bits, so X's select row cannot tell the
// two cases apart and a key of 13 or more history bits can. A pass has 13 blocks and the
// pattern a period of four passes, so X ends a pair in passes of both kinds whatever the pair
// phase.

#define WARM_PASSES 600
#define PASSES 2400

  .option norvc
  .option norelax

  .text
  .globl main
  .balign 4
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s1, 0
  li s2, 0
  li s6, 0
  li a0, WARM_PASSES
  call passes

  .globl sel_history_window
sel_history_window:
  li a0, PASSES
  call passes

  // Each pass adds 1 in the first block and 2 more on its even side
  sub a0, s1, s6
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

passes:
  mv s5, a0
  j pattern

  // Pattern block: the branch in its last slot goes to the next line either way, so both
  // outcomes give one history bit and the same next block
  .balign 32
pattern:
  addi s2, s2, 1
  srli s4, s2, 1
  andi s4, s4, 1
  addi s6, s6, 1
  xori t0, s4, 1
  slli t0, t0, 1
  add s6, s6, t0
  beqz s4, 1f
1:

  // Chain: a conditional that is never taken and a jump, two history bits per block
chain1:
  addi t1, zero, 1
  beqz t1, 2f
  j chain2
  .balign 32
chain2:
  addi t1, zero, 2
  beqz t1, 2f
  j chain3
  .balign 32
chain3:
  addi t1, zero, 3
  beqz t1, 2f
  j chain4
  .balign 32
chain4:
  addi t1, zero, 4
  beqz t1, 2f
  j chain5
  .balign 32
chain5:
  addi t1, zero, 5
  beqz t1, 2f
  j chain6
  .balign 32
chain6:
  addi t1, zero, 6
  beqz t1, 2f
  j chain7
  .balign 32
chain7:
  addi t1, zero, 7
  beqz t1, 2f
  j chain8
  .balign 32
chain8:
  addi t1, zero, 8
  beqz t1, 2f
  j block_x
2:
  j 2b

  // X, whose select entry predicts the block after the first block
  .balign 32
  .globl block_x
block_x:
  addi t1, zero, 9
  beqz t1, 2b
  j first

  // First block: taken to a near target in its own line when bit 1 of the pass count is
  // clear, else falls through into the next block
  .balign 64
  .globl first
first:
  addi s1, s1, 1
  beqz s4, first_even
  addi t2, zero, 1
  addi t2, t2, 1
  addi t2, t2, 1
  addi t2, t2, 1
  addi t2, t2, 1
  addi t2, t2, 1
first_odd:
  j join
  addi t2, t2, 1
  addi t2, t2, 1
  .globl first_even
first_even:
  addi s1, s1, 2
  j join

  .balign 32
join:
  addi s5, s5, -1
  bnez s5, pattern
  ret
