// Histogram updates: byte, signed byte and word counters incremented in memory

#include "kernel.h"

#define SAMPLES 1536
#define HOT_VALUE 0x2a
#define WORD_BINS 64
#define SIGNED_BINS 16
#define WORD_START 0x7ffffff0u
#define SIGNED_START 0x70

static uint8_t samples[SAMPLES];
static uint8_t byte_bins[256];
static uint32_t reference[256];
static uint32_t word_bins[WORD_BINS];
static int8_t signed_bins[SIGNED_BINS];

// One hot value a quarter of the time, in runs, so that its byte bin wraps 255 to 0
NOINLINE static void fill_samples(uint64_t seed) {
  uint64_t state = seed;

  for (int i = 0; i < SAMPLES; i++) {
    uint64_t r = lcg_next(&state);
    samples[i] = (i & 3) == 0 || (i & 63) < 6 ? HOT_VALUE : (uint8_t)r;
  }
}

NOINLINE static void count(const uint8_t *data, int n) {
  for (int i = 0; i < n; i++) {
    uint8_t value = data[i];
    byte_bins[value]++;
    reference[value]++;
    word_bins[value % WORD_BINS]++;
    signed_bins[value % SIGNED_BINS]++;
  }
}

int main(void) {
  uint64_t word_total = 0;
  int64_t signed_total = 0;
  uint64_t expected_signed = 0;
  int errors = 0;

  for (int i = 0; i < WORD_BINS; i++) word_bins[i] = WORD_START;
  for (int i = 0; i < SIGNED_BINS; i++) signed_bins[i] = SIGNED_START;
  fill_samples(0x5eed);

  // Two halves, so the hot bins are read back between the passes
  count(samples, SAMPLES / 2);
  BARRIER();
  if (byte_bins[HOT_VALUE] != (uint8_t)reference[HOT_VALUE]) errors++;
  count(samples + SAMPLES / 2, SAMPLES / 2);

  // Checks: wrapped byte bins, word bins past bit 31 read back unsigned, signed bytes past 127
  if (reference[HOT_VALUE] <= 255 || byte_bins[HOT_VALUE] != (uint8_t)reference[HOT_VALUE]) errors++;
  for (int i = 0; i < 256; i++)
    if (byte_bins[i] != (uint8_t)reference[i]) errors++;
  for (int i = 0; i < WORD_BINS; i++) word_total += word_bins[i];
  if (word_total != (uint64_t)WORD_BINS * WORD_START + SAMPLES) errors++;
  for (int i = 0; i < SIGNED_BINS; i++) {
    uint32_t hits = 0;
    for (int v = i; v < 256; v += SIGNED_BINS) hits += reference[v];
    expected_signed += (int8_t)(uint8_t)(SIGNED_START + hits);
    signed_total += signed_bins[i];
  }
  if ((uint64_t)signed_total != expected_signed) errors++;
  return errors;
}
