// Unrolled FIR filter kernel

#include <stdint.h>

#define TAPS 8
#define SAMPLES 256
#define ROUNDS 8

static int32_t input[SAMPLES + TAPS] = {[0 ... SAMPLES + TAPS - 1] = 5};
static int32_t output[SAMPLES];
static const int32_t taps[TAPS] = {3, -1, 4, 1, -5, 9, 2, -6};

// Keep the taps in registers and the sum in the loop, so that each sample is one long run
static int64_t fir(const int32_t *x, int32_t *y, int count)
{
  int64_t sum = 0;
  int32_t c0 = taps[0], c1 = taps[1], c2 = taps[2], c3 = taps[3];
  int32_t c4 = taps[4], c5 = taps[5], c6 = taps[6], c7 = taps[7];

  for (int n = 0; n < count; n++) {
    const int32_t *p = x + n;
    y[n] = c0 * p[0] + c1 * p[1] + c2 * p[2] + c3 * p[3] +
           c4 * p[4] + c5 * p[5] + c6 * p[6] + c7 * p[7];
    sum += y[n];
  }
  return sum;
}

int main(void)
{
  int64_t total = 0;
  int64_t expected = 0;
  int32_t tap_sum = 0;

  for (int k = 0; k < TAPS; k++) {
    tap_sum += taps[k];
  }

  for (int round = 0; round < ROUNDS; round++) {
    total += fir(input, output, SAMPLES);
  }

  // A constant input gives a constant output
  expected = (int64_t)ROUNDS * SAMPLES * 5 * tap_sum;
  return total != expected;
}
