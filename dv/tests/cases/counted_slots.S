// Four outer loops of three iterations from 0x80010000, each around two inner counted loops, with
// the body lengths and back edges of the requirement's kernel A. Every counter is loaded in the
// body of the loop that runs before its own, and a load in the first body faults once PASSES
// passes are done.

#define PASSES 72
#define A1_TRIPS 17
#define A2_TRIPS 25
#define B1_TRIPS 15
#define B2_TRIPS 13
#define C1_TRIPS 33
#define C2_TRIPS 26
#define D1_TRIPS 11
#define D2_TRIPS 29
#define OUTER_TRIPS 3

#include "case_counted.h"

  // Counters: A1 t0, A2 s0, outer A t3, B1 t1, B2 s1, outer B t4, C1 t2, C2 a0, outer C t5,
  // D1 a1, D2 a2, outer D t6. The outer counters count the trips of their first inner loop.
  .text
  .balign 0x10000
  .globl slots_top
slots_top:

  // A1, 4 2 4 2 4 2 4 2 2 2
  wide addi a3, a3, -1
  c.addi t0, -1
  wide srli a4, a3, 44
  c.slli a4, 32
  wide addi t6, zero, OUTER_TRIPS * D1_TRIPS
  c.add a4, a5
  wide addi s0, zero, A2_TRIPS
  // Reads the stack until a3 goes negative, then far outside RAM
  .globl slots_fault
slots_fault:
  c.ld a4, 0(a4)
  c.addi t3, -1
  c.mv s7, s6
slots_a1_edge:
  wide bne t0, zero, slots_top

  // A2, 4 2 2 2 4 4 4 2
slots_a2:
  wide addi s0, s0, -1
  c.li t0, A1_TRIPS
  c.add s4, s3
  c.mv s5, s4
  wide xor s3, s3, s0
  wide or s6, s6, s5
  wide slli s7, s6, 3
  c.addi s8, 7
slots_a2_edge:
  c.bnez s0, slots_a2
slots_a_edge:
  wide bne t3, zero, slots_top

  // B1, 2 2 4 4 4 4
slots_b1:
  c.addi t1, -1
  c.li s1, B2_TRIPS
  wide addi t3, zero, OUTER_TRIPS * A1_TRIPS
  wide addi t4, t4, -1
  wide xor s3, s3, t1
  wide add s4, s4, s3
slots_b1_edge:
  wide bne t1, zero, slots_b1

  // B2, 4 2 2 2 4 2 2 4
slots_b2:
  wide addi s1, s1, -1
  c.li t1, B1_TRIPS
  c.add s5, s1
  c.mv s6, s5
  wide or s7, s7, s6
  c.slli s8, 2
  c.addi s9, 3
  wide sub s10, s10, s7
slots_b2_edge:
  c.bnez s1, slots_b2
slots_b_edge:
  wide bne t4, zero, slots_b1

  // C1, 2 2 2 2 4 2 4 4
slots_c1:
  c.addi t2, -1
  c.addi t5, -1
  c.li a0, C2_TRIPS
  c.add s3, t2
  wide addi t4, zero, OUTER_TRIPS * B1_TRIPS
  c.mv s4, s3
  wide xor s5, s5, s4
  wide or s6, s6, s5
slots_c1_edge:
  wide bne t2, zero, slots_c1

  // C2, 4 4 4 4 4 4 2 4 2 4 4 4 4 4
slots_c2:
  wide addi a0, a0, -1
  wide addi t2, zero, C1_TRIPS
  wide xor s3, s3, a0
  wide add s4, s4, s3
  wide or s5, s5, s4
  wide slli s6, s5, 2
  c.mv s7, s6
  wide sub s8, s8, s7
  c.add s9, s8
  wide xor s10, s10, s9
  wide addi s11, s11, 41
  wide or s3, s3, s11
  wide add s4, s4, a0
  wide srli s5, s4, 3
slots_c2_edge:
  c.bnez a0, slots_c2
slots_c_edge:
  wide bne t5, zero, slots_c1

  // D1, 2 2 2 2 4 4
slots_d1:
  c.addi a1, -1
  c.addi t6, -1
  c.li a2, D2_TRIPS
  c.add s3, a1
  wide addi t5, zero, OUTER_TRIPS * C1_TRIPS
  wide xor s4, s4, s3
slots_d1_edge:
  c.bnez a1, slots_d1

  // D2, 2 4 2 4 2 4 4
slots_d2:
  c.addi a2, -1
  wide addi a1, zero, D1_TRIPS
  c.add s5, a2
  wide xor s6, s6, s5
  c.mv s7, s6
  wide or s8, s8, s7
  wide add s9, s9, s8
slots_d2_edge:
  wide bne a2, zero, slots_d2
slots_d_edge:
  wide bne t6, zero, slots_d1
slots_wrap:
  wide jal zero, slots_top


  .balign 4
  .globl main
main:
  counted_save

  la t0, slots_end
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
  j slots_top

  // The fault at slots_fault with a3 at -1 ends the run after exactly PASSES passes
  .balign 4
slots_end:
  counted_finish slots_fault
