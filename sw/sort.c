/* Quicksort of random keys with an insertion-sort cutoff */
#include "lib.h"

#define COUNT 320
#define CUTOFF 8
#ifdef LK_LONG
#define PASSES 4
#else
#define PASSES 1
#endif

static uint32_t keys[COUNT];

static void insertion_sort(uint32_t *base, int count) {
  for (int i = 1; i < count; i++) {
    uint32_t key = base[i];
    int j = i - 1;
    while (j >= 0 && base[j] > key) {
      base[j + 1] = base[j];
      j--;
    }
    base[j + 1] = key;
  }
}

__attribute__((noinline)) static void quick_sort(uint32_t *base, int count) {
  while (count > CUTOFF) {
    uint32_t pivot = base[count / 2];
    int i = 0;
    int j = count - 1;
    while (i <= j) {
      while (base[i] < pivot) i++;
      while (base[j] > pivot) j--;
      if (i <= j) {
        uint32_t t = base[i];
        base[i] = base[j];
        base[j] = t;
        i++;
        j--;
      }
    }
    if (j + 1 < count - i) {
      quick_sort(base, j + 1);
      base += i;
      count -= i;
    } else {
      quick_sort(base + i, count - i);
      count = j + 1;
    }
  }
  insertion_sort(base, count);
}

int main(void) {
  uint64_t seed = 0x0ddc0ffee15badull;

  /* each pass sorts new keys, drawn on from the same generator */
  for (int pass = 0; pass < PASSES; pass++) {
    uint64_t sum_before = 0;
    uint64_t sum_after = 0;

    for (int i = 0; i < COUNT; i++) {
      keys[i] = (uint32_t)lk_rand(&seed) % 100000u;
      sum_before += keys[i];
    }
    quick_sort(keys, COUNT);
    for (int i = 0; i < COUNT; i++) {
      if (i > 0 && keys[i - 1] > keys[i]) return 1;
      sum_after += keys[i];
    }
    if (sum_before != sum_after) return 2;
    if (pass == 0) lk_rate_marker();
  }
  return 0;
}
