// Restart pairs that misselect once in ten passes, for top_pair_misselect_full

#define PASSES 800
#define PERIOD 10
#define SEGMENTS 8

  .option norvc
  .option norelax

  // The jump to the next instruction makes the back end redirect in every pass, so the block R
  // after it is a restart block, and its restart select entry sees no history. Segment k is the
  // flag segment of the pass when s3 is k. There F is taken and Z falls through into the jump,
  // which changes R's update but not its next start. The tagged tables see F and predict Z, so
  // the restart pair misselects in the flag pass, and the nine passes between bring R's entry
  // back to the level. A segment is 36 bytes long, so R of segment k starts in select table k
  // and no other restart block shares its table.
  .macro segment k
  addi t0, s3, -\k
  beqz t0, 1f
  addi s1, s1, 1
1:
  j 2f
2:
  bnez t0, 3f
  addi s1, s1, 1
  j 3f
  nop
  nop
3:
  .endm

  .text
  .globl main
  .balign 4
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, PASSES
  li s1, 0
  li s3, 0

  // R of segment 0 at a line start
  .balign 32
  .fill 4, 4, 0x00000013
pass:
  segment 0
  segment 1
  segment 2
  segment 3
  segment 4
  segment 5
  segment 6
  segment 7

  // next phase, without a branch
  addi s3, s3, 1
  sltiu t1, s3, PERIOD
  neg t1, t1
  and s3, s3, t1
  addi s0, s0, -1
  bnez s0, pass

  // every segment adds one on either path
  li t0, PASSES * SEGMENTS
  sub a0, s1, t0
  ld ra, 8(sp)
  addi sp, sp, 16
  ret
