// Four short functions 16 KiB apart, called in turn, so their lines fill the four ways of one
// cache set that no other code uses, and a multiple hit can be made from two valid ways of it

#define ROUNDS 2000

  .option norvc
  .option norelax

  .text
  .globl main
  .balign 64
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, ROUNDS
  li s1, 0
1:
  call part_0
  call part_1
  call part_2
  call part_3
  addi s0, s0, -1
  bnez s0, 1b

  // every round adds 1 + 2 + 3 + 4
  li t0, ROUNDS * 10
  sub a0, s1, t0
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  .balign 16384
  .skip 4096
part_0:
  addi s1, s1, 1
  ret

  .balign 16384
  .skip 4096
part_1:
  addi s1, s1, 2
  ret

  .balign 16384
  .skip 4096
part_2:
  addi s1, s1, 3
  ret

  .balign 16384
  .skip 4096
part_3:
  addi s1, s1, 4
  ret
