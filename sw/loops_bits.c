/* Loops ending in a data-dependent bit count, and a few deliberate traps */
#include "lib.h"

#define LENGTH 64
#define PASS 20
#ifdef LK_LONG
#define REPEATS (4 * PASS)
#else
#define REPEATS PASS
#endif

static int32_t left[LENGTH];
static int32_t right[LENGTH];
static int32_t out[LENGTH];

__attribute__((noinline)) static int64_t dot_forward(void) {
  int64_t sum = 0;
  for (int i = 0; i < LENGTH; i++) sum += (int64_t)left[i] * right[i];
  return sum;
}

__attribute__((noinline)) static int64_t dot_backward(void) {
  int64_t sum = 0;
  for (int i = LENGTH - 1; i >= 0; i--) sum += (int64_t)right[i] * left[i];
  return sum;
}

__attribute__((noinline)) static void smooth(int rounds) {
  for (int r = 0; r < rounds; r++) {
    for (int i = 0; i + 3 <= LENGTH; i += 3) {
      for (int j = 0; j < 3; j++) out[i + j] += left[i + j] >> j;
    }
  }
}

__attribute__((noinline)) static uint32_t count_bits(uint32_t value) {
  uint32_t bits = 0;
  while (value) {
    value &= value - 1;
    bits++;
  }
  return bits;
}

static void take_traps(void) {
  register uint64_t number __asm__("a7") = 0;
  __asm__ volatile("ecall" : : "r"(number) : "memory");
  __asm__ volatile(".option push\n\t.option norvc\n\tebreak\n\t.option pop" : : : "memory");
  __asm__ volatile(".option push\n\t.option rvc\n\tc.ebreak\n\t.option pop" : : : "memory");
  __asm__ volatile(".2byte 0x0000" : : : "memory");
  __asm__ volatile(".4byte 0xc0001073" : : : "memory");
}

int main(void) {
  uint64_t total = 0;
  uint64_t bits = 0;

  for (int i = 0; i < LENGTH; i++) {
    left[i] = i * 3 + 1;
    right[i] = (i ^ 0x15) - 7;
  }

  for (int rep = 0; rep < REPEATS; rep++) {
    int64_t forward = dot_forward();
    if (forward != dot_backward()) return 1;
    total += (uint64_t)forward;
    smooth(1 + (rep & 1));
    left[rep & (LENGTH - 1)] += rep;
    for (int i = 0; i < 8; i++) bits += count_bits((uint32_t)out[(rep + i) & (LENGTH - 1)]);
    if (rep == PASS - 1) lk_rate_marker();
  }

  take_traps();
  if (lk_trap_count != 5) return 2;
  return (total == 0 || bits == 0) ? 3 : 0;
}
