// memcpy and memset for block moves that the compiler turns into calls

#include "kernel.h"

void *memcpy(void *dst, const void *src, size_t n) {
  uint8_t *d = dst;
  const uint8_t *s = src;

  if ((((uintptr_t)d | (uintptr_t)s) & 7) == 0) {
    for (; n >= 8; n -= 8, d += 8, s += 8) *(uint64_t *)d = *(const uint64_t *)s;
  }
  for (; n > 0; n--) *d++ = *s++;
  return dst;
}

void *memset(void *dst, int value, size_t n) {
  uint8_t *d = dst;
  uint64_t word = (uint8_t)value * 0x0101010101010101ull;

  for (; n > 0 && ((uintptr_t)d & 7) != 0; n--) *d++ = (uint8_t)value;
  for (; n >= 8; n -= 8, d += 8) *(uint64_t *)d = word;
  for (; n > 0; n--) *d++ = (uint8_t)value;
  return dst;
}
