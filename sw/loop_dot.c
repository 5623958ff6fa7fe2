// Integer dot product kernel

#include <stdint.h>

#define LENGTH 64
#define ROUNDS 24

static int32_t left[LENGTH];
static int32_t right[LENGTH];

static int64_t dot(const int32_t *a, const int32_t *b, int length)
{
  int64_t sum = 0;

  for (int i = 0; i < length; i++) {
    sum += (int64_t)a[i] * b[i];
  }
  return sum;
}

int main(void)
{
  int64_t total = 0;
  int64_t expected = 0;

  for (int i = 0; i < LENGTH; i++) {
    left[i] = i + 1;
    right[i] = 2 * i - 7;
  }
  for (int round = 0; round < ROUNDS; round++) {
    total += dot(left, right, LENGTH);
  }

  // Closed form of the sum of (i + 1) * (2i - 7)
  for (int64_t i = 0; i < LENGTH; i++) {
    expected += ROUNDS * ((i + 1) * (2 * i - 7));
  }
  return total != expected;
}
