// Direct jumps whose target is patched under fence.i every round, so the predictor still holds
// the old one and decode redirects when the jump's bundle first shows. The old target now
// starts with a jump the predictor has never seen, so align redirects on the wrong path right
// behind the decode bundle.

#define ROUNDS 16

  .option norvc
  .option norelax

  // J is the jump. The two words after it hold its other encodings, B's one at J+4 and A's
  // one at J+8, each written relative to its own address so it means the same at J. A target
  // T holds an addi while it is live and a jump to the ret two words on while it is old. The
  // golden trace shows code only once it runs, so every round also calls the old target
  // through the word before it, which the predictor knows as another block.
  .macro target name
\name\()_entry:
  addi s3, s3, 1
\name:
  addi s1, s1, 1
  j 1f
  ret
1:
  .endm

  .macro site name, pre
\name:
  .rept \pre
  addi s3, s3, 1
  .endr
\name\()_jump:
  jal x0, \name\()_a
  jal x0, \name\()_b + 4
  jal x0, \name\()_a + 8
  target \name\()_a
  j \name\()_next
  target \name\()_b
\name\()_next:
  .pushsection .data
  .dword \name\()_jump, \name\()_a, \name\()_b
  .popsection
  .endm

  .data
  .balign 8
site_table:

  .text
  .globl main
  .balign 4
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, ROUNDS
  li s1, 0
  li s3, 0
  li s4, 4
  la s5, live_word
  lw s5, 0(s5)
  la s6, old_word
  lw s6, 0(s6)

  // s4 alternates between 4 (to B) and 8 (back to A)
round:
  la s7, site_table
  la s8, site_table_end
1:
  ld t2, 0(s7)
  add t3, t2, s4
  lw t3, 0(t3)
  sw t3, 0(t2)
  call live_and_old
  sw s5, 0(a0)
  sw s6, 0(a1)
  addi s7, s7, 24
  bltu s7, s8, 1b
  fence.i

  jal ra, sites

  la s7, site_table
2:
  call live_and_old
  jalr ra, -4(a1)
  addi s7, s7, 24
  bltu s7, s8, 2b

  xori s4, s4, 12
  addi s0, s0, -1
  bnez s0, round

  li a0, 0
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  // The live target of the site at s7 in a0 and the old one in a1
live_and_old:
  ld a0, 16(s7)
  ld a1, 8(s7)
  li t0, 4
  beq s4, t0, 1f
  mv t0, a0
  mv a0, a1
  mv a1, t0
1:
  ret

live_word:
  addi s1, s1, 1
old_word:
  jal x0, old_word + 8

  .balign 64
sites:
  .irp k, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  site site_\k, (\k % 8)
  .endr
  ret

  .data
site_table_end:
