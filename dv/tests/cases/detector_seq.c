// ============================================================================
// detector_seq.c : detector exposure sequencing loop
// ============================================================================

#include <stdint.h>

#define NUM_EXPOSURES 6
#define NUM_STEPS     8
#define NUM_PIXELS    48
#define FULL_WELL     60000u

enum step_kind {
  STEP_RESET,
  STEP_CLEAR,
  STEP_INTEGRATE,
  STEP_READ,
  STEP_IDLE
};

struct step {
  uint8_t  kind;
  uint8_t  lines;
  uint16_t ticks;
  uint32_t clock_pattern;
};

struct frame_header {
  uint32_t exposure;
  uint32_t ticks;
  uint64_t sum;
  uint16_t saturated;
  uint16_t peak;
  float    mean;
  double   scaled;
};

static const struct step sequence[NUM_STEPS] = {
  {STEP_RESET,     1,  12, 0x0000A5A5u},
  {STEP_CLEAR,     4,  30, 0x00005A5Au},
  {STEP_INTEGRATE, 0, 200, 0x000000FFu},
  {STEP_READ,      2,  24, 0x0000F00Fu},
  {STEP_INTEGRATE, 0, 120, 0x000000F0u},
  {STEP_READ,      2,  24, 0x00000FF0u},
  {STEP_CLEAR,     1,  10, 0x00003C3Cu},
  {STEP_IDLE,      0,   6, 0x00000000u}
};

static const double gain_table[4] = {1.0, 1.5, 2.25, 0.8125};

static uint16_t pixels[NUM_PIXELS];
static uint32_t clock_words[NUM_STEPS * 4];
static struct frame_header headers[NUM_EXPOSURES];
static uint32_t random_state = 0x1234567u;
volatile uint64_t result_checksum;

static uint32_t next_random(void)
{
  random_state = random_state * 1664525u + 1013904223u;
  return random_state >> 8;
}

static uint32_t expand_clock(uint32_t pattern, unsigned lines)
{
  uint32_t word = pattern;

  for (unsigned i = 0; i < lines; i++) {
    word = (word << 3) | (word >> 29);
    word ^= pattern;
  }
  return word;
}

static void integrate(unsigned ticks, unsigned exposure)
{
  for (unsigned i = 0; i < NUM_PIXELS; i++) {
    uint32_t charge = pixels[i] + ((ticks * (i + exposure + 1)) >> 2) + (next_random() & 0x3ff);

    pixels[i] = (uint16_t)(charge > FULL_WELL ? FULL_WELL : charge);
  }
}

static void read_out(struct frame_header *header, unsigned exposure)
{
  uint64_t sum = 0;
  uint16_t peak = 0;
  uint16_t saturated = 0;

  for (unsigned i = 0; i < NUM_PIXELS; i++) {
    uint16_t value = pixels[i];

    sum += value;
    if (value > peak) {
      peak = value;
    }
    if (value >= FULL_WELL) {
      saturated++;
    }
  }

  header->sum += sum;
  header->peak = peak > header->peak ? peak : header->peak;
  header->saturated += saturated;
  header->mean = (float)sum / (float)NUM_PIXELS;
  header->scaled = (double)sum * gain_table[exposure & 3] / 1024.0;
}

static void clear_pixels(unsigned lines)
{
  for (unsigned i = 0; i < NUM_PIXELS; i++) {
    pixels[i] = (uint16_t)(pixels[i] >> lines);
  }
}

int main(void)
{
  uint64_t checksum = 0;

  for (unsigned exposure = 0; exposure < NUM_EXPOSURES; exposure++) {
    struct frame_header *header = &headers[exposure];

    header->exposure = exposure;

    for (unsigned s = 0; s < NUM_STEPS; s++) {
      const struct step *step = &sequence[s];

      clock_words[s * 4 + (exposure & 3)] = expand_clock(step->clock_pattern, step->lines + exposure);
      header->ticks += step->ticks;

      switch (step->kind) {
        case STEP_RESET:
          for (unsigned i = 0; i < NUM_PIXELS; i++) {
            pixels[i] = (uint16_t)(next_random() & 0xff);
          }
          break;
        case STEP_CLEAR:
          clear_pixels(step->lines);
          break;
        case STEP_INTEGRATE:
          integrate(step->ticks, exposure);
          break;
        case STEP_READ:
          read_out(header, exposure);
          break;
        default:
          break;
      }
    }

    checksum = (checksum << 7) ^ (checksum >> 57) ^ header->sum ^ header->peak;
    checksum += (uint64_t)header->scaled;
  }

  result_checksum = checksum;
  return 0;
}
