/* Recursion well past the 32-entry return stack */
#include "lib.h"

#define DEPTH 48
#define CALLS 24
#define GOLDEN 0x9e3779b97f4a7c15ull
#ifdef LK_LONG
#define PASSES 4
#else
#define PASSES 1
#endif

static uint64_t rotate_left(uint64_t value) { return (value << 1) | (value >> 63); }

__attribute__((noipa)) static uint64_t descend(uint64_t depth, uint64_t value) {
  if (depth == 0) return value * GOLDEN;
  uint64_t below = descend(depth - 1, value ^ depth);
  return rotate_left(below) ^ depth;
}

static uint64_t descend_loop(uint64_t depth, uint64_t value) {
  for (uint64_t d = depth; d > 0; d--) value ^= d;
  uint64_t result = value * GOLDEN;
  for (uint64_t d = 1; d <= depth; d++) result = rotate_left(result) ^ d;
  return result;
}

/* Ackermann A(2, n) = 2n + 3, recursing about 2n + 4 frames deep */
__attribute__((noipa)) static uint64_t ackermann(uint64_t m, uint64_t n) {
  if (m == 0) return n + 1;
  if (n == 0) return ackermann(m - 1, 1);
  return ackermann(m - 1, ackermann(m, n - 1));
}

int main(void) {
  for (int pass = 0; pass < PASSES; pass++) {
    for (uint64_t call = 0; call < CALLS; call++) {
      uint64_t depth = DEPTH - (call & 7);
      if (descend(depth, call * 77) != descend_loop(depth, call * 77)) return 1;
    }
    if (ackermann(2, 18) != 39) return 2;
    if (pass == 0) lk_rate_marker();
  }
  return 0;
}
