// Four outer loops of three iterations from 0x80010000, each around two one-block counted loops
// of 22 to 43 trips with two never-taken forward branches in every body, so that each pass shifts
// three history bits. Every counter is loaded in the body of a loop that runs before its own, and
// a load in the first body faults once PASSES passes are done.

#define PASSES 53
#define A1_TRIPS 22
#define A2_TRIPS 40
#define B1_TRIPS 33
#define B2_TRIPS 30
#define C1_TRIPS 32
#define C2_TRIPS 35
#define D1_TRIPS 25
#define D2_TRIPS 43
#define OUTER_TRIPS 3

#include "case_counted.h"

  // Counters: A1 s0, A2 s1, outer A t3, B1 a0, B2 t0, outer B t4, C1 t1, C2 a1, outer C t5,
  // D1 t2, D2 a2, outer D t6. The outer counters count the trips of one of their inner loops.
  // a5 holds the stack pointer and is never zero, so c.beqz a5 and beq a5, zero never branch.
  .text
  .balign 0x10000
  .globl long_top
long_top:

  // A1, 4 N2 4 N2 2 4 4 4 2
  wide addi a3, a3, -1
  c.beqz a5, 1f
  wide srli a4, a3, 44
1:
  c.beqz a5, 2f
  c.slli a4, 32
2:
  wide add a4, a4, a5
  wide addi s1, zero, A2_TRIPS
  // Reads the stack until a3 goes negative, then far outside RAM
  .globl long_fault
long_fault:
  wide ld a4, 0(a4)
  c.addi s0, -1
long_a1_edge:
  c.bnez s0, long_top

  // A2, 4 N4 2 N2 2 4 4 4 4
long_a2:
  wide addi s1, s1, -1
  wide beq a5, zero, 1f
  c.li s0, A1_TRIPS
1:
  c.beqz a5, 2f
  c.addi t3, -1
2:
  wide addi t6, zero, OUTER_TRIPS * D1_TRIPS
  wide xor s3, s3, s1
  wide add s4, s4, s3
  wide or s5, s5, s4
long_a2_edge:
  c.bnez s1, long_a2
long_a_edge:
  wide bne t3, zero, long_top

  // B1, 4 N4 2 N2 2 2 4 2 2 2 2
long_b1:
  wide addi t3, zero, OUTER_TRIPS * A2_TRIPS
  wide beq a5, zero, 1f
  c.addi a0, -1
1:
  c.beqz a5, 2f
  c.li t0, B2_TRIPS
2:
  c.addi t4, -1
  wide xor s6, s6, a0
  c.add s7, s6
  c.mv s8, s7
  c.slli s9, 3
  c.add s10, s8
long_b1_edge:
  c.bnez a0, long_b1

  // B2, 4 N4 4 N2 4 2 2 4
long_b2:
  wide addi t0, t0, -1
  wide beq a5, zero, 1f
  wide addi a0, zero, B1_TRIPS
1:
  c.beqz a5, 2f
  wide or s11, s11, t0
2:
  c.add s3, s11
  c.mv s4, s3
  wide sub s5, s5, s4
long_b2_edge:
  wide bne t0, zero, long_b2
long_b_edge:
  wide bne t4, zero, long_b1

  // C1, 2 N2 4 N4 2 2 4 2 2
long_c1:
  c.addi t1, -1
  c.beqz a5, 1f
  wide addi a1, zero, C2_TRIPS
1:
  wide beq a5, zero, 2f
  c.addi t5, -1
2:
  c.add s6, t1
  wide addi t4, zero, OUTER_TRIPS * B1_TRIPS
  c.mv s7, s6
  c.slli s8, 2
long_c1_edge:
  wide bne t1, zero, long_c1

  // C2, 2 N2 4 N4 2 4 2 2 4 2
long_c2:
  c.addi a1, -1
  c.beqz a5, 1f
  wide addi t1, zero, C1_TRIPS
1:
  wide beq a5, zero, 2f
  c.add s9, a1
2:
  wide xor s10, s10, s9
  c.mv s11, s10
  c.addi s3, 5
  wide or s4, s4, s11
  c.add s5, s4
long_c2_edge:
  c.bnez a1, long_c2
long_c_edge:
  wide bne t5, zero, long_c1

  // D1, 4 N4 2 N2 4 4 2 4 2
long_d1:
  wide addi t2, t2, -1
  wide beq a5, zero, 1f
  c.addi t6, -1
1:
  c.beqz a5, 2f
  wide addi a2, zero, D2_TRIPS
2:
  wide addi t5, zero, OUTER_TRIPS * C1_TRIPS
  c.add s6, t2
  wide xor s7, s7, s6
  c.mv s8, s7
long_d1_edge:
  wide bne t2, zero, long_d1

  // D2, 2 N4 2 N4 4 2 2 2 2 4
long_d2:
  c.addi a2, -1
  wide beq a5, zero, 1f
  c.li t2, D1_TRIPS
1:
  wide beq a5, zero, 2f
  wide add s9, s9, a2
2:
  c.mv s10, s9
  c.slli s11, 1
  c.add s3, s10
  c.addi s4, 9
  wide sub s5, s5, s3
long_d2_edge:
  c.bnez a2, long_d2
long_d_edge:
  wide bne t6, zero, long_d1
long_wrap:
  wide jal zero, long_top


  .balign 4
  .globl main
main:
  counted_save

  la t0, long_end
  csrw mtvec, t0
  mv a5, sp
  li a3, PASSES * OUTER_TRIPS * A1_TRIPS
  li s0, A1_TRIPS
  li a0, B1_TRIPS
  li t1, C1_TRIPS
  li t2, D1_TRIPS
  li t3, OUTER_TRIPS * A2_TRIPS
  li t4, OUTER_TRIPS * B1_TRIPS
  li t5, OUTER_TRIPS * C1_TRIPS
  li t6, OUTER_TRIPS * D1_TRIPS
  j long_top

  // The fault at long_fault with a3 at -1 ends the run after exactly PASSES passes
  .balign 4
long_end:
  counted_finish long_fault
