// Loops of two blocks whose starts lie 256 bytes apart, in one cache bank (address bits 7:5)
// and in different lines, so each pair reads one bank twice

#define ITERATIONS 1500

  .option norvc
  .option norelax

  .text
  .globl main
  .balign 4
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s1, 0
  call bank_0
  call bank_5
  li t0, ITERATIONS * 2 * 3
  sub a0, s1, t0
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  // first block at bank 0 of its line, second 256 bytes on
  .balign 512
bank_0:
  li s0, ITERATIONS
1:
  addi s1, s1, 1
  j 2f
  .balign 256
2:
  addi s1, s1, 2
  addi s0, s0, -1
  bnez s0, 1b
  ret

  // the same at bank 5, second half of the line
  .balign 512
  .skip 160
bank_5:
  li s0, ITERATIONS
1:
  addi s1, s1, 1
  j 2f
  .balign 256
  .skip 160
2:
  addi s1, s1, 2
  addi s0, s0, -1
  bnez s0, 1b
  ret
