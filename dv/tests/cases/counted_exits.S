// Four outer loops of three iterations from 0x80010000, each around two inner counted loops whose
// back edges sit at fixed addresses. Every counter is loaded in the body of the loop that runs
// before its own, and a load in the first body faults once PASSES passes are done.

#define PASSES 49
#define A1_TRIPS 35
#define A2_TRIPS 17
#define B1_TRIPS 28
#define B2_TRIPS 40
#define C1_TRIPS 18
#define C2_TRIPS 20
#define D1_TRIPS 32
#define D2_TRIPS 27
#define OUTER_TRIPS 3

#include "case_counted.h"

  // Counters: A1 t0, A2 s0, outer A t3, B1 t1, B2 s1, outer B t4, C1 t2, C2 a0, outer C t5,
  // D1 a1, D2 a2, outer D t6. The outer counters count the trips of their first inner loop.
  .text
  .balign 0x10000
  .globl counted_top
counted_top:

  // A1
  c.addi t0, -1
  wide addi a3, a3, -1
  wide srli a4, a3, 44
  c.slli a4, 32
  wide addi t6, zero, OUTER_TRIPS * D1_TRIPS
  c.add a4, a5
  // Reads the stack until a3 goes negative, then far outside RAM
  .globl counted_fault
counted_fault:
  c.ld a4, 0(a4)
  c.addi t3, -1
  c.li s0, A2_TRIPS
  wide xor s3, s3, t0
  wide add s4, s4, s3
  wide or s5, s5, s4
  wide sub s6, s6, s5
  c.mv s7, s6
counted_a1_edge:
  wide bne t0, zero, counted_top

  // A2
counted_a2:
  wide addi s0, s0, -1
  wide addi t0, zero, A1_TRIPS
  wide xor s3, s3, s0
  wide add s4, s4, s0
  c.add s5, s3
  wide or s6, s6, s4
  wide slli s7, s5, 3
  wide addi s8, s8, 100
  c.mv s9, s7
  c.add s10, s6
  wide xor s11, s11, s8
  wide sub s3, s3, s9
  wide or s4, s10, s11
counted_a2_edge:
  c.bnez s0, counted_a2
counted_a_edge:
  wide bne t3, zero, counted_top

  // B1
counted_b1:
  wide addi s1, zero, B2_TRIPS
  c.addi t1, -1
  wide addi t3, zero, OUTER_TRIPS * A1_TRIPS
  c.addi t4, -1
  wide xor s3, s3, t1
  c.add s4, s3
  wide or s5, s5, s4
  wide add s6, s6, t1
  wide sub s7, s7, s6
counted_b1_edge:
  wide bne t1, zero, counted_b1

  // B2
counted_b2:
  wide addi s1, s1, -1
  c.li t1, B1_TRIPS
  wide xor s8, s8, s1
  c.add s9, s8
  wide or s10, s10, s9
  c.mv s11, s10
  c.slli s3, 1
  c.add s4, s1
  c.addi s5, 7
  c.mv s6, s4
counted_b2_edge:
  c.bnez s1, counted_b2
counted_b_edge:
  wide bne t4, zero, counted_b1

  // C1
counted_c1:
  c.addi t2, -1
  c.addi t5, -1
  c.li a0, C2_TRIPS
  wide addi t4, zero, OUTER_TRIPS * B1_TRIPS
  wide xor s3, s3, t2
  c.add s4, s3
  wide or s5, s5, s4
  c.slli s6, 3
  wide add s7, s6, s5
  c.mv s8, s4
  c.add s9, s7
  c.addi s10, 5
  wide sub s11, s11, s9
  c.mv s3, s11
counted_c1_edge:
  wide bne t2, zero, counted_c1

  // C2
counted_c2:
  c.addi a0, -1
  wide addi t2, zero, C1_TRIPS
  c.add s4, a0
  wide xor s5, s5, s4
  wide or s6, s6, a0
  c.mv s7, s5
counted_c2_edge:
  c.bnez a0, counted_c2
counted_c_edge:
  wide bne t5, zero, counted_c1

  // D1
counted_d1:
  wide addi a1, a1, -1
  wide addi t6, t6, -1
  wide addi a2, zero, D2_TRIPS
  c.add s3, a1
  wide addi t5, zero, OUTER_TRIPS * C1_TRIPS
  wide xor s4, s4, s3
  c.mv s5, s4
  wide or s6, s6, s5
  wide slli s7, s6, 2
  wide add s8, s7, a1
  wide sub s9, s9, s8
  wide xor s10, s10, s9
  wide addi s11, s11, 33
counted_d1_edge:
  c.bnez a1, counted_d1

  // D2
counted_d2:
  wide addi a2, a2, -1
  c.add s3, a2
  c.mv s4, s3
  wide addi a1, zero, D1_TRIPS
  c.slli s5, 2
  wide xor s6, s6, s4
counted_d2_edge:
  c.bnez a2, counted_d2
counted_d_edge:
  wide bne t6, zero, counted_d1
counted_wrap:
  wide jal zero, counted_top


  .balign 4
  .globl main
main:
  counted_save

  la t0, counted_end
  csrw mtvec, t0
  mv a5, sp
  li a3, PASSES * OUTER_TRIPS * A1_TRIPS
  li t0, A1_TRIPS
  li t1, B1_TRIPS
  li t2, C1_TRIPS
  li a1, D1_TRIPS
  li t3, OUTER_TRIPS * A1_TRIPS
  li t4, OUTER_TRIPS * B1_TRIPS
  li t5, OUTER_TRIPS * C1_TRIPS
  li t6, OUTER_TRIPS * D1_TRIPS
  j counted_top

  // The fault at counted_fault with a3 at -1 ends the run after exactly PASSES passes
  .balign 4
counted_end:
  counted_finish counted_fault
