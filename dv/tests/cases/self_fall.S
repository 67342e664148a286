// Jumps and conditionals whose target is their own fall-through, in 24 sites per round. Each
// site starts with a branch on a xorshift bit, so its blocks start at two places and the back
// end redirects at that branch in about half the rounds.

#define ROUNDS 16
#define SEED 0x2545f4914f6cdd1d

  .option norvc
  .option norelax

  .macro site
  // xorshift64
  slli t0, s3, 13
  xor s3, s3, t0
  srli t0, s3, 7
  xor s3, s3, t0
  slli t0, s3, 17
  xor s3, s3, t0
  andi t1, s3, 1
  bnez t1, 1f
  addi s1, s1, 1
1:
  // jalr and jal without and with a link
  auipc t2, 0
  addi t2, t2, 12
  jalr zero, 0(t2)
  jal zero, 2f
2:
  auipc t2, 0
  addi t2, t2, 12
  jalr ra, 0(t2)
  jal ra, 3f
3:
  // Conditionals on the random bits, taken or not
  beqz t1, 4f
4:
  andi a4, s3, 2
  .option push
  .option rvc
  c.j 5f
5:
  c.beqz a4, 6f
6:
  .option pop

  // Compressed jr and jalr
  auipc t2, 0
  addi t2, t2, 10
  .option push
  .option rvc
  c.jr t2
  .option pop
  auipc t2, 0
  addi t2, t2, 10
  .option push
  .option rvc
  c.jalr t2
  .option pop

  // A return that pops a pushed address other than its own fall-through
  auipc ra, 0
  addi ra, ra, 12
  jalr zero, 0(ra)
  addi s1, s1, 1
  .endm

  .text
  .globl main
  .balign 4
main:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)
  sd s1, 8(sp)
  sd s3, 0(sp)
  li s0, ROUNDS
  li s1, 0
  li s3, SEED

  .balign 32
round:
  .rept 24
  site
  .endr
  addi s0, s0, -1
  bnez s0, round

  li a0, 0
  ld s3, 0(sp)
  ld s1, 8(sp)
  ld s0, 16(sp)
  ld ra, 24(sp)
  addi sp, sp, 32
  ret
