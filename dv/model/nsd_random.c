/* ============================================================================
 * nsd_random.c
 * Test draws shared by both simulators
 * ============================================================================ */

#include <stdint.h>

/* The simulators' own $urandom streams differ, so tests whose stimulus must
 * be the same in both draw from here instead. */
#ifdef __cplusplus
extern "C" {
#endif
void nsd_random_seed(int seed);
unsigned nsd_random_range(unsigned high, unsigned low);
#ifdef __cplusplus
}
#endif

static uint64_t random_state = 0x9E3779B97F4A7C15ULL;

void nsd_random_seed(int seed)
{
  random_state = 0x9E3779B97F4A7C15ULL ^ ((uint64_t)(uint32_t)seed * 0xD1B54A32D192ED03ULL);
  if (random_state == 0) random_state = 1;
}

/* Uniform over low..high inclusive, either order, as $urandom_range */
unsigned nsd_random_range(unsigned high, unsigned low)
{
  uint64_t span;

  if (low > high) {
    unsigned swap = low;
    low = high;
    high = swap;
  }
  random_state ^= random_state >> 12;
  random_state ^= random_state << 25;
  random_state ^= random_state >> 27;
  span = (uint64_t)(high - low) + 1;
  return low + (unsigned)(((random_state * 0x2545F4914F6CDD1DULL) >> 32) % span);
}
