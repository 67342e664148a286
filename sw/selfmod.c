/* Code patched at run time under fence.i */
#include "lib.h"

#define ROUNDS 1200
#ifdef LK_LONG
#define PASSES 6
#else
#define PASSES 1
#endif

/* hop returns 1 while its site is a jump and 101 once the site is a call to the same target;
   skip returns 1 while its site is c.j and 2 once it is c.nop;
   sm_hop keeps its return address in t1 because the patched call overwrites ra;
   bump returns its argument plus the immediate of its addi, rewritten every round */
__asm__(
    "  .text\n"
    "  .balign 4\n"
    "  .globl sm_hop\n"
    "sm_hop:\n"
    "  .option push\n"
    "  .option norvc\n"
    "  .option norelax\n"
    "  mv t1, ra\n"
    "  li a0, 0\n"
    "  .globl sm_hop_site\n"
    "sm_hop_site:\n"
    "  jal x0, sm_hop_target\n"
    "  addi a0, a0, 100\n"
    "  mv ra, t1\n"
    "  ret\n"
    "sm_hop_target:\n"
    "  addi a0, a0, 1\n"
    "  ret\n"
    "  .option pop\n"
    "\n"
    "  .globl sm_skip\n"
    "sm_skip:\n"
    "  .option push\n"
    "  .option rvc\n"
    "  .option norelax\n"
    "  li a0, 1\n"
    "  .globl sm_skip_site\n"
    "sm_skip_site:\n"
    "  c.j 1f\n"
    "  c.addi a0, 1\n"
    "1:\n"
    "  ret\n"
    "  .option pop\n"
    "\n"
    "  .balign 4\n"
    "  .globl sm_bump\n"
    "sm_bump:\n"
    "  .option push\n"
    "  .option norvc\n"
    "  .option norelax\n"
    "  .globl sm_bump_site\n"
    "sm_bump_site:\n"
    "  addi a0, a0, 0\n"
    "  ret\n"
    "  .option pop\n");

uint64_t sm_hop(void);
uint64_t sm_skip(void);
uint64_t sm_bump(uint64_t value);
extern uint32_t sm_hop_site[];
extern uint16_t sm_skip_site[];
extern uint32_t sm_bump_site[];

#define RD_SHIFT 7
#define IMM_SHIFT 20
#define IMM_MASK 0xfff
#define C_NOP 0x0001

static void sync_code(void) { __asm__ volatile("fence.i" : : : "memory"); }

int main(void) {
  uint64_t sum = 0;
  uint64_t expected = 0;

  if (sm_hop() != 1 || sm_skip() != 1) return 1;

  /* jal x0 becomes jal ra with the same offset */
  *(volatile uint32_t *)sm_hop_site = sm_hop_site[0] | (1u << RD_SHIFT);
  sync_code();
  if (sm_hop() != 101) return 2;

  *(volatile uint16_t *)sm_skip_site = C_NOP;
  sync_code();
  if (sm_skip() != 2) return 3;

  for (int pass = 0; pass < PASSES; pass++) {
    for (uint32_t round = 0; round < ROUNDS; round++) {
      uint32_t imm = (round * 37u) & 0x7ff;
      uint32_t word = sm_bump_site[0] & ~((uint32_t)IMM_MASK << IMM_SHIFT);
      *(volatile uint32_t *)sm_bump_site = word | (imm << IMM_SHIFT);
      sync_code();
      sum += sm_bump(round);
      expected += round + imm;
    }
    if (pass == 0) lk_rate_marker();
  }
  return sum == expected ? 0 : 4;
}
