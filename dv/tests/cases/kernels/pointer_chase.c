// Pointer chasing over a linked list of 128 KiB, twice the size of a 64 KiB L1

#include "kernel.h"

#define NODES 2048
#define STRIDE 613
#define PASSES 2

// One node per 64-byte line
struct node {
  struct node *next;
  uint64_t value;
  uint64_t pad[6];
};

static struct node nodes[NODES] NOINIT __attribute__((aligned(64)));

// An odd stride makes one cycle through every node, each hop far from the last
NOINLINE static void build(void) {
  for (int i = 0; i < NODES; i++) {
    nodes[i].next = &nodes[(i + STRIDE) % NODES];
    nodes[i].value = (uint64_t)i * 3 + 1;
  }
}

// No stores while the list is walked
NOINLINE static uint64_t chase(const struct node *p, int hops) {
  uint64_t sum = 0;
  for (int k = 0; k < hops; k++) {
    sum += p->value;
    p = p->next;
  }
  return sum + (uint64_t)(p - nodes);
}

int main(void) {
  uint64_t expected = 0;

  build();
  for (int i = 0; i < NODES; i++) expected += (uint64_t)i * 3 + 1;
  return chase(&nodes[0], NODES * PASSES) != PASSES * expected;
}
