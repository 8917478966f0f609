// Random byte, halfword and word stores and loads over a few words, and stores to a sink page

#include <stdint.h>

#define MIX_WORDS 4
#define MIX_STEPS 2500
#define SINK_OFFSET 0x80000u
#define SINK_WORDS 1024u

volatile uint32_t mix_words[MIX_WORDS];
uint32_t mix_sums[4];

int main(void);

// The sink page lies 512 KiB above the program, outside the compared data region
static volatile uint32_t *sink_page(void) {
  uintptr_t base = ((uintptr_t)&main + SINK_OFFSET) & ~(uintptr_t)0xFFFu;
  return (volatile uint32_t *)base;
}

static uint32_t next_random(uint32_t *state) {
  uint32_t value = *state;
  value ^= value << 13;
  value ^= value >> 17;
  value ^= value << 5;
  *state = value;
  return value;
}

int main(void) {
  volatile uint8_t *bytes = (volatile uint8_t *)mix_words;
  volatile uint16_t *halves = (volatile uint16_t *)mix_words;
  volatile uint32_t *sink = sink_page();
  uint32_t state = 0x2f6b1c35u;
  uint32_t sum = 0;

  for (int step = 0; step < MIX_STEPS; step++) {
    uint32_t value = next_random(&state);
    uint32_t offset = (value >> 8) & (MIX_WORDS * 4 - 1);

    // One access of a random size and kind
    switch (value & 7u) {
      case 0:
      case 1:
        bytes[offset] = (uint8_t)(value >> 16);
        break;
      case 2:
        halves[offset >> 1] = (uint16_t)(value >> 12);
        break;
      case 3:
        mix_words[offset >> 2] = value;
        break;
      case 4:
        sum += bytes[offset];
        break;
      case 5:
        sum += halves[offset >> 1];
        break;
      default:
        sum = sum * 31u + mix_words[offset >> 2];
        break;
    }

    // A store to the sink now and then
    if (((value >> 3) & 7u) == 0) {
      sink[(value >> 20) & (SINK_WORDS - 1)] = sum;
    }
  }

  mix_sums[0] = sum;
  mix_sums[1] = state;
  return (int)sum;
}
