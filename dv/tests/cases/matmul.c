// Integer matrix multiply with multiply and divide checks

#include <stdint.h>

#define SIZE 12

int32_t matrix_a[SIZE][SIZE];
int32_t matrix_b[SIZE][SIZE];
int32_t product[SIZE][SIZE];
int32_t quotients[SIZE];
uint32_t remainders[SIZE];
int64_t wide_sums[SIZE];
int32_t edge_results[16];

int main(void) {
  int32_t value = 7;
  for (int row = 0; row < SIZE; row++) {
    for (int column = 0; column < SIZE; column++) {
      value = value * 1103515245 + 12345;
      matrix_a[row][column] = value >> 12;
      value = value * 1103515245 + 12345;
      matrix_b[row][column] = (value >> 20) - 2048;
    }
  }

  for (int row = 0; row < SIZE; row++) {
    int64_t wide = 0;
    for (int column = 0; column < SIZE; column++) {
      int32_t sum = 0;
      for (int inner = 0; inner < SIZE; inner++) {
        sum += matrix_a[row][inner] * matrix_b[inner][column];
        wide += (int64_t)matrix_a[row][inner] * matrix_b[inner][column];
      }
      product[row][column] = sum;
    }
    wide_sums[row] = wide;
    quotients[row] = product[row][row] / (matrix_b[row][0] | 1);
    remainders[row] = (uint32_t)product[row][SIZE - 1 - row] % ((uint32_t)row + 3u);
  }

  // Division corner cases, read through volatile so the compiler keeps the instructions
  volatile int32_t zero = 0;
  volatile int32_t minus_one = -1;
  volatile int32_t most_negative = INT32_MIN;
  volatile uint32_t wide_unsigned = 0xFFFFFFF0u;
  edge_results[0] = 1234 / zero;
  edge_results[1] = 1234 % zero;
  edge_results[2] = (int32_t)((uint32_t)1234 / (uint32_t)zero);
  edge_results[3] = (int32_t)((uint32_t)1234 % (uint32_t)zero);
  edge_results[4] = most_negative / minus_one;
  edge_results[5] = most_negative % minus_one;
  edge_results[6] = (int32_t)(((int64_t)most_negative * minus_one) >> 32);
  edge_results[7] = (int32_t)(((uint64_t)wide_unsigned * wide_unsigned) >> 32);
  edge_results[8] = (int32_t)(((int64_t)most_negative * (uint64_t)wide_unsigned) >> 32);
  edge_results[9] = -7 / (zero + 2);
  edge_results[10] = -7 % (zero + 2);

  uint32_t checksum = 0;
  for (int row = 0; row < SIZE; row++) {
    for (int column = 0; column < SIZE; column++) {
      checksum = checksum * 33u ^ (uint32_t)product[row][column];
    }
    checksum += (uint32_t)wide_sums[row] ^ (uint32_t)(wide_sums[row] >> 32);
  }
  return (int)checksum;
}
