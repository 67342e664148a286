/* Stack bytecode interpreter dispatched by a switch */
#include "lib.h"

enum opcode {
  OP_PUSH,
  OP_LOAD,
  OP_STORE,
  OP_ADD,
  OP_SUB,
  OP_MUL,
  OP_AND,
  OP_XOR,
  OP_SHL,
  OP_SHR,
  OP_LT,
  OP_DUP,
  OP_DROP,
  OP_JNZ,
  OP_JMP,
  OP_HALT,
};

#define LIMIT 64
#ifdef LK_LONG
#define REPEATS 4
#else
#define REPEATS 2
#endif

/* for (i = 0; i < LIMIT; i++) { acc += ((i * i) ^ (i << 3)) & 0xfff; fib step } */
static const int16_t program[] = {
    OP_PUSH, 0, OP_STORE, 0,                     /* i = 0 */
    OP_PUSH, 0, OP_STORE, 1,                     /* acc = 0 */
    OP_PUSH, 0, OP_STORE, 2,                     /* a = 0 */
    OP_PUSH, 1, OP_STORE, 3,                     /* b = 1 */
    /* loop: 16 */
    OP_LOAD, 0, OP_LOAD, 0, OP_MUL,
    OP_LOAD, 0, OP_PUSH, 3, OP_SHL, OP_XOR,
    OP_PUSH, 0xfff, OP_AND,
    OP_LOAD, 1, OP_ADD, OP_STORE, 1,
    OP_LOAD, 2, OP_LOAD, 3, OP_ADD, OP_PUSH, 0x7fff, OP_AND,
    OP_LOAD, 3, OP_STORE, 2, OP_STORE, 3,
    OP_LOAD, 0, OP_PUSH, 1, OP_ADD, OP_DUP, OP_STORE, 0,
    OP_PUSH, LIMIT, OP_LT, OP_JNZ, 16,
    OP_LOAD, 1, OP_LOAD, 3, OP_XOR, OP_HALT,
};

__attribute__((noinline)) static int64_t run(const int16_t *code) {
  int64_t stack[16];
  int64_t vars[4] = {0, 0, 0, 0};
  int sp = 0;
  int pc = 0;

  for (;;) {
    int16_t op = code[pc++];
    switch (op) {
      case OP_PUSH: stack[sp++] = code[pc++]; break;
      case OP_LOAD: stack[sp++] = vars[code[pc++]]; break;
      case OP_STORE: vars[code[pc++]] = stack[--sp]; break;
      case OP_ADD: sp--; stack[sp - 1] += stack[sp]; break;
      case OP_SUB: sp--; stack[sp - 1] -= stack[sp]; break;
      case OP_MUL: sp--; stack[sp - 1] *= stack[sp]; break;
      case OP_AND: sp--; stack[sp - 1] &= stack[sp]; break;
      case OP_XOR: sp--; stack[sp - 1] ^= stack[sp]; break;
      case OP_SHL: sp--; stack[sp - 1] <<= stack[sp]; break;
      case OP_SHR: sp--; stack[sp - 1] >>= stack[sp]; break;
      case OP_LT: sp--; stack[sp - 1] = stack[sp - 1] < stack[sp]; break;
      case OP_DUP: stack[sp] = stack[sp - 1]; sp++; break;
      case OP_DROP: sp--; break;
      case OP_JNZ: {
        int16_t target = code[pc++];
        if (stack[--sp]) pc = target;
        break;
      }
      case OP_JMP: pc = code[pc]; break;
      case OP_HALT: return stack[sp - 1];
      default: return -1;
    }
  }
}

static int64_t direct(void) {
  int64_t acc = 0;
  int64_t a = 0;
  int64_t b = 1;
  for (int64_t i = 0; i < LIMIT; i++) {
    acc += ((i * i) ^ (i << 3)) & 0xfff;
    int64_t next = (a + b) & 0x7fff;
    a = b;
    b = next;
  }
  return acc ^ b;
}

int main(void) {
  int64_t expected = direct();
  for (int rep = 0; rep < REPEATS; rep++) {
    if (run(program) != expected) return 1;
    if (rep == 0) lk_rate_marker();
  }
  return 0;
}
