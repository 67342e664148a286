// Page-table entries and the way from M-mode into S-mode, for the directed programs

#define PTE_V 0x01
#define PTE_R 0x02
#define PTE_W 0x04
#define PTE_X 0x08
#define PTE_A 0x40
#define PTE_D 0x80
#define PTE(pa, flags) ((((pa) >> 12) << 10) | (flags))
#define LEAF_RX (PTE_V | PTE_R | PTE_X | PTE_A)

#define SV39_SATP(asid, root) ((8 << 60) | ((asid) << 44) | ((root) >> 12))
#define LK_SYS_EXIT 93

  // One NAPOT PMP region over everything, then Sv39 with an empty ITLB
  .macro sv39_on satp
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0
  li t0, \satp
  csrw satp, t0
  sfence.vma zero, zero
  .endm

  // The next mret enters S-mode at entry
  .macro mret_to_s entry
  li t0, \entry
  csrw mepc, t0
  li t0, 3 << 11
  csrc mstatus, t0
  li t0, 1 << 11
  csrs mstatus, t0
  .endm
