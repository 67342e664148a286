// One jr dispatches a fixed program over twelve handlers and a wrap handler for WARM and then
// MEASURE passes. The program runs 0 to 11, then the odd handlers and the even ones, so every
// handler has two successors and the two handlers before each dispatch decide its target. The
// measured window opens at the WARM-th pass through dispatch_window, so that the path into the
// measured passes is the one every pass takes.

#define WARM 24
#define MEASURE 16
#define HANDLERS 12
// Every handler adds its number plus one to s1, twice a pass
#define SUM_PER_PASS (2 * (HANDLERS * (HANDLERS + 1) / 2))

  .option norelax

  // Handler k starts 2 * (k % 4) bytes past an 8-byte boundary, so its target bits 2:1 differ
  // from its neighbours'. The padding is never executed.
  .macro handler k, extra
  .balign 8
  .rept (\k % 4)
  c.nop
  .endr
handler_\k:
  addi s1, s1, \k + 1
  .rept \extra
  xor t2, t2, s1
  .endr
  j dispatch
  .endm

  .text
  .globl main
  .balign 4
main:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)
  sd s1, 8(sp)
  sd s2, 0(sp)
  la s2, dispatch_table
  li s1, 0
  li t2, 0

  li s0, WARM + MEASURE
  jal ra, passes

  li t0, (WARM + MEASURE) * SUM_PER_PASS
  sub a0, s1, t0
  ld s2, 0(sp)
  ld s1, 8(sp)
  ld s0, 16(sp)
  ld ra, 24(sp)
  addi sp, sp, 32
  ret

  // s0 passes over the program. t1 carries the target, because a jr through t0 (x5) would be
  // a return.
  .balign 32
passes:
  la a0, program
dispatch:
  lbu t0, 0(a0)
  addi a0, a0, 1
  slli t0, t0, 3
  add t0, t0, s2
  ld t1, 0(t0)
  .globl dispatch_jump
dispatch_jump:
  jr t1

  // End of the program: count the pass and start over
  .balign 32
handler_wrap:
  .globl dispatch_window
dispatch_window:
  addi s0, s0, -1
  la a0, program
  bnez s0, dispatch
  ret

  handler 0, 0
  handler 1, 2
  handler 2, 1
  handler 3, 3
  handler 4, 0
  handler 5, 1
  handler 6, 4
  handler 7, 2
  handler 8, 0
  handler 9, 3
  handler 10, 1
  handler 11, 2

  .section .rodata
  .balign 8
dispatch_table:
  .dword handler_0, handler_1, handler_2, handler_3, handler_4, handler_5
  .dword handler_6, handler_7, handler_8, handler_9, handler_10, handler_11
  .dword handler_wrap

program:
  .byte 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11
  .byte 1, 3, 5, 7, 9, 11, 0, 2, 4, 6, 8, 10
  .byte HANDLERS
