// An ecall, then a run of 0 to 31 straight-line instructions, then a jump seen for the first
// time. The back end's trap on the ecall and align's redirect on the younger unpredicted jump
// come close together, and at some run length in the same cycle, where the back end must win.

#define SITES 256
#define SPAN 32

  .option norvc
  .option norelax

  .text
  .globl main
  .balign 4
main:
  li s1, 0
  li s2, 0
  li a7, 0
  .set site, 0
  .rept SITES
  ecall
  .rept site % SPAN
  addi s1, s1, 1
  .endr
  j 1f
  .rept 4
  addi s2, s2, 1
  .endr
1:
  .set site, site + 1
  .endr

  // s2 counts skipped instructions that ran, which must be none
  mv a0, s2
  ret
