// Insertion sort kernel

#include <stdint.h>
#include <string.h>

#define LENGTH 40
#define ROUNDS 6

static const int16_t seed_values[LENGTH] = {
  31, -4, 17, 88, 0, -56, 12, 12, 73, -9, 5, 44, -30, 61, 2, 19, -77, 8, 90, -1,
  27, 33, -12, 64, 7, -45, 15, 3, 58, -20, 11, 49, -66, 21, 36, -8, 70, 1, -3, 25,
};

static void insertion_sort(int16_t *values, int length)
{
  for (int i = 1; i < length; i++) {
    int16_t key = values[i];
    int j = i - 1;

    while (j >= 0 && values[j] > key) {
      values[j + 1] = values[j];
      j--;
    }
    values[j + 1] = key;
  }
}

int main(void)
{
  int16_t values[LENGTH];
  int32_t seed_sum = 0;

  for (int i = 0; i < LENGTH; i++) {
    seed_sum += seed_values[i];
  }

  for (int round = 0; round < ROUNDS; round++) {
    int32_t sum = 0;

    memcpy(values, seed_values, sizeof(values));
    insertion_sort(values, LENGTH);

    // Check order and contents
    for (int i = 0; i < LENGTH; i++) {
      sum += values[i];
      if (i > 0 && values[i - 1] > values[i]) {
        return 1;
      }
    }
    if (sum != seed_sum) {
      return 2;
    }
  }
  return 0;
}
