// Sorting of words, halfwords and bytes

#include <stdint.h>

#define WORD_COUNT 160
#define HALF_COUNT 96
#define BYTE_COUNT 128

int32_t words[WORD_COUNT];
uint16_t halves[HALF_COUNT];
int8_t bytes[BYTE_COUNT];
uint32_t seed = 0x2545F491u;

static uint32_t next_random(void) {
  seed = seed * 1664525u + 1013904223u;
  return seed;
}

static void quick_sort(int32_t *data, int low, int high) {
  while (low < high) {
    int32_t pivot = data[(low + high) / 2];
    int left = low;
    int right = high;
    while (left <= right) {
      while (data[left] < pivot) left++;
      while (data[right] > pivot) right--;
      if (left <= right) {
        int32_t swap = data[left];
        data[left] = data[right];
        data[right] = swap;
        left++;
        right--;
      }
    }
    // Recurse into the smaller part to bound the stack
    if (right - low < high - left) {
      quick_sort(data, low, right);
      low = left;
    } else {
      quick_sort(data, left, high);
      high = right;
    }
  }
}

static void insertion_sort_halves(uint16_t *data, int count) {
  for (int index = 1; index < count; index++) {
    uint16_t value = data[index];
    int position = index - 1;
    while (position >= 0 && data[position] > value) {
      data[position + 1] = data[position];
      position--;
    }
    data[position + 1] = value;
  }
}

static void bubble_sort_bytes(int8_t *data, int count) {
  for (int pass = 0; pass < count - 1; pass++) {
    int swapped = 0;
    for (int index = 0; index < count - 1 - pass; index++) {
      if (data[index] > data[index + 1]) {
        int8_t swap = data[index];
        data[index] = data[index + 1];
        data[index + 1] = swap;
        swapped = 1;
      }
    }
    if (!swapped) break;
  }
}

int main(void) {
  uint32_t checksum = 0;

  for (int index = 0; index < WORD_COUNT; index++) words[index] = (int32_t)next_random();
  for (int index = 0; index < HALF_COUNT; index++) halves[index] = (uint16_t)(next_random() >> 7);
  for (int index = 0; index < BYTE_COUNT; index++) bytes[index] = (int8_t)(next_random() >> 13);

  quick_sort(words, 0, WORD_COUNT - 1);
  insertion_sort_halves(halves, HALF_COUNT);
  bubble_sort_bytes(bytes, BYTE_COUNT);

  // Check the order and fold everything into a checksum
  for (int index = 0; index < WORD_COUNT; index++) {
    if (index > 0 && words[index - 1] > words[index]) checksum ^= 0x80000000u;
    checksum = (checksum << 5 | checksum >> 27) ^ (uint32_t)words[index];
  }
  for (int index = 0; index < HALF_COUNT; index++) {
    if (index > 0 && halves[index - 1] > halves[index]) checksum ^= 0x40000000u;
    checksum = checksum * 31u + halves[index];
  }
  for (int index = 0; index < BYTE_COUNT; index++) {
    if (index > 0 && bytes[index - 1] > bytes[index]) checksum ^= 0x20000000u;
    checksum = checksum * 17u + (uint32_t)bytes[index];
  }
  return (int)checksum;
}
