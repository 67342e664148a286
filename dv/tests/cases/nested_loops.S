// Four outer loops of three iterations, each around two inner counted loops, from 0x80010000.
// Every byte of the structure is a loop body or a back edge, so each counter is reset in the
// body of the loop that runs before its own, and the structure never leaves through a branch.
// The run ends on a load in the first inner body that faults once PASSES passes are done.

#define PASSES 60
#define A1_TRIPS 13
#define A2_TRIPS 40
#define B1_TRIPS 18
#define B2_TRIPS 24
#define C1_TRIPS 30
#define C2_TRIPS 20
#define D1_TRIPS 19
#define D2_TRIPS 17
#define OUTER_TRIPS 3

#include "case_counted.h"

  // Counters: A1 t0, A2 s0, outer A t3, B1 t1, B2 s1, outer B t4, C1 a0, C2 t2, outer C t5,
  // D1 a1, D2 a2, outer D t6. The outer counters count the trips of their first inner loop.
  .text
  .balign 0x10000
  .globl nested_top
nested_top:

  // A1, 28 bytes and bne
  addi s0, zero, A2_TRIPS
  c.addi t0, -1
  c.addi t3, -1
  c.addi a3, -1
  c.mv a4, a3
  c.srli a4, 44
  c.slli a4, 32
  c.add a4, a5
  // Reads the stack until a3 goes negative, then far outside RAM
  .globl nested_fault
nested_fault:
  c.ld a4, 0(a4)
  addi t6, zero, OUTER_TRIPS * D1_TRIPS
  xor s3, s3, t0
  bne t0, zero, nested_top

  // A2, 50 bytes and c.bnez
nested_a2:
  c.li t0, A1_TRIPS
  c.addi s0, -1
  xor s3, s4, s0
  c.add s4, s0
  or s5, s5, s3
  c.slli s6, 1
  addi s7, s7, 100
  c.mv s8, s3
  add s9, s4, s5
  c.add s10, s6
  xor s11, s11, s7
  c.addi s4, 3
  or s3, s8, s9
  c.mv s5, s10
  sub s6, s6, s11
  c.add s7, s3
  c.slli s8, 2
  c.add s9, s0
  c.bnez s0, nested_a2

  bne t3, zero, nested_top

  // B1, 20 bytes and bne
nested_b1:
  c.li s1, B2_TRIPS
  c.addi t1, -1
  c.addi t4, -1
  addi t3, zero, OUTER_TRIPS * A1_TRIPS
  xor s3, s3, t1
  c.add s4, s3
  or s5, s5, s4
  bne t1, zero, nested_b1

  // B2, 20 bytes and c.bnez
nested_b2:
  c.li t1, B1_TRIPS
  c.addi s1, -1
  add s6, s5, s1
  xor s7, s7, s6
  c.mv s8, s7
  c.add s9, s1
  addi s10, s10, 77
  c.bnez s1, nested_b2

  bne t4, zero, nested_b1

  // C1, 34 bytes and c.bnez
nested_c1:
  c.li t2, C2_TRIPS
  c.addi a0, -1
  c.addi t5, -1
  addi t4, zero, OUTER_TRIPS * B1_TRIPS
  xor s3, s3, a0
  c.add s4, s3
  or s5, s4, s3
  c.slli s6, 3
  add s7, s6, s5
  c.mv s8, s4
  sub s9, s9, s7
  c.add s10, s9
  c.bnez a0, nested_c1

  // C2, 32 bytes and bne
nested_c2:
  c.li a0, C1_TRIPS
  c.addi t2, -1
  xor s3, s3, t2
  c.add s4, t2
  or s5, s5, s3
  c.mv s6, s4
  addi s7, s7, 45
  c.slli s8, 1
  add s9, s8, s5
  c.add s10, s3
  xor s11, s11, s9
  bne t2, zero, nested_c2

  bne t5, zero, nested_c1

  // D1, 28 bytes and c.bnez
nested_d1:
  c.li a2, D2_TRIPS
  c.addi a1, -1
  c.addi t6, -1
  addi t5, zero, OUTER_TRIPS * C1_TRIPS
  xor s3, s3, a1
  c.add s4, s3
  or s5, s5, s4
  c.mv s6, s5
  add s7, s6, a1
  c.slli s8, 2
  c.bnez a1, nested_d1

  // D2, 36 bytes and c.bnez
nested_d2:
  c.li a1, D1_TRIPS
  c.addi a2, -1
  xor s3, s3, a2
  c.add s4, a2
  or s5, s5, s3
  c.mv s6, s4
  addi s7, s7, 61
  c.slli s8, 1
  add s9, s8, s5
  c.add s10, s3
  sub s11, s11, s9
  c.add s4, s11
  c.mv s9, s4
  c.bnez a2, nested_d2

  bne t6, zero, nested_d1

  .option push
  .option norvc
  j nested_top
  .option pop

  .balign 4
  .globl main
main:
  counted_save

  la t0, nested_end
  csrw mtvec, t0
  mv a5, sp
  li a3, PASSES * OUTER_TRIPS * A1_TRIPS
  li t0, A1_TRIPS
  li t1, B1_TRIPS
  li a0, C1_TRIPS
  li a1, D1_TRIPS
  li t3, OUTER_TRIPS * A1_TRIPS
  li t4, OUTER_TRIPS * B1_TRIPS
  li t5, OUTER_TRIPS * C1_TRIPS
  li t6, OUTER_TRIPS * D1_TRIPS
  j nested_top

  // The fault at nested_fault with a3 at -1 ends the run after exactly PASSES passes
  .balign 4
nested_end:
  counted_finish nested_fault
