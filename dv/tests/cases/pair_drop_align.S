// Eight stations whose first blocks share one target-array set, so each keeps losing its entry.
// A station's first block ends in a jump to the next 32 bytes, which the predictor then takes
// for a fall-through. Align redirects on the jump, while the pairs predicted behind it are the
// random conditionals that follow, the same code with one history bit less, and these often
// misselect. The align redirect then meets such a pair in P2.

#define ITERATIONS 200
#define STATE_SEED 0x2545f4914f6cdd1d
#define STATIONS 8

  .option norvc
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

  call station_0
  addi s0, s0, -1
  bnez s0, loop

  // one per station and round
  li t0, ITERATIONS * STATIONS
  sub a0, s5, t0
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  // Station k starts at 0x80032000 + (k << 11) + 2 b(k) with b(k) = (0x64 + k) ^ 0x64, so
  // start bits 10:1 XOR bits 20:11 give set 0x64 for all eight. Its first block is seven
  // instructions and the jump, 32 bytes, and the conditionals test bits 3k to 3k + 2 of s2.
  .macro station k, next_is_ret, target
  addi s5, s5, 1
  addi t1, s2, 1
  addi t2, s2, 2
  addi t3, s2, 3
  addi t4, s2, 4
  addi t5, s2, 5
  addi t6, s2, 6
  j 1f
1:
  srli t0, s2, 3 * \k
  andi t1, t0, 1
  beqz t1, 2f
  addi s1, s1, 1
2:
  andi t1, t0, 2
  bnez t1, 3f
  addi s1, s1, 2
3:
  andi t1, t0, 4
  beqz t1, 4f
  addi s1, s1, 4
4:
  .if \next_is_ret
  ret
  .else
  j \target
  .endif
  .endm

  .section .vm_alt, "ax"
  .org 0x0000
station_0:
  station 0, 0, station_1
  .org 0x0802
station_1:
  station 1, 0, station_2
  .org 0x1004
station_2:
  station 2, 0, station_3
  .org 0x1806
station_3:
  station 3, 0, station_4
  .org 0x2018
station_4:
  station 4, 0, station_5
  .org 0x281a
station_5:
  station 5, 0, station_6
  .org 0x301c
station_6:
  station 6, 0, station_7
  .org 0x381e
station_7:
  station 7, 1, 0
