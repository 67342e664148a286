#include "lib.h"

#include <stddef.h>

volatile uint64_t lk_trap_count;

/* xorshift64* with a fixed seed chosen by each kernel */
uint64_t lk_rand(uint64_t *state) {
  uint64_t x = *state;
  x ^= x >> 12;
  x ^= x << 25;
  x ^= x >> 27;
  *state = x;
  return x * 0x2545f4914f6cdd1dull;
}

/* Rate runs measure from the first instruction of this call, so it must stay a real call */
__attribute__((noinline, noipa)) void lk_rate_marker(void) { __asm__ volatile("" : : : "memory"); }

/* Also called from S-mode through the 1 GiB alias, so it must stay position independent */
uint64_t lk_mix(uint64_t value, uint64_t rounds) {
  for (uint64_t i = 0; i < rounds; i++) {
    value ^= value >> 31;
    value *= 0x9e3779b97f4a7c15ull;
    value += i;
  }
  return value;
}

void *memset(void *dest, int fill, size_t count) {
  unsigned char *d = dest;
  while (count--) *d++ = (unsigned char)fill;
  return dest;
}

void *memcpy(void *dest, const void *src, size_t count) {
  unsigned char *d = dest;
  const unsigned char *s = src;
  while (count--) *d++ = *s++;
  return dest;
}

/* Ecall, ebreak and illegal instructions resume after the trapping instruction;
   anything else ends the run with a failure code */
void lk_trap(uint64_t *regs) {
  uint64_t cause = LK_CSR_READ(mcause);
  uint64_t epc = LK_CSR_READ(mepc);
  uint64_t from_m = ((LK_CSR_READ(mstatus) >> 11) & 3) == 3;
  uint64_t length;

  if (cause == 8 || cause == 9 || cause == 11) {
    if (regs[17] == LK_SYS_EXIT) lk_exit(regs[10]);
    length = 4;
  } else if ((cause == 2 || cause == 3) && from_m) {
    length = ((*(volatile uint16_t *)epc & 3) == 3) ? 4 : 2;
  } else {
    lk_exit(0x80 | cause);
  }

  lk_trap_count++;
  LK_CSR_WRITE(mepc, epc + length);
}
