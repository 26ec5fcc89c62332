/* ============================================================================
 * nsd_solver_stim.c
 * Window sums at a chosen phi scale for the solver testbench
 * ============================================================================ */

#include <math.h>
#include <stdint.h>

/* The testbench imports these by C linkage, also when built as C++ */
#ifdef __cplusplus
extern "C" {
#endif
int nsd_solver_stim_window(int seed, int log2n, double amplitude, double r3_re,
                           double r3_im, double snr_db, int phi_shift,
                           long long *a, long long *b_re, long long *b_im, long long *c,
                           long long *c1_re, long long *c1_im, long long *c2_re,
                           long long *c2_im, long long *py);
double nsd_solver_stim_r3(long long a, long long b_re, long long b_im, long long c,
                          long long c1_re, long long c1_im, long long c2_re, long long c2_im,
                          int phi_shift, int part);
#ifdef __cplusplus
}
#endif

typedef __int128 wide_t;

static uint64_t stim_state;

static uint64_t stim_next(void)
{
  stim_state ^= stim_state << 13;
  stim_state ^= stim_state >> 7;
  stim_state ^= stim_state << 17;
  return stim_state;
}

static double stim_uniform(void)
{
  return (double)(stim_next() >> 11) * (1.0 / 9007199254740992.0);
}

static double stim_gauss(void)
{
  double u1 = stim_uniform();
  double u2 = stim_uniform();

  if (u1 < 1e-300)
    u1 = 1e-300;
  return sqrt(-2.0 * log(u1)) * cos(2.0 * M_PI * u2);
}

static long long stim_quantize(double value, long long low, long long high)
{
  long long count = llround(value);

  return count < low ? low : (count > high ? high : count);
}

#define STIM_BLOCK 64

/* The front end's scale for a 64-pair block sum, computed in floating point
 * from the rule rather than from its integer steps */
static int stim_block_scale(long long sum, int log2n)
{
  double ratio = ceil(16.0 * log2(log((double)(1LL << log2n)) + 0.5772156649) - 1e-9);
  double level = 0.0;
  int e = 0;

  if (sum > 0) {
    while (e < 62 && (sum >> (e + 1)) != 0)
      e++;
    level = 16.0 * e + floor(ldexp((double)sum, 4 - e)) - 16.0;
  }
  return (int)floor((832.0 - 3.0 * (level - 96.0 + ratio)) / 32.0);
}

/* Gaussian x through the cubic plant, with phi = round(x*|x|^2 * 2^-(13-p))
 * saturated to 16 bits as the correlation engine forms it. The phi scale
 * comes from the level of the window's first 64 pairs by the front end's rule
 * when phi_shift is negative. Returns the phi scale used. */
int nsd_solver_stim_window(int seed, int log2n, double amplitude, double r3_re,
                           double r3_im, double snr_db, int phi_shift,
                           long long *a, long long *b_re, long long *b_im, long long *c,
                           long long *c1_re, long long *c1_im, long long *c2_re,
                           long long *c2_im, long long *py)
{
  long long pairs = 1LL << log2n;
  long long level = 0;
  double theta, g1_re, g1_im, noise_rms;
  int shift = 0;

  /* the peak pass replays the same samples */
  for (int pass = 0; pass < 2; pass++) {
    stim_state = 0x6a09e667f3bcc909ULL ^ ((uint64_t)(unsigned)seed * 0x9e3779b97f4a7c15ULL);
    if (stim_state == 0)
      stim_state = 1;
    theta = 2.0 * M_PI * stim_uniform();
    g1_re = 0.8 * cos(theta);
    g1_im = 0.8 * sin(theta);
    noise_rms = 0.8 * amplitude * pow(10.0, -snr_db / 20.0) / sqrt(2.0);

    if (pass == 1) {
      shift = phi_shift < 0 ? stim_block_scale(level, log2n) : phi_shift;
      shift = shift < 0 ? 0 : (shift > 15 ? 15 : shift);
      *a = *b_re = *b_im = *c = *c1_re = *c1_im = *c2_re = *c2_im = *py = 0;
    }

    for (long long n = 0; n < pairs; n++) {
      double x_re, x_im, mag2, u_re, u_im, y_re, y_im;
      long long xr, xi, yr, yi, pow_x, pr, pi, half;
      int down;

      xr = stim_quantize(amplitude * stim_gauss() / sqrt(2.0) * 512.0, -512, 511);
      xi = stim_quantize(amplitude * stim_gauss() / sqrt(2.0) * 512.0, -512, 511);
      x_re = xr / 512.0;
      x_im = xi / 512.0;
      mag2 = x_re * x_re + x_im * x_im;
      u_re = x_re + mag2 * (r3_re * x_re - r3_im * x_im);
      u_im = x_im + mag2 * (r3_re * x_im + r3_im * x_re);
      y_re = g1_re * u_re - g1_im * u_im + noise_rms * stim_gauss();
      y_im = g1_re * u_im + g1_im * u_re + noise_rms * stim_gauss();
      yr = stim_quantize(y_re * 512.0, -512, 511);
      yi = stim_quantize(y_im * 512.0, -512, 511);

      pow_x = xr * xr + xi * xi;
      if (pass == 0) {
        if (n < STIM_BLOCK)
          level += pow_x;
        continue;
      }
      down = 13 - shift;
      if (down > 0) {
        half = 1LL << (down - 1);
        pr = (xr * pow_x + half) >> down;
        pi = (xi * pow_x + half) >> down;
      } else {
        pr = xr * pow_x * (1LL << -down);
        pi = xi * pow_x * (1LL << -down);
      }
      pr = pr > 32767 ? 32767 : (pr < -32768 ? -32768 : pr);
      pi = pi > 32767 ? 32767 : (pi < -32768 ? -32768 : pi);

      *a += pow_x;
      *b_re += xr * pr + xi * pi;
      *b_im += xr * pi - xi * pr;
      *c += pr * pr + pi * pi;
      *c1_re += xr * yr + xi * yi;
      *c1_im += xr * yi - xi * yr;
      *c2_re += pr * yr + pi * yi;
      *c2_im += pr * yi - pi * yr;
      *py += yr * yr + yi * yi;
    }
  }
  return shift;
}

/* Double-precision solve of the same sums at phi scale p: part 0 gives the
 * real and part 1 the imaginary part of r3. */
double nsd_solver_stim_r3(long long a, long long b_re, long long b_im, long long c,
                          long long c1_re, long long c1_im, long long c2_re, long long c2_im,
                          int phi_shift, int part)
{
  /* exact numerator and denominator, products below 2^96 */
  long double num_re = (long double)((wide_t)a * c2_re - ((wide_t)b_re * c1_re + (wide_t)b_im * c1_im));
  long double num_im = (long double)((wide_t)a * c2_im - ((wide_t)b_re * c1_im - (wide_t)b_im * c1_re));
  long double den_re = (long double)((wide_t)c * c1_re - ((wide_t)b_re * c2_re - (wide_t)b_im * c2_im));
  long double den_im = (long double)((wide_t)c * c1_im - ((wide_t)b_re * c2_im + (wide_t)b_im * c2_re));
  long double mag = den_re * den_re + den_im * den_im;
  long double scale = ldexpl(1.0L, 5 + phi_shift);

  if (mag == 0.0L)
    return 0.0;
  if (part == 0)
    return (double)(scale * (num_re * den_re + num_im * den_im) / mag);
  return (double)(scale * (num_im * den_re - num_re * den_im) / mag);
}
