/* Long straight-line blocks, mostly compressed, with 32-bit instructions mixed in */
#include "lib.h"

#define REPEATS 40
#ifdef LK_LONG
#define PASSES 4
#else
#define PASSES 1
#endif

/* 16 instructions in 38 bytes, so each copy shifts the block alignment by one halfword */
#define GROUP                \
  "c.addi a0, 3\n\t"         \
  "c.add a1, a0\n\t"         \
  "c.slli a2, 1\n\t"         \
  "c.xor a3, a1\n\t"         \
  "c.srli a4, 2\n\t"         \
  "addi a2, a2, 291\n\t"     \
  "c.mv a5, a3\n\t"          \
  "c.sub s0, a5\n\t"         \
  "c.andi a4, 31\n\t"        \
  "c.or a3, a4\n\t"          \
  "lui s1, 0x12\n\t"         \
  "c.addw a0, s1\n\t"        \
  "c.li a1, -5\n\t"          \
  "xori a5, a5, 0x3c5\n\t"   \
  "c.and s0, a2\n\t"         \
  "c.srai a3, 1\n\t"

#define TIMES4(x) x x x x
#define TIMES16(x) TIMES4(TIMES4(x))
#define TIMES64(x) TIMES16(TIMES4(x))

__attribute__((noinline)) static uint64_t run_block(uint64_t seed) {
  register uint64_t r0 __asm__("a0") = seed;
  register uint64_t r1 __asm__("a1") = seed >> 7;
  register uint64_t r2 __asm__("a2") = seed ^ 0x55;
  register uint64_t r3 __asm__("a3") = ~seed;
  register uint64_t r4 __asm__("a4") = seed << 3;
  register uint64_t r5 __asm__("a5") = 17;
  register uint64_t r6 __asm__("s0") = seed + 1;
  register uint64_t r7 __asm__("s1") = 0;

  __asm__ volatile(".option push\n\t.option rvc\n\t" TIMES64(GROUP) ".option pop"
                   : "+r"(r0), "+r"(r1), "+r"(r2), "+r"(r3), "+r"(r4), "+r"(r5), "+r"(r6), "+r"(r7));
  return r0 ^ r1 ^ r2 ^ r3 ^ r4 ^ r5 ^ r6 ^ r7;
}

int main(void) {
  uint64_t first[REPEATS];

  for (int pass = 0; pass < PASSES; pass++) {
    for (int rep = 0; rep < REPEATS; rep++) first[rep] = run_block((uint64_t)rep * 0x9e37);

    /* the block must be a pure function of its seed */
    for (int rep = 0; rep < REPEATS; rep += 8) {
      if (run_block((uint64_t)rep * 0x9e37) != first[rep]) return 1;
    }
    if (pass == 0) lk_rate_marker();
  }
  return 0;
}
