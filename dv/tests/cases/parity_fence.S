// A ring of four lines, each a short loop that ends in fence.i and a jump to the next line.
// Fetch and prefetch run past the fence.i into ring lines that the fence.i before invalidated,
// so a fill is outstanding when the fence.i redirect arrives and drops it. The line is missed
// again after the restart, and the testbench flips its tag once the fresh fill is in.

#define ROUNDS 80
#define TURNS 24

  .option norvc
  .option norelax

  .macro ring_line next
  li t0, TURNS
1:
  addi s1, s1, 1
  addi t0, t0, -1
  bnez t0, 1b
  addi s0, s0, -1
  beqz s0, ring_done
  fence.i
  j \next
  .endm

  .text
  .globl main
  .balign 4
main:
  li s0, ROUNDS
  li s1, 0
  j ring_0

  .balign 64
ring_0:
  ring_line ring_1

  .balign 64
ring_1:
  ring_line ring_2

  .balign 64
ring_2:
  ring_line ring_3

  .balign 64
ring_3:
  ring_line ring_0

ring_done:
  li t0, ROUNDS * TURNS
  sub a0, s1, t0
  ret
