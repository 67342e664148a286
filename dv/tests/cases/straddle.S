// 32-bit instructions whose halves lie in two blocks, two lines and two pages

#define ITERATIONS 30

  .text
  .globl main
  .globl straddle_fault
  .globl straddle_fault_line
  .balign 64
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, ITERATIONS
  li s1, 0
1:
  jal ra, site_block
  jal ra, site_line
  jal ra, site_page
  addi s0, s0, -1
  bnez s0, 1b
  jal ra, site_fault
  addi a0, s1, -(ITERATIONS * 3 * 22 + 25)
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  // Each site is entered at a block start and runs 15 compressed adds, so the 32-bit add
  // starts in the block's last slot
  .macro site name, pad, imm
  .skip \pad
  .option rvc
\name:
  .rept 15
  c.addi s1, 1
  .endr
  .option norvc
\name\()_wide:
  addi s1, s1, \imm
  .option rvc
  c.jr ra
  .option norvc
  .endm

  // block boundary inside a line
  .balign 64
  site site_block, 0, 7

  // block and line boundary
  .balign 64
  site site_line, 32, 7

  // block, line and page boundary
  .balign 4096
  site site_page, 4064, 7

  // block and line boundary whose upper line answers with an error in the fault test
  .balign 64
  site site_fault, 32, 10
  .set straddle_fault, site_fault_wide
  .set straddle_fault_line, site_fault_wide + 2
