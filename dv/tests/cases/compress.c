// ============================================================================
// compress.c : predictive Rice coding of a sample block
// ============================================================================

#include <stdint.h>

#define NUM_SAMPLES 256
#define BLOCK_SIZE  16
#define OUT_BYTES   1024

struct bit_writer {
  uint8_t *buffer;
  uint32_t position;
  uint64_t pending;
  uint32_t pending_bits;
};

static int16_t  samples[NUM_SAMPLES];
static uint16_t residuals[NUM_SAMPLES];
static uint8_t  packed[OUT_BYTES];
static uint8_t  block_k[NUM_SAMPLES / BLOCK_SIZE];
static uint32_t noise_state = 0xC0FFEEu;
volatile uint32_t packed_length;
volatile uint32_t packed_crc;

static uint32_t noise(void)
{
  noise_state ^= noise_state << 13;
  noise_state ^= noise_state >> 17;
  noise_state ^= noise_state << 5;
  return noise_state;
}

static void make_samples(void)
{
  int32_t level = 2000;
  int32_t slope = 3;

  for (unsigned i = 0; i < NUM_SAMPLES; i++) {
    if ((i & 63) == 0) {
      slope = -slope;
    }
    level += slope;
    samples[i] = (int16_t)(level + (int32_t)(noise() & 0x1f) - 16);
  }
}

static uint16_t fold(int32_t delta)
{
  return (uint16_t)(delta >= 0 ? 2 * delta : -2 * delta - 1);
}

static void predict(void)
{
  int16_t previous = samples[0];

  residuals[0] = fold(previous);
  for (unsigned i = 1; i < NUM_SAMPLES; i++) {
    residuals[i] = fold((int32_t)samples[i] - previous);
    previous = samples[i];
  }
}

static unsigned choose_k(const uint16_t *block)
{
  uint32_t sum = 0;
  unsigned k = 0;

  for (unsigned i = 0; i < BLOCK_SIZE; i++) {
    sum += block[i];
  }
  while (k < 12 && ((uint32_t)BLOCK_SIZE << (k + 1)) <= sum) {
    k++;
  }
  return k;
}

static void put_bits(struct bit_writer *writer, uint64_t value, unsigned count)
{
  writer->pending |= value << writer->pending_bits;
  writer->pending_bits += count;
  while (writer->pending_bits >= 8) {
    writer->buffer[writer->position++] = (uint8_t)writer->pending;
    writer->pending >>= 8;
    writer->pending_bits -= 8;
  }
}

static void flush_bits(struct bit_writer *writer)
{
  if (writer->pending_bits > 0) {
    writer->buffer[writer->position++] = (uint8_t)writer->pending;
  }
  writer->pending = 0;
  writer->pending_bits = 0;
}

static uint32_t crc32(const uint8_t *data, uint32_t length)
{
  uint32_t crc = 0xFFFFFFFFu;

  for (uint32_t i = 0; i < length; i++) {
    crc ^= data[i];
    for (unsigned b = 0; b < 8; b++) {
      crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1u)));
    }
  }
  return ~crc;
}

int main(void)
{
  struct bit_writer writer = {packed, 0, 0, 0};

  make_samples();
  predict();

  for (unsigned b = 0; b < NUM_SAMPLES / BLOCK_SIZE; b++) {
    const uint16_t *block = &residuals[b * BLOCK_SIZE];
    unsigned k = choose_k(block);

    block_k[b] = (uint8_t)k;
    put_bits(&writer, k, 4);
    for (unsigned i = 0; i < BLOCK_SIZE; i++) {
      unsigned quotient = block[i] >> k;

      if (quotient > 16) {
        put_bits(&writer, 0xFFFFu, 16);
        put_bits(&writer, 0, 1);
        put_bits(&writer, block[i], 16);
      } else {
        put_bits(&writer, (1u << quotient) - 1, quotient + 1);
        put_bits(&writer, block[i] & ((1u << k) - 1), k);
      }
    }
  }
  flush_bits(&writer);

  packed_length = writer.position;
  packed_crc = crc32(packed, writer.position);
  return 0;
}
