// 0 to 7 straight-line instructions, an ecall, 0 to 3 more, then a direct jump whose target is
// patched under fence.i every round. The predictor still holds the old target, so decode
// redirects on the jump when its bundle first shows. With the ecall last in the bundle before
// and the back end resolving in one cycle, its trap comes in that same cycle.

#define ROUNDS 12

  .option norvc
  .option norelax

  // J is the jump. The two words after it hold its other encodings, B's one at J+4 and A's
  // one at J+8, each written relative to its own address so it means the same at J.
  .macro site name, pre, pad
\name:
  .rept \pre
  addi s3, s3, 1
  .endr
  ecall
  .rept \pad
  addi s3, s3, 1
  .endr
\name\()_jump:
  jal x0, \name\()_a
  jal x0, \name\()_b + 4
  jal x0, \name\()_a + 8
\name\()_a:
  addi s1, s1, 1
  j \name\()_next
\name\()_b:
  addi s1, s1, 2
\name\()_next:
  .pushsection .data
  .dword \name\()_jump
  .popsection
  .endm

  .data
  .balign 8
jump_table:

  .text
  .globl main
  .balign 4
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li a7, 0
  li s0, ROUNDS
  li s1, 0
  li s2, 4
round:
  // s2 alternates between 4 (to B) and 8 (back to A)
  la t0, jump_table
  la t1, jump_table_end
1:
  ld t2, 0(t0)
  add t3, t2, s2
  lw t3, 0(t3)
  sw t3, 0(t2)
  addi t0, t0, 8
  bltu t0, t1, 1b
  fence.i
  xori s2, s2, 12

  jal ra, sites
  addi s0, s0, -1
  bnez s0, round
  li a0, 0
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  .balign 64
sites:
  .irp k, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  site site_\k, (\k % 8), (\k / 8)
  .endr
  ret

  .data
jump_table_end:
