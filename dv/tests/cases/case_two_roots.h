// Page 1 under the old root and under the new one, and both roots' tables down to the leaves,
// page 0 shared. Included last, after PAGE0, LOOP_OFFSET, MID_*, LEAF_* and PAGE*_PA are defined.

  .section .vm_page1, "ax"
  addi s1, s1, 1
  addi s0, s0, -1
  beqz s0, 1f
  li t0, PAGE0 + LOOP_OFFSET
  jr t0
1:
  li a0, 0
  li a7, LK_SYS_EXIT
  ecall

  .section .vm_alt, "ax"
  addi s1, s1, 3
  addi s0, s0, -1
  beqz s0, 1f
  li t0, PAGE0 + LOOP_OFFSET
  jr t0
1:
  li a0, 0
  li a7, LK_SYS_EXIT
  ecall

  .section .vm_pt, "a"
  .balign 4096
  // old root, new root
  .skip 8
  .quad PTE(MID_OLD, PTE_V)
  .skip 510 * 8
  .skip 8
  .quad PTE(MID_NEW, PTE_V)
  .skip 510 * 8
  // old and new middle tables, VPN[1] 3
  .skip 3 * 8
  .quad PTE(LEAF_OLD, PTE_V)
  .skip 508 * 8
  .skip 3 * 8
  .quad PTE(LEAF_NEW, PTE_V)
  .skip 508 * 8
  // old and new leaf tables: page 0 shared, page 1 on different code
  .quad PTE(PAGE0_PA, LEAF_RX)
  .quad PTE(PAGE1_OLD_PA, LEAF_RX)
  .skip 510 * 8
  .quad PTE(PAGE0_PA, LEAF_RX)
  .quad PTE(PAGE1_NEW_PA, LEAF_RX)
  .skip 510 * 8
