// The branch of sel_phase.S with 66 taken jumps between it and the next pass, and with phases
// that no branch ends. The history and path bits that reach a select row then never depend on
// the branch, so block A keeps one select key, and the update queue's replacement lands on the
// entry that the next passes read and confirm. Short phases of 2 to 9 passes go one way and long
// ones of 32 to 63 passes the other, so the branch cannot learn where a phase ends.

#define PASSES 2400
#define WASH_JUMPS 65
#define STATE_SEED 0x2545f4914f6cdd1d

  .option norvc
  .option norelax

  .text
  .globl main
  .balign 4
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, PASSES
  li s1, 0
  li s2, STATE_SEED
  li s3, 1
  li s4, 40
  li s6, 0
  j wash0

  // In the washed history the select row of a jump block is its line with the low six bits
  // inverted. The skip puts wash0 at 0x8000_0420, line 33 of its 2 KB, so those rows stay clear
  // of the rows from two lines below wash0 up to its own, which the restarts at 3: and wash0 and
  // the pair after the restart at 3: read. These need the jumps' code after other exits (a
  // restart, or 3: falling through). Where the rows met, each fill wrote its own exit's shared
  // tag over the other's, a pair of jumps held one block, and A no longer ended a pair.
  .balign 32
  .skip 0x100
pass:
  // block A, and the sum the pass must add, 1 plus 2 or 3
  addi s1, s1, 1
  addi s6, s6, 3
  add s6, s6, s3
  j block_b

  .balign 32
block_b:
  bnez s3, 1f
  addi s1, s1, 2
  j 2f
  .balign 32
1:
  addi s1, s1, 3
2:
  // xorshift64 for the next phase length
  slli t0, s2, 13
  xor s2, s2, t0
  srli t0, s2, 7
  xor s2, s2, t0
  slli t0, s2, 17
  xor s2, s2, t0
  j 3f

  // At the end of a phase, turn and load 32 to 63 taken passes or 2 to 9 not taken. Only the
  // turns to taken were seen to make a replacement write, and a long phase leaves room for the
  // seven fills that confirm it.
  .balign 32
3:
  addi s4, s4, -1
  seqz t1, s4
  xor s3, s3, t1
  andi t2, s2, 7
  addi t2, t2, 2
  andi t3, s2, 31
  addi t3, t3, 32
  xor t3, t3, t2
  neg t4, s3
  and t3, t3, t4
  xor t2, t2, t3
  neg t1, t1
  and t2, t2, t1
  add s4, s4, t2
  addi s0, s0, -1
  j wash0

  // Both ways of the branch add their own bits, which these jumps push out of A's select row.
  // The row folds the 64 newest bits of A's snapshot, which lags A by two blocks, so 64 of these
  // jumps and the two jumps before wash0 put 66 ones there. wash0 is a restart block, because
  // the jump into it goes to the next instruction, and its restart pair holds it alone, because
  // a jump's code is SEL_LONG. A is the 66th block after wash0, so A ends a pair and the pair
  // after it, which holds B, is predicted from A.
  .balign 32
wash0:
  .rept WASH_JUMPS
  j 1f
  .balign 32
1:
  .endr
  bnez s0, pass

done:
  sub a0, s1, s6
  ld ra, 8(sp)
  addi sp, sp, 16
  ret
