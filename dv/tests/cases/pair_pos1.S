// Random conditional branches as in pair_mix.S, then a settled pair whose second block's jump
// the chain of pair_mix.S evicts from the target array every fourth pass

#define ITERATIONS 600
#define STATE_SEED 0x2545f4914f6cdd1d
#define PERIOD_MASK 3
#define CHAIN_BLOCKS 8
#define WASH_BLOCKS 72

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
  li s2, STATE_SEED
  li s5, 0
  li s6, 0

loop:
  // xorshift64
  slli t0, s2, 13
  xor s2, s2, t0
  srli t0, s2, 7
  xor s2, s2, t0
  slli t0, s2, 17
  xor s2, s2, t0

  andi t0, s2, 1
  beqz t0, 1f
  addi s1, s1, 1
1:
  andi t0, s2, 2
  beqz t0, 2f
  addi s1, s1, 2
2:
  andi t0, s2, 4
  bnez t0, 3f
  addi s1, s1, 4
3:
  andi t0, s0, PERIOD_MASK
  bnez t0, no_chain
  call chain_0
no_chain:

  // The select row folds 64 history bits from two blocks back, so 72 taken blocks shift out the
  // random branches and the chain, and X reads one select entry in every pass
  .rept WASH_BLOCKS
  beq zero, zero, 1f
  c.nop
1:
  .endr

  // X
  j pair_first
pair_back:
  addi s0, s0, 1
  li t0, ITERATIONS
  bne s0, t0, loop

  // one per pass from B2, one per block and round from the chain
  li t0, ITERATIONS + (ITERATIONS / (PERIOD_MASK + 1)) * CHAIN_BLOCKS
  add t1, s5, s6
  sub a0, t1, t0
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  // Chain block k starts at 0x80032000 + (k << 11) + 2 b(k) with b(k) = (0x64 + k) ^ 0x64, so
  // start bits 10:1 XOR bits 20:11 give set 0x64 for all eight. B2 at 0x80036010 is the ninth.
  .section .vm_alt, "ax"
  .org 0x0000
chain_0:
  addi s5, s5, 1
  j chain_1
  .org 0x0802
chain_1:
  addi s5, s5, 1
  j chain_2
  .org 0x1004
chain_2:
  addi s5, s5, 1
  j chain_3
  .org 0x1806
chain_3:
  addi s5, s5, 1
  j chain_4
  .org 0x2018
chain_4:
  addi s5, s5, 1
  j chain_5
  .org 0x281a
chain_5:
  addi s5, s5, 1
  j chain_6
  .org 0x301c
chain_6:
  addi s5, s5, 1
  j chain_7
  .org 0x381e
chain_7:
  addi s5, s5, 1
  ret

  // B1 ends in a near branch that is always taken, so X's select entry names B2 by offset
  .org 0x4000
pair_first:
  .option push
  .option norvc
  beq zero, zero, pair_second
  .option pop
  .org 0x4010
pair_second:
  addi s6, s6, 1
  j pair_back
