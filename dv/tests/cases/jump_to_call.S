// Jumps that the predictor has learned, patched under fence.i into calls with the same
// target and back, in alternating rounds. The link register already holds the return
// address before each jump, so the program runs the same way in both forms.

#define ROUNDS 4
#define CALLS 50

  .option rvc
  .option norelax

  .set sum_site, 0

  // Table entry: the site and the bits that flip between its two forms
  .macro toggle_entry site, mask
  .pushsection .data
  .dword \site
  .4byte \mask
  .4byte 0
  .popsection
  .endm

  .data
  .balign 8
toggle_table:

  .text
  .globl main
  .balign 4
main:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s2, 16(sp)
  sd s4, 8(sp)
  li s1, 0
  li s3, ROUNDS
round:
  li s0, CALLS
1:
  jal ra, site_mid
  jal ra, site_block_end
  jal ra, site_line_end
  jal ra, site_alternate_link
  jal ra, site_nested
  jal ra, site_indirect
  addi s0, s0, -1
  bnez s0, 1b
  addi s3, s3, -1
  beqz s3, finish
  jal ra, toggle
  j round

toggle:
  la t0, toggle_table
  la t1, toggle_table_end
2:
  ld t2, 0(t0)
  lwu t3, 8(t0)
  lhu t4, 0(t2)
  lhu t5, 2(t2)
  xor t4, t4, t3
  srli t3, t3, 16
  xor t5, t5, t3
  sh t4, 0(t2)
  sh t5, 2(t2)
  addi t0, t0, 16
  bltu t0, t1, 2b
  fence.i
  ret

  .option norvc

  // jal x0 in the middle of a block, to a leaf
  .balign 32
site_mid:
  mv s2, ra
  auipc ra, 0
  addi ra, ra, 12
site_mid_jump:
  jal x0, leaf
  mv ra, s2
  ret
  toggle_entry site_mid_jump, 1 << 7
  .set sum_site, sum_site + 1

  // jal x0 starting in the last slot of a block, to a bare return, so the call block and
  // the return block are predicted back to back
  .balign 32
site_block_end:
  mv s2, ra
  .option rvc
  .rept 9
  c.addi s1, 1
  .endr
  .option norvc
  auipc ra, 0
  addi ra, ra, 12
site_block_end_jump:
  jal x0, bare_return
  mv ra, s2
  ret
  toggle_entry site_block_end_jump, 1 << 7
  .set sum_site, sum_site + 9

  // jal x0 starting in the last slot of a line
  .balign 64
  .skip 32
site_line_end:
  mv s2, ra
  .option rvc
  .rept 9
  c.addi s1, 2
  .endr
  .option norvc
  auipc ra, 0
  addi ra, ra, 12
site_line_end_jump:
  jal x0, leaf
  mv ra, s2
  ret
  toggle_entry site_line_end_jump, 1 << 7
  .set sum_site, sum_site + 18 + 1

  // jal x0 that becomes jal t0, returning through jr t0
  .balign 32
site_alternate_link:
  auipc t0, 0
  addi t0, t0, 12
site_alternate_link_jump:
  jal x0, leaf_t0
  ret
  toggle_entry site_alternate_link_jump, 5 << 7
  .set sum_site, sum_site + 3

  // the target calls a leaf of its own before returning
  .balign 32
site_nested:
  mv s2, ra
  auipc ra, 0
  addi ra, ra, 12
site_nested_jump:
  jal x0, nested
  mv ra, s2
  ret
  toggle_entry site_nested_jump, 1 << 7
  .set sum_site, sum_site + 4 + 1

  // c.jr that becomes c.jalr, to a leaf through a5
  .balign 32
site_indirect:
  mv s2, ra
  la a5, leaf
  auipc ra, 0
  addi ra, ra, 10
site_indirect_jump:
  .option rvc
  c.jr a5
  .option norvc
  mv ra, s2
  ret
  toggle_entry site_indirect_jump, 1 << 12
  .set sum_site, sum_site + 1

  .balign 64
leaf:
  addi s1, s1, 1
  ret

  .balign 64
bare_return:
  ret

  .balign 64
leaf_t0:
  addi s1, s1, 3
  jr t0

  .balign 64
nested:
  mv s4, ra
  addi s1, s1, 4
  jal ra, leaf
  mv ra, s4
  ret

finish:
  li t0, ROUNDS * CALLS * sum_site
  sub a0, s1, t0
  ld s4, 8(sp)
  ld s2, 16(sp)
  ld ra, 24(sp)
  addi sp, sp, 32
  ret

  .data
toggle_table_end:
