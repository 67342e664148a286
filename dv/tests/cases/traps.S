// Ecall, ebreak, c.ebreak and two illegal instructions in rounds, each resumed by the trap
// handler after the trapping instruction, with 32-bit and compressed work in between

#define ROUNDS 20
#define TRAPS 5
#define ILLEGAL_CSR_WRITE 0xc0001073

  .option norelax

  .text
  .globl main
  .balign 4
main:
  li t0, ROUNDS
  li s1, 0
1:
  // ecall that is not an exit
  li a7, 0
  ecall
  addi s1, s1, 3

  .option push
  .option norvc
  ebreak
  addi s1, s1, 5
  .option pop

  .option push
  .option rvc
  c.ebreak
  c.addi s1, 7
  .option pop

  // the all-zero halfword, then a write of the read-only cycle CSR
  .2byte 0x0000
  c.addi s1, 1
  .4byte ILLEGAL_CSR_WRITE
  addi s1, s1, 11

  addi t0, t0, -1
  bnez t0, 1b

  // every trap counted once and every resume landing after its instruction
  la t1, lk_trap_count
  ld t1, 0(t1)
  li t2, ROUNDS * TRAPS
  sub a0, t1, t2
  li t2, ROUNDS * 27
  sub t2, s1, t2
  or a0, a0, t2
  ret
