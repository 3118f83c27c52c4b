// Struct copies of several sizes, and narrow reads after wide writes and wide after narrow

#include "kernel.h"

#define COUNT 24

struct small3 {
  uint8_t a, b, c;
};

struct rec12 {
  uint32_t id;
  uint16_t kind;
  uint8_t flags, level;
  int32_t delta;
};

struct rec24 {
  uint64_t key;
  uint32_t count;
  int16_t bias;
  uint8_t tag, mode;
  double weight;
};

struct rec56 {
  uint64_t word[7];
};

struct blob200 {
  uint8_t byte[200];
};

union granule {
  uint64_t dword;
  uint32_t word[2];
  int32_t sword[2];
  uint16_t half[4];
  int16_t shalf[4];
  uint8_t byte[8];
  int8_t sbyte[8];
};

static struct small3 src3[COUNT], dst3[COUNT];
static struct rec12 src12[COUNT], dst12[COUNT];
static struct rec24 src24[COUNT], dst24[COUNT];
static struct rec56 src56[COUNT / 4], dst56[COUNT / 4];
static struct blob200 src200[2], dst200[2];
static union granule cells[16];

NOINLINE static void fill_sources(uint64_t seed) {
  uint64_t state = seed;
  for (int i = 0; i < COUNT; i++) {
    uint64_t r = lcg_next(&state);
    src3[i] = (struct small3){(uint8_t)r, (uint8_t)(r >> 8), (uint8_t)(0x80 | r >> 16)};
    src12[i] = (struct rec12){(uint32_t)r | 0x80000000u, (uint16_t)(r >> 5), (uint8_t)i, 0xff, -(int32_t)i};
    src24[i] = (struct rec24){r * 0x100000001ull, (uint32_t)(r >> 3), (int16_t)-i, (uint8_t)i, 0x80,
                              (double)(int64_t)r * 0.25};
  }
  for (int i = 0; i < COUNT / 4; i++)
    for (int k = 0; k < 7; k++) src56[i].word[k] = lcg_next(&state) << 17 | (uint64_t)k;
  for (int i = 0; i < 2; i++)
    for (int k = 0; k < 200; k++) src200[i].byte[k] = (uint8_t)(k * 13 + i);
}

// By value in and out, so each copy also passes through the stack
NOINLINE static struct rec24 bump24(struct rec24 r) {
  r.count += 1;
  r.bias -= 3;
  r.weight = r.weight * 0.5 + 1.0;
  return r;
}

NOINLINE static struct rec12 flip12(struct rec12 r) {
  r.flags ^= 0x81;
  r.delta = -r.delta;
  return r;
}

NOINLINE static void copy_all(int shift) {
  for (int i = 0; i < COUNT; i++) {
    int j = (i + shift) % COUNT;
    dst3[j] = src3[i];
    dst12[j] = flip12(src12[i]);
    dst24[j] = bump24(src24[i]);
  }
  for (int i = 0; i < COUNT / 4; i++) dst56[(i + shift) % (COUNT / 4)] = src56[i];
  dst200[shift & 1] = src200[0];
  dst200[~shift & 1] = src200[1];
}

NOINLINE static uint64_t check_copies(int shift) {
  uint64_t errors = 0;
  for (int i = 0; i < COUNT; i++) {
    int j = (i + shift) % COUNT;
    errors += dst3[j].a != src3[i].a || dst3[j].b != src3[i].b || dst3[j].c != src3[i].c;
    errors += dst12[j].id != src12[i].id || dst12[j].kind != src12[i].kind ||
              dst12[j].flags != (uint8_t)(src12[i].flags ^ 0x81) || dst12[j].level != src12[i].level ||
              dst12[j].delta != -src12[i].delta;
    errors += dst24[j].key != src24[i].key || dst24[j].count != src24[i].count + 1 ||
              dst24[j].bias != (int16_t)(src24[i].bias - 3) || dst24[j].tag != src24[i].tag ||
              dst24[j].mode != src24[i].mode || dst24[j].weight != src24[i].weight * 0.5 + 1.0;
  }
  for (int i = 0; i < COUNT / 4; i++)
    for (int k = 0; k < 7; k++) errors += dst56[(i + shift) % (COUNT / 4)].word[k] != src56[i].word[k];
  for (int k = 0; k < 200; k++)
    errors += dst200[shift & 1].byte[k] != src200[0].byte[k] || dst200[~shift & 1].byte[k] != src200[1].byte[k];
  return errors;
}

// Writes go through a volatile pointer so that they keep their size. Reads are plain
// loads after a barrier, because GCC loads a volatile signed byte or half with lbu or lhu.

// One doubleword written, then read back in every narrower size and sign
NOINLINE static uint64_t narrow_after_wide(uint64_t value) {
  uint64_t errors = 0;
  for (int c = 0; c < 16; c++) {
    volatile union granule *out = &cells[c];
    const union granule *in = &cells[c];
    uint64_t v = value ^ ((uint64_t)c * 0x8080808080808080ull);
    out->dword = v;
    BARRIER();
    uint64_t unsigned_sum = in->byte[c & 7] + in->half[c & 3] + (uint64_t)in->word[c & 1];
    int64_t signed_sum = in->sbyte[(c + 3) & 7] + in->shalf[(c + 1) & 3] + (int64_t)in->sword[~c & 1];
    errors += unsigned_sum != (uint8_t)(v >> 8 * (c & 7)) + (uint16_t)(v >> 16 * (c & 3)) +
                                  (uint64_t)(uint32_t)(v >> 32 * (c & 1));
    errors += signed_sum != (int8_t)(v >> 8 * ((c + 3) & 7)) + (int16_t)(v >> 16 * ((c + 1) & 3)) +
                                (int64_t)(int32_t)(v >> 32 * (~c & 1));
  }
  return errors;
}

// Bytes, halves and words written one by one, then read back as one doubleword
NOINLINE static uint64_t wide_after_narrow(uint64_t value) {
  uint64_t errors = 0;
  for (int c = 0; c < 16; c++) {
    volatile union granule *out = &cells[c];
    const union granule *in = &cells[c];
    uint64_t v = value * (uint64_t)(c + 1);
    if (c % 3 == 0) {
      for (int k = 0; k < 8; k++) out->byte[k] = (uint8_t)(v >> 8 * k);
    } else if (c % 3 == 1) {
      for (int k = 0; k < 4; k++) out->half[k] = (uint16_t)(v >> 16 * k);
    } else {
      out->word[0] = (uint32_t)v;
      out->byte[5] = (uint8_t)(v >> 40);
      out->half[3] = (uint16_t)(v >> 48);
      out->byte[4] = (uint8_t)(v >> 32);
    }
    BARRIER();
    errors += in->dword != v;
    errors += in->sword[1] != (int32_t)(v >> 32);
  }
  return errors;
}

int main(void) {
  uint64_t errors = 0;

  fill_sources(0xc0ffee);
  for (int shift = 0; shift < 3; shift++) {
    copy_all(shift);
    errors += check_copies(shift);
  }
  errors += narrow_after_wide(0xfedcba9880706050ull);
  errors += narrow_after_wide(0x0123456789abcdefull);
  errors += wide_after_narrow(0x8badf00d80ff7f01ull);
  errors += wide_after_narrow(0x00000000ffffffffull);
  return errors != 0;
}
