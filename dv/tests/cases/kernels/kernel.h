// Shared helpers for the trace kernels

#ifndef KERNEL_H
#define KERNEL_H

#include <stddef.h>
#include <stdint.h>

#define NOINLINE __attribute__((noinline))
#define NOINIT __attribute__((section(".noinit")))

// Compiler barrier: keeps a store and a later load of the same bytes as two accesses
#define BARRIER() __asm__ volatile("" ::: "memory")

void *memcpy(void *dst, const void *src, size_t n);
void *memset(void *dst, int value, size_t n);

static inline uint64_t lcg_next(uint64_t *state) {
  *state = *state * 6364136223846793005ull + 1442695040888963407ull;
  return *state >> 33;
}

#endif
