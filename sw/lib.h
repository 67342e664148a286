#ifndef LK_SW_LIB_H
#define LK_SW_LIB_H

#include <stdint.h>

#define LK_SYS_EXIT 93

#define LK_CSR_READ(name)                                        \
  ({                                                             \
    uint64_t value_;                                             \
    __asm__ volatile("csrr %0, " #name : "=r"(value_));          \
    value_;                                                      \
  })
#define LK_CSR_WRITE(name, value) \
  __asm__ volatile("csrw " #name ", %0" : : "r"((uint64_t)(value)) : "memory")

extern volatile uint64_t lk_trap_count;

void lk_exit(uint64_t code) __attribute__((noreturn));
uint64_t lk_rand(uint64_t *state);
uint64_t lk_mix(uint64_t value, uint64_t rounds);
void lk_rate_marker(void);

#endif
