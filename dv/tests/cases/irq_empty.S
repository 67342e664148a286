// A chain of calls and jumps over lines that are cold on every pass (fence.i between passes),
// so fetch waits on refills while the back end drains

#define PASSES 6
#define HOPS 16

  .option norvc
  .option norelax

  .text
  .globl main
  .balign 4
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, PASSES
  li s1, 0
  li s5, 0
1:
  jal ra, chain
  fence.i
  addi s0, s0, -1
  bnez s0, 1b

  // each hop adds one and its leaf two
  li t0, PASSES * HOPS * 3
  sub a0, s1, t0
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

chain:
  mv s2, ra
  j hop_0

  // Hops and leaves sit 512 bytes apart, beyond the prefetch distance. After its call a
  // hop runs on to a not-taken branch in the last word of its line, and the jump to the
  // next hop waits in the next line, so the youngest retired instruction is not always a
  // block's exit.
  .macro hop index, next
  .balign 512
hop_\index:
  addi s1, s1, 1
  jal ra, leaf_\index
  .rept 13
  nop
  .endr
  beqz s1, hop_\index
  j hop_\next
  .endm

  .macro leaf index
  .balign 512
leaf_\index:
  addi s1, s1, 2
  andi t0, s1, 4
  beqz t0, 1f
  addi s5, s5, 1
1:
  ret
  .endm

  hop 0, 1
  leaf 0
  hop 1, 2
  leaf 1
  hop 2, 3
  leaf 2
  hop 3, 4
  leaf 3
  hop 4, 5
  leaf 4
  hop 5, 6
  leaf 5
  hop 6, 7
  leaf 6
  hop 7, 8
  leaf 7
  hop 8, 9
  leaf 8
  hop 9, 10
  leaf 9
  hop 10, 11
  leaf 10
  hop 11, 12
  leaf 11
  hop 12, 13
  leaf 12
  hop 13, 14
  leaf 13
  hop 14, 15
  leaf 14
  hop 15, last
  leaf 15

  .balign 512
hop_last:
  mv ra, s2
  ret
