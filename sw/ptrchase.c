/* Pointer chasing through a shuffled ring with data-dependent branches and calls */
#include "lib.h"

#define NODES 256
#define STEPS 600
#ifdef LK_LONG
#define PASSES 5
#else
#define PASSES 1
#endif

struct node {
  struct node *next;
  uint32_t key;
  uint32_t index;
};

static struct node pool[NODES];
static uint16_t order[NODES];
static uint16_t successor[NODES];

typedef uint64_t (*action_fn)(uint64_t, uint32_t);

__attribute__((noinline)) static uint64_t act_add(uint64_t acc, uint32_t key) { return acc + key; }
__attribute__((noinline)) static uint64_t act_xor(uint64_t acc, uint32_t key) { return acc ^ ((uint64_t)key << 7); }
__attribute__((noinline)) static uint64_t act_rot(uint64_t acc, uint32_t key) { return (acc << 5 | acc >> 59) + (key & 0xff); }
__attribute__((noinline)) static uint64_t act_sub(uint64_t acc, uint32_t key) { return acc - (key >> 3); }

static action_fn const actions[4] = {act_add, act_xor, act_rot, act_sub};

static uint64_t visit(uint64_t acc, uint32_t key) {
  if (key & 1) acc += key >> 4;
  else acc ^= key;
  if ((key & 6) == 2) acc = acc * 3 + 1;
  if (key & 0x80) acc = actions[(key >> 8) & 3](acc, key);
  return acc;
}

__attribute__((noinline)) static uint64_t chase(struct node *start, int steps) {
  uint64_t acc = 0;
  struct node *at = start;
  for (int i = 0; i < steps; i++) {
    acc = visit(acc, at->key);
    at = at->next;
  }
  return acc;
}

__attribute__((noinline)) static uint64_t chase_by_index(int start, int steps) {
  uint64_t acc = 0;
  int at = start;
  for (int i = 0; i < steps; i++) {
    acc = visit(acc, pool[at].key);
    at = successor[at];
  }
  return acc;
}

int main(void) {
  uint64_t seed = 0x1234567887654321ull;

  for (int i = 0; i < NODES; i++) {
    order[i] = (uint16_t)i;
    pool[i].key = (uint32_t)lk_rand(&seed);
    pool[i].index = (uint32_t)i;
  }
  for (int i = NODES - 1; i > 0; i--) {
    int j = (int)(lk_rand(&seed) % (uint64_t)(i + 1));
    uint16_t t = order[i];
    order[i] = order[j];
    order[j] = t;
  }
  for (int i = 0; i < NODES; i++) {
    int from = order[i];
    int to = order[(i + 1) % NODES];
    pool[from].next = &pool[to];
    successor[from] = (uint16_t)to;
  }

  for (int pass = 0; pass < PASSES; pass++) {
    if (chase(&pool[order[0]], STEPS) != chase_by_index(order[0], STEPS)) return 1;
    if (pass == 0) lk_rate_marker();
  }
  return 0;
}
