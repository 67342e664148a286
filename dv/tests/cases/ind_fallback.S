// Blocks with a long conditional at slot 1 and an indirect jump at slot 5, each run once to
// teach the target array both slots and then three times in a row: the jump, the conditional
// taken, the jump again. main returns 0 when every pass ran its own path.

// The site lists below hold SITES numbers
#define SITES 32

  .option norelax

  // Block B: bnez ends at slot 1, c.jr t1 sits at slot 5. The first pass through each site
  // takes an aimed interrupt at the c.addi before the jump (+IRQ_AT_PC with +IRQ_AT_ONCE),
  // which cuts B before its exit, so its new target-array entry holds both slots and a zero
  // long target.
  .macro site k
  .balign 64
site_\k:
  .option push
  .option norvc
  bnez s3, far_\k
  addi s4, s4, 1
  .option pop
  .globl ind_fallback_cut_\k
ind_fallback_cut_\k:
  c.addi s4, 1
  c.jr t1
  .endm

  // The conditional's target lies past every site, so its class is long
  .macro far k
  .balign 8
far_\k:
  addi s5, s5, 1
  jr t1
  .endm

  // One setup pass, a pause for its update, then the three passes close together
  .macro drive k
  li s3, 0
  la t1, 1f
  j site_\k
1:
  li t0, 40
2:
  addi t0, t0, -1
  bnez t0, 2b
  la t1, 3f
  j site_\k
3:
  li s3, 1
  la t1, 4f
  j site_\k
4:
  li s3, 0
  la t1, 5f
  j site_\k
5:
  .endm

  .text
  .globl main
  .balign 4
main:
  li s4, 0
  li s5, 0
  .irp k, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
  drive \k
  .endr

  // Three jump passes of two instructions each and one conditional pass per site
  li t0, SITES * 6
  sub a0, s4, t0
  li t0, SITES
  sub t0, s5, t0
  or a0, a0, t0
  ret

  .irp k, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
  site \k
  .endr

  .balign 256
  .skip 256
  .irp k, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
  far \k
  .endr
