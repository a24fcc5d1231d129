// ============================================================================
// device_regs.c : register traffic to a device in the device region
// ============================================================================

#include <stdint.h>

#define DEVICE_ID    0x4D4C4E44u
#define NUM_CHANNELS 4
#define FIFO_DEPTH   8
#define NUM_ROUNDS   12

#define CONTROL_ENABLE 0x1u
#define CONTROL_START  0x2u
#define STATUS_DONE    0x100u

struct device_block {
  uint32_t id;
  uint32_t control;
  uint64_t timestamp;
  uint16_t threshold[NUM_CHANNELS];
  uint8_t  mode[8];
  uint32_t status;
  uint32_t reserved;
  uint32_t fifo[FIFO_DEPTH];
  int16_t  offset[NUM_CHANNELS];
  int8_t   trim[8];
  uint64_t result[NUM_CHANNELS];
};

// Only the identification word is preset; every other register is written
// before it is read, so a rerun after a reset sees the same values.
__attribute__((section(".device"), aligned(64)))
volatile struct device_block device = {
  .id = DEVICE_ID
};

static uint64_t totals[NUM_CHANNELS];
volatile uint64_t device_checksum;

static void configure(unsigned round)
{
  device.control = CONTROL_ENABLE;
  device.timestamp = 0x0123456789ABCDEFull + round;
  for (unsigned c = 0; c < NUM_CHANNELS; c++) {
    device.threshold[c] = (uint16_t)(0x8000u + 0x111u * (c + round));
    device.offset[c] = (int16_t)(-1000 + 700 * (int)c - 13 * (int)round);
  }
  for (unsigned m = 0; m < 8; m++) {
    device.mode[m] = (uint8_t)(0xF0u | (m + round));
    device.trim[m] = (int8_t)(m * 37 - 128 + round);
  }
}

static void fill_fifo(unsigned round)
{
  for (unsigned i = 0; i < FIFO_DEPTH; i++) {
    device.fifo[i] = (round << 24) ^ (i * 0x01010101u) ^ 0x5A5A00A5u;
  }
  device.status = STATUS_DONE | round;
}

static uint64_t drain(unsigned round)
{
  uint64_t sum = 0;
  unsigned polls = 0;

  device.control = CONTROL_ENABLE | CONTROL_START;
  while ((device.status & STATUS_DONE) == 0 && polls < 4) {
    polls++;
  }

  for (unsigned i = 0; i < FIFO_DEPTH; i++) {
    sum += device.fifo[i];
  }
  for (unsigned c = 0; c < NUM_CHANNELS; c++) {
    int64_t corrected = (int64_t)device.threshold[c] + device.offset[c] + device.trim[c];

    sum ^= (uint64_t)corrected << (c * 8);
    totals[c] += (uint64_t)corrected;
    device.result[c] = totals[c];
  }
  sum += device.mode[round & 7];
  sum += device.timestamp;
  return sum;
}

int main(void)
{
  uint64_t checksum = device.id;

  for (unsigned round = 0; round < NUM_ROUNDS; round++) {
    configure(round);
    fill_fifo(round);
    checksum = (checksum << 5) + (checksum >> 59) + drain(round);
  }

  device.control = 0;
  device_checksum = checksum;
  return 0;
}
