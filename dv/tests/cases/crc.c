// CRC-32 and CRC-16 over a generated buffer

#include <stdint.h>

#define BUFFER_SIZE 1024

uint8_t buffer[BUFFER_SIZE];
uint32_t crc_table[256];
uint32_t results[4];

static uint32_t crc32_bitwise(const uint8_t *data, int length) {
  uint32_t crc = 0xFFFFFFFFu;
  for (int index = 0; index < length; index++) {
    crc ^= data[index];
    for (int bit = 0; bit < 8; bit++) {
      crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1u)));
    }
  }
  return ~crc;
}

static void crc32_make_table(void) {
  for (uint32_t value = 0; value < 256; value++) {
    uint32_t crc = value;
    for (int bit = 0; bit < 8; bit++) {
      crc = (crc & 1u) ? (crc >> 1) ^ 0xEDB88320u : crc >> 1;
    }
    crc_table[value] = crc;
  }
}

static uint32_t crc32_table(const uint8_t *data, int length) {
  uint32_t crc = 0xFFFFFFFFu;
  for (int index = 0; index < length; index++) {
    crc = crc_table[(crc ^ data[index]) & 0xFFu] ^ (crc >> 8);
  }
  return ~crc;
}

static uint16_t crc16_ccitt(const uint8_t *data, int length) {
  uint16_t crc = 0xFFFFu;
  for (int index = 0; index < length; index++) {
    crc ^= (uint16_t)(data[index] << 8);
    for (int bit = 0; bit < 8; bit++) {
      crc = (crc & 0x8000u) ? (uint16_t)((crc << 1) ^ 0x1021u) : (uint16_t)(crc << 1);
    }
  }
  return crc;
}

int main(void) {
  uint32_t state = 1;
  for (int index = 0; index < BUFFER_SIZE; index++) {
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    buffer[index] = (uint8_t)state;
  }

  crc32_make_table();
  results[0] = crc32_bitwise(buffer, 256);
  results[1] = crc32_table(buffer, BUFFER_SIZE);
  results[2] = crc16_ccitt(buffer, 512);

  // Patch a few bytes in place and check again
  for (int index = 3; index < BUFFER_SIZE; index += 97) buffer[index] ^= (uint8_t)index;
  results[3] = crc32_table(buffer, BUFFER_SIZE);
  return (int)(results[0] ^ results[1] ^ results[2] ^ results[3]);
}
