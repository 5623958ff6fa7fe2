// Bitwise CRC-32 kernel

#include <stdint.h>
#include <string.h>

static uint32_t crc32(const uint8_t *data, size_t length)
{
  uint32_t crc = 0xffffffffu;

  for (size_t i = 0; i < length; i++) {
    crc ^= data[i];
    for (int bit = 0; bit < 8; bit++) {
      crc = (crc >> 1) ^ (0xedb88320u & -(crc & 1u));
    }
  }
  return ~crc;
}

int main(void)
{
  static const char check[] = "123456789";
  uint32_t result = 0;

  // Run the standard check string several times
  for (int round = 0; round < 40; round++) {
    result = crc32((const uint8_t *)check, strlen(check));
    if (result != 0xcbf43926u) {
      return 1;
    }
  }
  return 0;
}
