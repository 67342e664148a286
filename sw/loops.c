/* Dense counted loops over fixed-size arrays, single and nested, with short bodies */
#include "lib.h"

#define LENGTH 64
#define SIDE 8
#define ROUNDS 2

/* CI runs the short build; make rates runs the long one */
#ifdef LK_LONG
#define PASSES 5
#else
#define PASSES 2
#endif

static int32_t left[LENGTH];
static int32_t right[LENGTH];
static int32_t out[LENGTH];
static int64_t prefix[LENGTH];
static int32_t matrix_a[SIDE][SIDE];
static int32_t matrix_b[SIDE][SIDE];
static int32_t product_rows[SIDE][SIDE];
static int32_t product_cols[SIDE][SIDE];

__attribute__((noinline)) static void add_arrays(void) {
  for (int i = 0; i < LENGTH; i++) out[i] = left[i] + right[i];
}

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

__attribute__((noinline)) static void scale(int32_t factor) {
  for (int i = 0; i < LENGTH; i++) out[i] = ((out[i] * factor) >> 3) ^ left[i];
}

__attribute__((noinline)) static void stencil(void) {
  for (int i = 1; i < LENGTH - 1; i++) out[i] += (left[i - 1] + 2 * left[i] + left[i + 1]) >> 2;
}

__attribute__((noinline)) static int64_t prefix_sum(void) {
  int64_t running = 0;
  for (int i = 0; i < LENGTH; i++) {
    running += out[i];
    prefix[i] = running;
  }
  return running;
}

/* Row by row, then the same product with k in the middle loop */
__attribute__((noinline)) static void multiply_rows(void) {
  for (int r = 0; r < SIDE; r++) {
    for (int c = 0; c < SIDE; c++) {
      int32_t sum = 0;
      for (int k = 0; k < SIDE; k++) sum += matrix_a[r][k] * matrix_b[k][c];
      product_rows[r][c] = sum;
    }
  }
}

__attribute__((noinline)) static void multiply_cols(void) {
  for (int r = 0; r < SIDE; r++) {
    for (int c = 0; c < SIDE; c++) product_cols[r][c] = 0;
    for (int k = 0; k < SIDE; k++) {
      for (int c = 0; c < SIDE; c++) product_cols[r][c] += matrix_a[r][k] * matrix_b[k][c];
    }
  }
}

__attribute__((noinline)) static uint64_t matrix_difference(void) {
  uint64_t difference = 0;
  for (int r = 0; r < SIDE; r++) {
    for (int c = 0; c < SIDE; c++) difference |= (uint64_t)(product_rows[r][c] ^ product_cols[r][c]);
  }
  return difference;
}

__attribute__((noinline)) static void step(int round) {
  for (int i = 0; i < LENGTH; i++) {
    left[i] += (i ^ round) & 7;
    right[i] -= i & 3;
  }
  for (int r = 0; r < SIDE; r++) {
    for (int c = 0; c < SIDE; c++) matrix_a[r][c] += (r + round) & 3;
  }
}

int main(void) {
  uint64_t total = 0;
  uint64_t mismatch = 0;

  for (int i = 0; i < LENGTH; i++) {
    left[i] = i * 3 + 1;
    right[i] = (i ^ 0x15) - 7;
  }
  for (int r = 0; r < SIDE; r++) {
    for (int c = 0; c < SIDE; c++) {
      matrix_a[r][c] = r * SIDE + c - 20;
      matrix_b[r][c] = (r ^ c) + 3;
    }
  }

  /* The loop exits depend on counters only; the result is compared once, at the end */
  for (int pass = 0; pass < PASSES; pass++) {
    for (int round = 0; round < ROUNDS; round++) {
      add_arrays();
      mismatch |= (uint64_t)(dot_forward() ^ dot_backward());
      scale(3 + round);
      stencil();
      total += (uint64_t)prefix_sum();
      multiply_rows();
      multiply_cols();
      mismatch |= matrix_difference();
      total += (uint64_t)product_rows[round][SIDE - 1 - round];
      step(pass * ROUNDS + round);
    }
    if (pass == 0) lk_rate_marker();
  }

  return (mismatch | (total == 0)) != 0;
}
