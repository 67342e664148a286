# Boot, trap entry and exit through the virt test device

#define TEST_DEVICE 0x100000
#define TEST_PASS 0x5555
#define TEST_FAIL 0x3333
#define FRAME_SIZE 256

  .section .text.init, "ax"
  .globl _start
_start:
  .option push
  .option norelax
  la gp, __global_pointer$
  .option pop
  la sp, __stack_top
  la t0, lk_trap_entry
  csrw mtvec, t0

  # FP on, so the compiler's FP code is legal
  li t0, 0x2000
  csrs mstatus, t0
  csrw fcsr, zero

  # clear bss
  la t0, __bss_start
  la t1, __bss_end
1:
  bgeu t0, t1, 2f
  sd zero, 0(t0)
  addi t0, t0, 8
  j 1b
2:
  call main
  tail lk_exit

  .globl lk_exit
lk_exit:
  li t0, TEST_DEVICE
  li t1, TEST_PASS
  beqz a0, 3f
  slli a0, a0, 16
  li t1, TEST_FAIL
  or t1, t1, a0
3:
  sw t1, 0(t0)
  .globl lk_halt
lk_halt:
  j lk_halt

  # Interrupt handler for the testbench's injected interrupts. It is straight-line code that
  # touches no state the program sees, so the golden path stays valid around it.
  .balign 4
  .globl lk_irq_entry
lk_irq_entry:
  addi x0, x0, 1
  c.nop
  fence
  addi x0, x0, 2
  mret

  .balign 4
  .globl lk_trap_entry
lk_trap_entry:
  addi sp, sp, -FRAME_SIZE
  .irp reg, 1, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  sd x\reg, \reg * 8(sp)
  .endr
  mv a0, sp
  call lk_trap
  .irp reg, 1, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  ld x\reg, \reg * 8(sp)
  .endr
  addi sp, sp, FRAME_SIZE
  mret
