// M-mode Bare jump to an address at 2^39, above the widest canonical one

#ifndef HIGH_TARGET
#define HIGH_TARGET 0x8000000000
#endif
#define CAUSE_FETCH_ACCESS 1

  .text
  .globl main
  .globl case_fault_trap
  .globl case_fault_after
  .balign 4
main:
  la t0, case_fault_trap
  csrw mtvec, t0

  // a short loop first, so the predictor has live entries around the jump
  li s0, 40
  li s1, 0
1:
  addi s1, s1, 3
  addi s0, s0, -1
  bnez s0, 1b

  li t1, HIGH_TARGET
case_fault_after:
  jalr zero, 0(t1)

  // The fetch at HIGH_TARGET must trap with an instruction access fault
  .balign 4
case_fault_trap:
  csrr t0, mcause
  li t2, CAUSE_FETCH_ACCESS
  bne t0, t2, 2f
  csrr t0, mepc
  bne t0, t1, 2f
  li t2, 120
  bne s1, t2, 2f
  li a0, 0
  j lk_exit
2:
  li a0, 1
  j lk_exit
