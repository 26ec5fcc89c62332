/* ============================================================================
 * nsd_random.c
 * Test draws shared by both simulators
 * ============================================================================ */

#include <stdint.h>

/* The simulators' own $urandom streams differ, so tests and testbench models
 * whose stimulus must be the same in both draw from here instead. Each user
 * has its own stream, so the SPI phases never shift a test's fault draws. */
#ifdef __cplusplus
extern "C" {
#endif
void nsd_random_seed(int seed);
unsigned nsd_random_range(unsigned high, unsigned low);
void nsd_random_stream_seed(int stream, int seed);
unsigned nsd_random_stream_range(int stream, unsigned high, unsigned low);
#ifdef __cplusplus
}
#endif

/* ----------------------------------------------------------------------------
 * Streams
 * ---------------------------------------------------------------------------- */
#define RANDOM_STREAMS 4

enum {
  STREAM_TEST = 0
};

static uint64_t random_state[RANDOM_STREAMS] = {
  0x9E3779B97F4A7C15ULL, 0x9E3779B97F4A7C15ULL, 0x9E3779B97F4A7C15ULL, 0x9E3779B97F4A7C15ULL
};

static int stream_index(int stream)
{
  return (stream >= 0 && stream < RANDOM_STREAMS) ? stream : RANDOM_STREAMS - 1;
}

void nsd_random_stream_seed(int stream, int seed)
{
  int index = stream_index(stream);

  random_state[index] = 0x9E3779B97F4A7C15ULL ^ ((uint64_t)(uint32_t)seed * 0xD1B54A32D192ED03ULL)
                        ^ ((uint64_t)index << 56);
  if (random_state[index] == 0) random_state[index] = 1;
}

/* Uniform over low..high inclusive, either order, as $urandom_range */
unsigned nsd_random_stream_range(int stream, unsigned high, unsigned low)
{
  uint64_t *state = &random_state[stream_index(stream)];
  uint64_t  span;

  if (low > high) {
    unsigned swap = low;
    low = high;
    high = swap;
  }
  *state ^= *state >> 12;
  *state ^= *state << 25;
  *state ^= *state >> 27;
  span = (uint64_t)(high - low) + 1;
  return low + (unsigned)(((*state * 0x2545F4914F6CDD1DULL) >> 32) % span);
}

/* ----------------------------------------------------------------------------
 * Test stream
 * ---------------------------------------------------------------------------- */
void nsd_random_seed(int seed)
{
  nsd_random_stream_seed(STREAM_TEST, seed);
}

unsigned nsd_random_range(unsigned high, unsigned low)
{
  return nsd_random_stream_range(STREAM_TEST, high, low);
}
