// Restarts at one target R from two contexts, which take turns in runs of 32 rounds. In each
// round a random branch goes to R, so the back end restarts there whenever it was predicted
// not taken. R's own exit follows the context: it falls through into the next block in
// context A and leaves through a near conditional in context B. The contexts leave different
// global history before R, so the direction tables can tell them apart, but the restart
// select entry of R is keyed by R alone.

#define ROUNDS 1600
#define SEED 0x2545f4914f6cdd1d

  .option norvc
  .option norelax

  .text
  .globl main
  .balign 4
main:
  addi sp, sp, -48
  sd ra, 40(sp)
  sd s0, 32(sp)
  sd s1, 24(sp)
  sd s3, 16(sp)
  sd s6, 8(sp)
  sd s7, 0(sp)
  li s0, ROUNDS
  li s1, 0
  li s3, SEED
  li s6, 0
  li s7, 0

  .balign 32
round:
  // xorshift64
  slli t0, s3, 13
  xor s3, s3, t0
  srli t0, s3, 7
  xor s3, s3, t0
  slli t0, s3, 17
  xor s3, s3, t0
  andi t1, s3, 1
  addi s7, s7, 1
  srli t2, s7, 5
  andi t2, t2, 1
  // A round through R adds 3 in context A and 4 in context B
  addi t4, t2, 3
  mul t4, t4, t1
  add s6, s6, t4
  bnez t2, context_b

  .balign 32
context_a:
  li s4, 0
  j context_a2

  .balign 32
context_a2:
  bnez t1, restart_target
  j round_end

  // Three conditionals that are never taken before the random branch
  .balign 32
context_b:
  li s4, 1
  beqz s4, round_end
  beqz s4, round_end
  beqz s4, round_end
  bnez t1, restart_target
  j round_end

  .balign 64
  .globl restart_target
restart_target:
  addi s1, s1, 1
  bnez s4, target_b
  addi t3, zero, 1
  addi t3, t3, 1
  addi t3, t3, 1
  addi t3, t3, 1
  addi t3, t3, 1
  addi t3, t3, 1
target_a:
  addi s1, s1, 2
  j round_end
  .globl target_b
target_b:
  addi s1, s1, 3
  j round_end

  .balign 32
round_end:
  addi s0, s0, -1
  bnez s0, round

  sub a0, s1, s6
  ld s7, 0(sp)
  ld s6, 8(sp)
  ld s3, 16(sp)
  ld s1, 24(sp)
  ld s0, 32(sp)
  ld ra, 40(sp)
  addi sp, sp, 48
  ret
