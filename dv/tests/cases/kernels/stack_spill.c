// Stack spills: callee-saved spills and fills around calls, and spills under register pressure

#include "kernel.h"

#define TREE_DEPTH 5
#define TREE_ROUNDS 6
#define TREE_NODES (2 << TREE_DEPTH)
#define LIVE 32

static uint64_t heap_seed[TREE_NODES];
static uint64_t heap_value[TREE_NODES];
static uint64_t live_init[LIVE];

NOINLINE static uint64_t mix(uint64_t x) {
  x ^= x >> 31;
  x *= 0x9e3779b97f4a7c15ull;
  return x ^ (x >> 29);
}

static uint64_t left_seed(uint64_t s) { return s * 3 + 1; }
static uint64_t right_seed(uint64_t s) { return s ^ 0x5555aaaa5555aaaaull; }

static uint64_t combine(uint64_t s, uint64_t left, uint64_t right) {
  return (left + 3 * right) ^ (s >> 7);
}

// Several values stay live across the two recursive calls, so they sit in s registers
NOINLINE static uint64_t tree(int depth, uint64_t seed) {
  if (depth == 0) return mix(seed);
  uint64_t a = mix(seed);
  uint64_t left = tree(depth - 1, left_seed(seed));
  uint64_t b = mix(a + left);
  uint64_t right = tree(depth - 1, right_seed(seed));
  uint64_t c = mix(b ^ right);
  return combine(seed, left, right) + (a ^ b ^ c) - mix(a + c);
}

// The same tree bottom-up over a heap-ordered array
NOINLINE static uint64_t tree_flat(uint64_t seed) {
  heap_seed[1] = seed;
  for (int i = 1; i < TREE_NODES / 2; i++) {
    heap_seed[2 * i] = left_seed(heap_seed[i]);
    heap_seed[2 * i + 1] = right_seed(heap_seed[i]);
  }
  for (int i = TREE_NODES - 1; i >= 1; i--) {
    uint64_t s = heap_seed[i];
    if (i >= TREE_NODES / 2) {
      heap_value[i] = mix(s);
    } else {
      uint64_t left = heap_value[2 * i];
      uint64_t right = heap_value[2 * i + 1];
      uint64_t a = mix(s);
      uint64_t b = mix(a + left);
      uint64_t c = mix(b ^ right);
      heap_value[i] = combine(s, left, right) + (a ^ b ^ c) - mix(a + c);
    }
  }
  return heap_value[1];
}

// Four doubles live across calls go to fs0 to fs3
NOINLINE static double scale(double x) { return x * 0.5 + 1.0; }

NOINLINE static double fp_chain(int n, double start) {
  double a = start;
  double b = 2.0;
  double c = 3.0;
  double d = 0.0;
  for (int i = 0; i < n; i++) {
    a = scale(a) + b;
    b = scale(b) * 0.75 + c;
    c = scale(c + a);
    d += a - c;
  }
  return a + b + c + d;
}

// More live values than registers, so the loop spills and fills its own frame
NOINLINE static uint64_t pressure(const uint64_t *in, int rounds) {
  uint64_t v[LIVE];
  for (int k = 0; k < LIVE; k++) v[k] = in[k];
  for (int r = 0; r < rounds; r++) {
#pragma GCC unroll 32
    for (int k = 0; k < LIVE; k++) v[k] = v[k] * 5 + v[(k + 1) % LIVE] + (uint64_t)r;
  }
  uint64_t sum = 0;
  for (int k = 0; k < LIVE; k++) sum ^= v[k] << (k & 7);
  return sum;
}

// The callee writes a slot of the caller's frame, which the caller reads right back
NOINLINE static void put_slot(uint32_t *slots, int i) { slots[i & 3] = (uint32_t)i * 7u + 0x80000000u; }

NOINLINE static uint64_t frame_slots(int n) {
  uint32_t slots[4];
  uint64_t sum = 0;
  for (int i = 0; i < n; i++) {
    put_slot(slots, i);
    sum += slots[i & 3];
  }
  return sum;
}

int main(void) {
  int errors = 0;
  uint64_t expected = 0;

  for (int r = 0; r < TREE_ROUNDS; r++) {
    uint64_t seed = 0x1234 + (uint64_t)r * 0x9e37;
    if (tree(TREE_DEPTH, seed) != tree_flat(seed)) errors++;
  }

  // Many short calls, so that fs0 to fs3 are spilled and filled often
  double f = 0.0;
  for (int r = 0; r < 24; r++) f += fp_chain(3, 1.0 + r);
  if (!(f > 0.0 && f < 1.0e9)) errors++;

  for (int k = 0; k < LIVE; k++) live_init[k] = mix((uint64_t)k + 1);
  uint64_t p = pressure(live_init, 24);
  if (p == 0) errors++;

  for (int i = 0; i < 200; i++) expected += (uint32_t)i * 7u + 0x80000000u;
  if (frame_slots(200) != expected) errors++;
  return errors;
}
