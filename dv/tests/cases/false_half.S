// Jump slots that the predictor has learned, patched under fence.i into the first half of a
// 32-bit instruction, then patched back, in alternating rounds

#define ROUNDS 4
#define CALLS 48

#define ADDI_S1(imm) (((imm) << 20) | (9 << 15) | (9 << 7) | 0x13)
#define JAL_X0_PLUS4 0x0040006f
#define C_NOP 0x0001
#define LOW(word) ((word) & 0xffff)
#define HIGH(word) (((word) >> 16) & 0xffff)

  .option rvc
  .option norelax

  .set sum_plain, 0
  .set sum_patched, 0

  // c.j over one halfword. The patch turns the c.j and that halfword into new_word, which
  // adds extra to s1 (an addi) or jumps to the same place (jal x0, +4).
  .macro cj_site name, lead, new_word, extra
\name:
  .rept \lead
  c.addi s1, 1
  .endr
\name\()_patch:
  c.j 1f
  .2byte HIGH(\new_word)
1:
  c.addi s1, 2
  c.jr ra
  .set sum_plain, sum_plain + \lead + 2
  .set sum_patched, sum_patched + \lead + 2 + \extra
  .pushsection .data
  .dword \name\()_patch
  .2byte LOW(\new_word), HIGH(\new_word)
  .4byte 0
  .popsection
  .endm

  // jal x0 over one halfword. The patch puts a c.nop in its first half and starts an
  // addi of 7 in its second half, the learned slot.
  .macro jal_site name, lead
\name:
  .rept \lead
  c.addi s1, 1
  .endr
\name\()_patch:
  .option push
  .option norvc
  jal x0, 1f
  .option pop
  .2byte HIGH(ADDI_S1(7))
1:
  c.addi s1, 2
  c.jr ra
  .set sum_plain, sum_plain + \lead + 2
  .set sum_patched, sum_patched + \lead + 2 + 7
  .pushsection .data
  .dword \name\()_patch
  .2byte C_NOP, LOW(ADDI_S1(7))
  .4byte 0
  .popsection
  .endm

  .data
  .balign 8
patch_table:

  .text
  .globl main
  .balign 4
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s1, 0
  li s3, ROUNDS
round:
  li s0, CALLS
1:
  jal ra, site_mid
  jal ra, site_first
  jal ra, site_block_end
  jal ra, site_line_end
  jal ra, site_page_end
  jal ra, site_jal_mid
  jal ra, site_jal_block_end
  jal ra, site_to_jal
  jal ra, site_to_jal_block_end
  addi s0, s0, -1
  bnez s0, 1b
  addi s3, s3, -1
  beqz s3, finish
  jal ra, toggle
  j round

  // Swap every site with its table entry, then make the new code visible
toggle:
  la t0, patch_table
  la t1, patch_table_end
2:
  ld t2, 0(t0)
  lhu t3, 0(t2)
  lhu t4, 2(t2)
  lhu t5, 8(t0)
  lhu t6, 10(t0)
  sh t5, 0(t2)
  sh t6, 2(t2)
  sh t3, 8(t0)
  sh t4, 10(t0)
  addi t0, t0, 16
  bltu t0, t1, 2b
  fence.i
  ret

  // c.j in the middle of a block, and in its first slot
  .balign 32
  cj_site site_mid, 6, ADDI_S1(5), 5
  .balign 32
  cj_site site_first, 0, ADDI_S1(5), 5

  // c.j in the last slot of a block, of a line and of a page, so the 32-bit instruction
  // that replaces it belongs to the next block
  .balign 64
  cj_site site_block_end, 15, ADDI_S1(5), 5
  .balign 64
  .skip 32
  cj_site site_line_end, 15, ADDI_S1(5), 5
  .balign 4096
  .skip 4064
  cj_site site_page_end, 15, ADDI_S1(5), 5

  // learned exit in the second half of a jal, which becomes the first half of an addi
  .balign 32
  jal_site site_jal_mid, 4
  .balign 32
  jal_site site_jal_block_end, 14

  // c.j becomes a jal to the same place, whose exit is one slot later
  .balign 32
  cj_site site_to_jal, 9, JAL_X0_PLUS4, 0
  .balign 32
  cj_site site_to_jal_block_end, 15, JAL_X0_PLUS4, 0

  // Two rounds plain, two patched
finish:
  li t0, CALLS * (ROUNDS / 2) * (sum_plain + sum_patched)
  sub a0, s1, t0
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  .data
patch_table_end:
