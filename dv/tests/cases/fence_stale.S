// Code patched in the four lines right behind its own fence.i. Fetch runs past the fence.i into
// those lines before it resolves, so their refills carry the old code and must be dropped.

#define ROUNDS 40
#define WORDS 64
#define ADDI_S1(imm) (((imm) << 20) | (9 << 15) | (9 << 7) | 0x13)

  .option norvc
  .option norelax

  .text
  .globl main
  .balign 4
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, ROUNDS
  li s1, 0
  li s2, ADDI_S1(1)
  li s3, ADDI_S1(1)
  li s4, ADDI_S1(1) ^ ADDI_S1(2)

round:
  // region a gets the other encoding, then runs behind its fence.i
  xor s2, s2, s4
  la t0, region_a
  mv t1, s2
  jal ra, store_region
  j fence_a
back_a:

  // region b, while region a's lines stay invalid from the fence.i of b
  xor s3, s3, s4
  la t0, region_b
  mv t1, s3
  jal ra, store_region
  j fence_b
back_b:

  addi s0, s0, -1
  bnez s0, round
  li a0, 0
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

store_region:
  li t2, WORDS
1:
  sw t1, 0(t0)
  addi t0, t0, 4
  addi t2, t2, -1
  bnez t2, 1b
  ret

  // fence.i in the last word of a line, the patched lines right after it
  .balign 64
  .rept 15
  nop
  .endr
fence_a:
  fence.i
region_a:
  .rept WORDS
  addi s1, s1, 1
  .endr
  j back_a

  .balign 64
  .rept 15
  nop
  .endr
fence_b:
  fence.i
region_b:
  .rept WORDS
  addi s1, s1, 1
  .endr
  j back_b
