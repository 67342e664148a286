// Assembler settings, entry and end of the counted-loop programs, which run their loops until a load faults

#define LOAD_FAULT 5

  .option norelax
  .option rvc

  // The assembler would compress some of these, and the layout needs them four bytes long
  .macro wide insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
  .endm

  // Callee-saved registers, restored by counted_finish
  .macro counted_save
  addi sp, sp, -112
  sd ra, 104(sp)
  sd s0, 96(sp)
  sd s1, 88(sp)
  sd s2, 80(sp)
  sd s3, 72(sp)
  sd s4, 64(sp)
  sd s5, 56(sp)
  sd s6, 48(sp)
  sd s7, 40(sp)
  sd s8, 32(sp)
  sd s9, 24(sp)
  sd s10, 16(sp)
  sd s11, 8(sp)
  .endm

  // a0 is zero only for a load fault at the given label with a3 at -1, the fault that ends the
  // run after exactly PASSES passes
  .macro counted_finish fault
  csrr t0, mcause
  addi a0, t0, -LOAD_FAULT
  csrr t0, mepc
  la t1, \fault
  sub t0, t0, t1
  or a0, a0, t0
  addi t0, a3, 1
  or a0, a0, t0
  la t0, lk_trap_entry
  csrw mtvec, t0

  ld s11, 8(sp)
  ld s10, 16(sp)
  ld s9, 24(sp)
  ld s8, 32(sp)
  ld s7, 40(sp)
  ld s6, 48(sp)
  ld s5, 56(sp)
  ld s4, 64(sp)
  ld s3, 72(sp)
  ld s2, 80(sp)
  ld s1, 88(sp)
  ld s0, 96(sp)
  ld ra, 104(sp)
  addi sp, sp, 112
  ret
  .endm
