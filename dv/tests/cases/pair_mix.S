// Random conditional branches, so second blocks are often misselected and the back end
// redirects often, also at position 1 of a pair, and a chain of eight jump blocks whose starts
// share one target-array set, so they keep evicting each other and align redirects on their
// jumps every round. Misselects then meet back-end and align redirects.

#define ITERATIONS 1000
#define STATE_SEED 0x2545f4914f6cdd1d
#define CHAIN_BLOCKS 8

  .option rvc
  .option norelax

  .text
  .globl main
  .balign 4
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, ITERATIONS
  li s1, 0
  li s2, STATE_SEED
  li s5, 0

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
  call chain_0
  addi s0, s0, -1
  bnez s0, loop

  // the chain adds one per block and round
  li t0, ITERATIONS * CHAIN_BLOCKS
  sub a0, s5, t0
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  // Block k starts at 0x80032000 + (k << 11) + 2 b(k) with b(k) = (0x64 + k) ^ 0x64, so
  // start bits 10:1 XOR bits 20:11 give set 0x64 for all eight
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
