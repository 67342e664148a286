// Three phases of loops and cold straight-line code. The back end writes fectl at the nops
// fectl_first and fectl_second, which run as plain nops on the golden path.

#define TRIPS 300
#define CHUNK 1000

  .option norvc
  .option norelax

  .macro cold_chunk
  .rept CHUNK
  addi t2, t2, 1
  .endr
  .endm

  .text
  .globl main
  .balign 4
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li t2, 0
  li a1, 0

  jal ra, loop_work
  jal ra, chunk_0

  .globl fectl_first
fectl_first:
  nop
  jal ra, loop_work
  jal ra, chunk_1

  .globl fectl_second
fectl_second:
  nop
  jal ra, loop_work
  jal ra, chunk_2

  // three chunks and three rounds of loop work
  li t0, 3 * CHUNK
  sub a0, t2, t0
  li t0, 3 * TRIPS * 3
  sub t0, a1, t0
  or a0, a0, t0
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  // A loop whose body takes one of two paths in a period of three
  .balign 64
loop_work:
  li t0, TRIPS
  li t1, 0
1:
  addi t1, t1, 1
  li t3, 3
  bne t1, t3, 2f
  li t1, 0
  addi a1, a1, 1
  j 3f
2:
  addi a1, a1, 1
3:
  addi a1, a1, 2
  addi t0, t0, -1
  bnez t0, 1b
  ret

  .balign 64
chunk_0:
  cold_chunk
  ret

  .balign 64
chunk_1:
  cold_chunk
  ret

  .balign 64
chunk_2:
  cold_chunk
  ret
