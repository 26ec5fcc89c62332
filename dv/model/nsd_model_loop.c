/* ============================================================================
 * nsd_model_loop.c
 * Transaction model of solver, controller and sequencer
 * ============================================================================ */

#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "nsd_model_loop.h"

typedef __int128 wide_t;

#define MAX_ELEMENTS 4
#define MANTISSA     23

/* ============================================================================
 * Arithmetic primitives
 * ============================================================================ */

static int bit_length(long long value)
{
  unsigned long long magnitude = value < 0 ? (unsigned long long)(-(value + 1))
                                           : (unsigned long long)value;
  int length = 0;

  while (magnitude) {
    length++;
    magnitude >>= 1;
  }
  return length;
}

static int max_int(int a, int b) { return a > b ? a : b; }
static int min_int(int a, int b) { return a < b ? a : b; }

static int group_length(const long long *values, int count)
{
  int length = 0;

  for (int i = 0; i < count; i++)
    length = max_int(length, bit_length(values[i]));
  return length;
}

static wide_t shift_wide(wide_t value, int shift)
{
  if (shift >= 0)
    return value * ((wide_t)1 << shift);
  if (shift < -126)
    return value < 0 ? -1 : 0;
  return value >> -shift;
}

static long long norm(long long value, int shift)
{
  return (long long)shift_wide(value, -shift);
}

static long long prod(long long a, long long b)
{
  long long product = (long long)(((wide_t)a * b) >> MANTISSA);

  return product > (1LL << MANTISSA) - 1 ? (1LL << MANTISSA) - 1 : product;
}

static long long floor_div(long long num, int shift)
{
  return (long long)(((wide_t)num) >> shift);
}

static long long sat_signed(wide_t value, int width)
{
  wide_t high = ((wide_t)1 << (width - 1)) - 1;
  wide_t low = -((wide_t)1 << (width - 1));

  if (value > high)
    return (long long)high;
  if (value < low)
    return (long long)low;
  return (long long)value;
}

/* Compare a * 2^sa with b * 2^sb exactly; returns -1, 0 or 1 */
static int compare_scaled(long long a, int sa, long long b, int sb)
{
  int common = min_int(sa, sb);
  int shift_a = min_int(sa - common, 90);
  int shift_b = min_int(sb - common, 90);
  wide_t left = (wide_t)a * ((wide_t)1 << shift_a);
  wide_t right = (wide_t)b * ((wide_t)1 << shift_b);

  return left < right ? -1 : (left > right ? 1 : 0);
}

/* ============================================================================
 * Window solve
 * ============================================================================ */

static long long fraction(long long n, int v, long long divisor)
{
  wide_t dividend;

  if (n == 0)
    return 0;
  dividend = shift_wide(n, v);
  if (dividend >= ((wide_t)1 << 48) || divisor <= 0 ||
      dividend >= (wide_t)divisor << 17)
    return 1 << 17;
  return (long long)(dividend / divisor);
}

static int r3_component(long long p, long long dd, int exponent)
{
  wide_t dividend = shift_wide(p < 0 ? -p : p, 26 + exponent);
  long long quotient = (long long)(dividend / dd);
  long long magnitude = (quotient + 1) >> 1;

  if (magnitude > (1 << 23) - 1)
    magnitude = (1 << 23) - 1;
  return (int)(p < 0 ? -magnitude : magnitude);
}

typedef struct {
  long long mantissa;
  long long low;
} extended_t;

/* Mantissa of v normalized by k and the 23 bits below it */
static extended_t extend(long long value, int shift)
{
  extended_t result;
  long long wide = norm(value, shift - MANTISSA);

  result.mantissa = norm(value, shift);
  result.low = wide - result.mantissa * (1LL << MANTISSA);
  return result;
}

static long long wide_prod(extended_t a, extended_t b)
{
  return a.mantissa * b.mantissa + (long long)(((wide_t)a.mantissa * b.low) >> MANTISSA) +
         (long long)(((wide_t)a.low * b.mantissa) >> MANTISSA);
}

typedef struct {
  int singular;
  int poor;
  int range;
  int r3_re;
  int r3_im;
  int rho2;
  int resid;
} fit_t;

/* Every test is evaluated, so that the status order is applied by the caller.
 * r3 is valid only when the window is neither singular nor out of range. */
static void fit_window(long long a, long long b_re, long long b_im, long long c,
                       long long c1_re, long long c1_im, long long c2_re, long long c2_im,
                       long long py, int phi_shift, int det_tau, int resid_max, fit_t *fit)
{
  long long cross1[2] = {c1_re, c1_im};
  long long cross2[2] = {c2_re, c2_im};
  int la, lc, s, t, eg, ec, ep, ed, en, ea, u, d;
  long long am, bm_re, bm_im, cm, c1m_re, c1m_im, c2m_re, c2m_im, pm;
  extended_t ax, bx_re, bx_im, c1x_re, c1x_im, c2x_re, c2x_im;
  long long ac, det, num_re, num_im, den_re, den_im, n1, apy, tac;
  long long dn, nm_re, nm_im, na_re, na_im, em_re, em_im, dp, p_re, p_im, dd, q, lm;
  long long group[4];
  long long explained;

  memset(fit, 0, sizeof *fit);
  fit->singular = 1;

  /* normalization */
  if (a == 0 || c == 0)
    return;
  la = bit_length(a);
  lc = bit_length(c);
  s = (la - lc) >= 0 ? (la - lc) / 2 : -((lc - la + 1) / 2);
  t = s + phi_shift;
  eg = la - MANTISSA;
  ec = max_int(group_length(cross1, 2), group_length(cross2, 2) + s) - MANTISSA;
  ep = bit_length(py) - MANTISSA;

  am = norm(a, eg);
  bm_re = norm(b_re, eg - s);
  bm_im = norm(b_im, eg - s);
  cm = norm(c, eg - 2 * s);
  c1m_re = norm(c1_re, ec);
  c1m_im = norm(c1_im, ec);
  c2m_re = norm(c2_re, ec - s);
  c2m_im = norm(c2_im, ec - s);
  pm = norm(py, ep);

  ax = extend(a, eg);
  bx_re = extend(b_re, eg - s);
  bx_im = extend(b_im, eg - s);
  c1x_re = extend(c1_re, ec);
  c1x_im = extend(c1_im, ec);
  c2x_re = extend(c2_re, ec - s);
  c2x_im = extend(c2_im, ec - s);

  /* first product pass, num 2^23 finer than den */
  ac = prod(am, cm);
  det = ac - prod(bm_re, bm_re) - prod(bm_im, bm_im);
  num_re = wide_prod(ax, c2x_re) - wide_prod(bx_re, c1x_re) - wide_prod(bx_im, c1x_im);
  num_im = wide_prod(ax, c2x_im) - wide_prod(bx_re, c1x_im) + wide_prod(bx_im, c1x_re);
  den_re = prod(cm, c1m_re) - prod(bm_re, c2m_re) + prod(bm_im, c2m_im);
  den_im = prod(cm, c1m_im) - prod(bm_re, c2m_im) - prod(bm_im, c2m_re);
  n1 = prod(c1m_re, c1m_re) + prod(c1m_im, c1m_im);
  apy = prod(am, pm);
  tac = prod(128LL * det_tau, ac);

  /* determinant test */
  if (det <= 0 || det < tac)
    return;
  fit->singular = 0;

  ed = bit_length(det) - MANTISSA;
  dn = norm(det, ed);
  group[0] = num_re;
  group[1] = num_im;
  group[2] = den_re * (1LL << MANTISSA);
  group[3] = den_im * (1LL << MANTISSA);
  en = group_length(group, 4) - MANTISSA;
  nm_re = norm(num_re, en);
  nm_im = norm(num_im, en);
  em_re = norm(den_re, en - MANTISSA);
  em_im = norm(den_im, en - MANTISSA);
  ea = group_length(group, 2) - MANTISSA;
  na_re = norm(num_re, ea);
  na_im = norm(num_im, ea);
  u = t + ea - en;

  /* second product pass */
  dp = prod(dn, pm);
  p_re = prod(na_re, em_re) + prod(na_im, em_im);
  p_im = prod(na_im, em_re) - prod(na_re, em_im);
  dd = prod(em_re, em_re) + prod(em_im, em_im);
  q = prod(c1m_re, em_re) + prod(c1m_im, em_im) + prod(c2m_re, nm_re) +
      prod(c2m_im, nm_im);
  lm = dp - prod(128LL * resid_max, dp);
  d = eg + ed + ep - 2 * ec - en + MANTISSA;

  /* fractions */
  fit->rho2 = (int)fraction(n1, 16 + 2 * ec - eg - ep, apy);
  if (fit->rho2 > 65535)
    fit->rho2 = 65535;
  explained = fraction(q > 0 ? q : 0, 16 - d, dp);
  explained = 65536 - explained;
  fit->resid = (int)(explained < 0 ? 0 : (explained > 65535 ? 65535 : explained));

  /* absolute poor-fit and range tests */
  fit->poor = q <= 0 || compare_scaled(q, max_int(-d, 0), lm, max_int(d, 0)) < 0;
  fit->range = compare_scaled(p_re < 0 ? -p_re : p_re, 2 + u, dd, 0) >= 0 ||
               compare_scaled(p_im < 0 ? -p_im : p_im, 2 + u, dd, 0) >= 0;

  /* quotient */
  if (!fit->range) {
    fit->r3_re = r3_component(p_re, dd, u);
    fit->r3_im = r3_component(p_im, dd, u);
  }
}

/* Status order of the window: singular, range, block step, poor fit, solved */
static int window_status(const fit_t *fit, int block_step, int ref_valid, long long ref_limit)
{
  if (fit->singular)
    return NSD_RES_SINGULAR;
  if (fit->range)
    return NSD_RES_RANGE;
  if (block_step)
    return NSD_RES_BLOCK_STEP;
  if (fit->poor || (ref_valid && fit->resid > ref_limit))
    return NSD_RES_RESIDUAL;
  return NSD_RES_OK;
}

int nsd_loop_solve_ext(long long a, long long b_re, long long b_im, long long c,
                       long long c1_re, long long c1_im, long long c2_re, long long c2_im,
                       long long py, int phi_shift, int block_step, int det_tau,
                       int resid_max, int ref_valid, int ref_limit, int *r3_re, int *r3_im,
                       int *rho2, int *resid)
{
  fit_t fit;
  int status;

  fit_window(a, b_re, b_im, c, c1_re, c1_im, c2_re, c2_im, py, phi_shift, det_tau,
             resid_max, &fit);
  status = window_status(&fit, block_step, ref_valid, ref_limit);
  *r3_re = status == NSD_RES_OK ? fit.r3_re : 0;
  *r3_im = status == NSD_RES_OK ? fit.r3_im : 0;
  *rho2 = fit.rho2;
  *resid = fit.resid;
  return status;
}

int nsd_loop_solve(long long a, long long b_re, long long b_im, long long c,
                   long long c1_re, long long c1_im, long long c2_re, long long c2_im,
                   long long py, int det_tau, int resid_max,
                   int *r3_re, int *r3_im, int *rho2, int *resid)
{
  return nsd_loop_solve_ext(a, b_re, b_im, c, c1_re, c1_im, c2_re, c2_im, py, 0, 0, det_tau,
                            resid_max, 0, 0, r3_re, r3_im, rho2, resid);
}

/* Double-precision solve of the same sums, for tolerance checks.
 * part 0 and 1 give r3, 2 rho squared and 3 the residual fraction. */
double nsd_loop_r3_double(long long a, long long b_re, long long b_im, long long c,
                          long long c1_re, long long c1_im, long long c2_re,
                          long long c2_im, int part)
{
  double ar = (double)a, cr = (double)c;
  double num_re = ar * c2_re - (b_re * (double)c1_re + b_im * (double)c1_im);
  double num_im = ar * c2_im - (b_re * (double)c1_im - b_im * (double)c1_re);
  double den_re = cr * c1_re - (b_re * (double)c2_re - b_im * (double)c2_im);
  double den_im = cr * c1_im - (b_re * (double)c2_im + b_im * (double)c2_re);
  double mag = den_re * den_re + den_im * den_im;

  if (mag == 0.0)
    return 0.0;
  if (part == 0)
    return 32.0 * (num_re * den_re + num_im * den_im) / mag;
  return 32.0 * (num_im * den_re - num_re * den_im) / mag;
}

/* ============================================================================
 * Jacobian job
 * ============================================================================ */

int nsd_loop_jacobian(int j00, int j01, int j10, int j11, int jac_tau,
                      int *k00, int *k01, int *k10, int *k11, int *k_exp)
{
  long long jac[4] = {j00, j01, j10, j11};
  long long jm[4], kp[4];
  long long detj, fro, jt, magnitude, dn, rd;
  int ej, edj, sk, exponent, sign;

  *k00 = 0;
  *k01 = 0;
  *k10 = 0;
  *k11 = 0;
  *k_exp = 0;

  if (j00 == 0 && j01 == 0 && j10 == 0 && j11 == 0)
    return NSD_RES_JAC_ILL;

  ej = group_length(jac, 4) - (MANTISSA - 1);
  for (int i = 0; i < 4; i++)
    jm[i] = norm(jac[i], ej);

  detj = prod(jm[0], jm[3]) - prod(jm[1], jm[2]);
  fro = prod(jm[0], jm[0]) + prod(jm[1], jm[1]) + prod(jm[2], jm[2]) +
        prod(jm[3], jm[3]);
  jt = prod(128LL * jac_tau, fro);
  magnitude = detj < 0 ? -detj : detj;
  if (detj == 0 || magnitude < jt)
    return NSD_RES_JAC_ILL;

  edj = bit_length(magnitude) - MANTISSA;
  dn = norm(magnitude, edj);
  rd = (1LL << (2 * MANTISSA - 2)) / dn;
  sign = detj < 0 ? -1 : 1;

  kp[0] = prod(jm[3], sign * rd);
  kp[1] = prod(jm[1], -sign * rd);
  kp[2] = prod(jm[2], -sign * rd);
  kp[3] = prod(jm[0], sign * rd);
  sk = group_length(kp, 4) - 17;
  exponent = sk - MANTISSA - edj - ej;
  if (exponent < -32 || exponent > 31)
    return NSD_RES_JAC_ILL;

  *k00 = (int)norm(kp[0], sk);
  *k01 = (int)norm(kp[1], sk);
  *k10 = (int)norm(kp[2], sk);
  *k11 = (int)norm(kp[3], sk);
  *k_exp = exponent;
  return NSD_RES_JAC_OK;
}

/* ============================================================================
 * Window sums for solver stimulus
 * ============================================================================ */

enum {
  WINDOW_GAUSS     = 0,
  WINDOW_CONSTANT  = 1,
  WINDOW_TWO_LEVEL = 2,
  WINDOW_UNIFORM   = 3
};

static uint64_t random_state;

static uint64_t random_next(void)
{
  random_state ^= random_state << 13;
  random_state ^= random_state >> 7;
  random_state ^= random_state << 17;
  return random_state;
}

static double random_uniform(void)
{
  return (double)(random_next() >> 11) * (1.0 / 9007199254740992.0);
}

static double random_gauss(void)
{
  double u1 = random_uniform();
  double u2 = random_uniform();

  if (u1 < 1e-300)
    u1 = 1e-300;
  return sqrt(-2.0 * log(u1)) * cos(2.0 * M_PI * u2);
}

static long long quantize(double value, int low, int high)
{
  long long count = (long long)llround(value);

  return count < low ? low : (count > high ? high : count);
}

void nsd_loop_window(int seed, int log2n, int kind, double amplitude,
                     double r3_re, double r3_im, double snr_db,
                     double step_db, int step_pairs,
                     long long *a, long long *b_re, long long *b_im, long long *c,
                     long long *c1_re, long long *c1_im, long long *c2_re,
                     long long *c2_im, long long *py)
{
  long long pairs = 1LL << log2n;
  double theta, g1_re, g1_im, noise_rms, step_gain;

  random_state = 0x9e3779b97f4a7c15ULL ^ ((uint64_t)(unsigned)seed * 0x2545f4914f6cdd1dULL);
  if (random_state == 0)
    random_state = 1;
  for (int i = 0; i < 8; i++)
    random_next();

  theta = 2.0 * M_PI * random_uniform();
  g1_re = 0.8 * cos(theta);
  g1_im = 0.8 * sin(theta);
  noise_rms = 0.8 * amplitude * pow(10.0, -snr_db / 20.0) / sqrt(2.0);
  step_gain = pow(10.0, step_db / 20.0);

  *a = *b_re = *b_im = *c = *c1_re = *c1_im = *c2_re = *c2_im = *py = 0;

  for (long long n = 0; n < pairs; n++) {
    double x_re, x_im, mag2, u_re, u_im, y_re, y_im, gain;
    long long xr, xi, yr, yi, pow_x, pr, pi;

    /* reference sample */
    switch (kind) {
    case WINDOW_CONSTANT:
      theta = 2.0 * M_PI * random_uniform();
      x_re = amplitude * cos(theta);
      x_im = amplitude * sin(theta);
      break;
    case WINDOW_TWO_LEVEL:
      theta = 2.0 * M_PI * random_uniform();
      gain = (random_next() & 1) ? 1.0 + step_db : 1.0;
      x_re = amplitude * gain * cos(theta);
      x_im = amplitude * gain * sin(theta);
      break;
    case WINDOW_UNIFORM:
      x_re = amplitude * (2.0 * random_uniform() - 1.0);
      x_im = amplitude * (2.0 * random_uniform() - 1.0);
      break;
    default:
      x_re = amplitude * random_gauss() / sqrt(2.0);
      x_im = amplitude * random_gauss() / sqrt(2.0);
      break;
    }
    xr = quantize(x_re * 512.0, -512, 511);
    xi = quantize(x_im * 512.0, -512, 511);

    /* plant in full-scale units */
    x_re = xr / 512.0;
    x_im = xi / 512.0;
    mag2 = x_re * x_re + x_im * x_im;
    u_re = x_re + mag2 * (r3_re * x_re - r3_im * x_im);
    u_im = x_im + mag2 * (r3_re * x_im + r3_im * x_re);
    y_re = g1_re * u_re - g1_im * u_im;
    y_im = g1_re * u_im + g1_im * u_re;
    gain = (kind == WINDOW_GAUSS && n >= pairs - step_pairs) ? step_gain : 1.0;
    y_re = gain * y_re + noise_rms * random_gauss();
    y_im = gain * y_im + noise_rms * random_gauss();
    yr = quantize(y_re * 512.0, -512, 511);
    yi = quantize(y_im * 512.0, -512, 511);

    /* correlation terms */
    pow_x = xr * xr + xi * xi;
    pr = sat_signed(((wide_t)xr * pow_x + 4096) >> 13, 16);
    pi = sat_signed(((wide_t)xi * pow_x + 4096) >> 13, 16);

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

/* ============================================================================
 * Configuration
 * ============================================================================ */

typedef struct {
  const char *name;
  long long value;
} cfg_entry_t;

static cfg_entry_t cfg_table[] = {
  {"code_min_i", 0},       {"code_max_i", 255},    {"code_min_q", 0},
  {"code_max_q", 255},     {"step_max", 15},       {"delta_log2", 2},
  {"ident_avg_log2", 0},   {"mu_adapt_log2", 0},   {"mu_track_log2", 3},
  {"mu_halve_updates", 0}, {"track_hyst", 0},      {"good_thresh", 0},
  {"track_count", 1},      {"save_count", 0},      {"ident_holdoff", 0},
  {"wd_floor", 0},         {"wd_gain_log2", 0},    {"wd_count", 0},
  {"adapt_limit", 0},      {"trip_limit", 0},      {"skew_en", 0},
  {"start_i0", 128},       {"start_q0", 128},      {"start_i1", 128},
  {"start_q1", 128},       {"start_i2", 128},      {"start_q2", 128},
  {"start_i3", 128},       {"start_q3", 128},      {"enable", 0},
  {"freeze", 0},           {"load_guard", 0},      {"boundary_load_en", 0},
  {"tx_delay", 0},         {"skew_cmd", 0},        {"conv_filt_log2", 0},
  {"det_tau", 0},          {"resid_max", 0},       {"resid_ref_log2", 0},
  {"resid_ref_gain_log2", 0}, {"poor_fit_reseed", 0}, {"wd_floor_f", 0},
  {NULL, 0}
};

static cfg_entry_t *cfg_find(const char *name)
{
  for (cfg_entry_t *entry = cfg_table; entry->name; entry++)
    if (strcmp(entry->name, name) == 0)
      return entry;
  abort();
}

void nsd_loop_cfg_set(const char *name, long long value)
{
  cfg_find(name)->value = value;
}

long long nsd_loop_cfg_get(const char *name)
{
  return cfg_find(name)->value;
}

static long long cfg(const char *name)
{
  return cfg_find(name)->value;
}

static int cfg_start(int axis, int elem)
{
  char name[16];

  name[0] = '\0';
  strcat(name, axis ? "start_q0" : "start_i0");
  name[7] = (char)('0' + elem);
  return (int)cfg(name);
}

static int cfg_delta(void)
{
  return 1 << min_int((int)cfg("delta_log2"), 4);
}

static int cfg_mu(const char *name)
{
  return min_int((int)cfg(name), 6);
}

/* ============================================================================
 * Poor-fit reference
 * ============================================================================ */

typedef struct {
  int valid;
  int count;
  long long sum;
  long long ref;
  int poor_run;
} reference_t;

/* What the solver reads at the start of a window solve */
typedef struct {
  int pending;
  int elem;
  int cancelled;
  int valid;
  int poor_run;
  long long limit;
  int shift;
  int reseed_after;
  int det_tau;
  int resid_max;
} solve_start_t;

static reference_t reference[MAX_ELEMENTS];
static int reference_count = 1;
static solve_start_t solve_start;

void nsd_loop_ref_reset(int elements)
{
  memset(reference, 0, sizeof reference);
  memset(&solve_start, 0, sizeof solve_start);
  reference_count = elements;
}

/* A clear acts at the next edge and cancels the update of a solve of the
 * same element that started in this cycle or earlier. */
void nsd_loop_ref_clear(int elem)
{
  memset(&reference[elem], 0, sizeof reference[elem]);
  if (solve_start.pending && solve_start.elem == elem)
    solve_start.cancelled = 1;
}

void nsd_loop_window_start(int elem)
{
  const reference_t *r;

  elem %= reference_count;
  r = &reference[elem];
  solve_start.pending = 1;
  solve_start.elem = elem;
  solve_start.cancelled = 0;
  solve_start.valid = r->valid;
  solve_start.poor_run = r->poor_run;
  solve_start.limit = r->ref << (int)cfg("resid_ref_gain_log2");
  solve_start.shift = (int)cfg("resid_ref_log2");
  solve_start.reseed_after = (int)cfg("poor_fit_reseed");
  solve_start.det_tau = (int)cfg("det_tau");
  solve_start.resid_max = (int)cfg("resid_max");
}

static long long reference_value(long long sum, int shift)
{
  long long value = sum >> shift;

  return value > 65535 ? 65535 : value;
}

static void reference_update(reference_t *r, int status, int resid, int shift, int reseed)
{
  if (status == NSD_RES_OK && !r->valid) {
    r->sum += resid;
    r->count++;
    if (r->count >= (1 << shift)) {
      r->ref = reference_value(r->sum, shift);
      r->valid = 1;
    }
  } else if (status == NSD_RES_OK) {
    r->sum = r->sum - (r->sum >> shift) + resid;
    r->ref = reference_value(r->sum, shift);
    r->poor_run = 0;
  } else if (status == NSD_RES_RESIDUAL && r->valid) {
    r->poor_run = min_int(r->poor_run + 1, 255);
    if (reseed)
      memset(r, 0, sizeof *r);
  }
}

static void twin_solve(int elem, const solve_start_t *start, int phi_shift, long long a,
                       long long b_re, long long b_im, long long c, long long c1_re,
                       long long c1_im, long long c2_re, long long c2_im, long long py,
                       int status, int r3_re, int r3_im);

/* Result of the solve started last. Returns -1 when no solve of the element
 * has started. */
int nsd_loop_window_result(int elem, int phi_shift, int block_step, long long a,
                           long long b_re, long long b_im, long long c, long long c1_re,
                           long long c1_im, long long c2_re, long long c2_im,
                           long long py, int *r3_re, int *r3_im, int *rho2, int *resid,
                           int *seeding, int *reseed)
{
  solve_start_t start = solve_start;
  int status;

  elem %= reference_count;
  *seeding = 0;
  *reseed = 0;
  if (!start.pending || start.elem != elem)
    return -1;
  solve_start.pending = 0;

  status = nsd_loop_solve_ext(a, b_re, b_im, c, c1_re, c1_im, c2_re, c2_im, py, phi_shift,
                              block_step, start.det_tau, start.resid_max, start.valid,
                              (int)start.limit, r3_re, r3_im, rho2, resid);
  twin_solve(elem, &start, phi_shift, a, b_re, b_im, c, c1_re, c1_im, c2_re, c2_im, py, status,
             *r3_re, *r3_im);
  *seeding = !start.valid;
  *reseed = status == NSD_RES_RESIDUAL && start.valid && start.reseed_after != 0 &&
            min_int(start.poor_run + 1, 255) >= start.reseed_after;
  if (!start.cancelled)
    reference_update(&reference[elem], status, *resid, start.shift, *reseed);
  return status;
}

long long nsd_loop_ref_get(int elem, const char *field)
{
  const reference_t *r = &reference[elem];

  if (strcmp(field, "ref") == 0)
    return r->ref;
  if (strcmp(field, "valid") == 0)
    return r->valid;
  if (strcmp(field, "count") == 0)
    return r->count;
  if (strcmp(field, "sum") == 0)
    return r->sum;
  if (strcmp(field, "poor_run") == 0)
    return r->poor_run;
  abort();
}

/* ============================================================================
 * Controller
 * ============================================================================ */

typedef struct {
  int code[2];
  int res[2];
  int err[2];
  int filt[2];
  int jac[4];
  int kinv[4];
  int k_exp;
  int step;
  int centre[2];
  int count;
  int avg_log2;
  long long sum[2];
  int mu_log2;
  int halve_count;
  int good_run;
  long long adapt_ref;
  int adapt_ref_valid;
  int held[2];
  int alarm;
  int good[2];
  long long good_metric;
  int dac[2];
  int force_load;
  int restore;
  int load_seq;
  int seq_check;
  long long load_count;
  int done_next;
  int wd_armed;
  int wd_run;
  int adapt_count;
  int trip_count;
  long long centre_sum[2];
  int centre_err[2];
  long long centre_fmetric;
  long long good_fmetric;
  long long run_metric;
  long long run_fmetric;
  int settle[2];
  int still[2];
  int last_move[2];
  int growth_run;
  int bound_run[2];
  int trip_cause;
  int excluded;
} bank_t;

enum { MOVE_NONE = 0, MOVE_UP = 1, MOVE_DOWN = 2 };

/* trip_cause_e */
enum {
  TRIP_CAUSE_METRIC = 1,
  TRIP_CAUSE_LIMIT  = 2,
  TRIP_CAUSE_GROWTH = 3,
  TRIP_CAUSE_BOUND  = 4
};

static bank_t bank[MAX_ELEMENTS];
static int bank_count = 1;

/* A request stays up until accepted even when its element abandons, so
 * the handshake and the outstanding job are tracked apart. */
/* Elements whose poor-fit reference the controller clears */
static int clear_mask;

static void clear_reference(const bank_t *b)
{
  clear_mask |= 1 << (int)(b - bank);
}

static int request_valid;
static int request_elem;
static int request_cancel;
static int job_outstanding;
static int job_elem;
static int job_cancelled;

static int load_pending(const bank_t *b)
{
  return b->force_load || b->code[0] != b->dac[0] || b->code[1] != b->dac[1];
}

static int code_bound(int axis, int high)
{
  if (axis)
    return (int)cfg(high ? "code_max_q" : "code_min_q");
  return (int)cfg(high ? "code_max_i" : "code_min_i");
}

static void commit(bank_t *b, int code_i, int code_q)
{
  b->code[0] = code_i;
  b->code[1] = code_q;
  b->restore = 0;
}

void nsd_loop_ctrl_reset(int elements)
{
  bank_count = elements;
  memset(bank, 0, sizeof bank);
  for (int e = 0; e < MAX_ELEMENTS; e++) {
    bank[e].code[0] = bank[e].code[1] = 128;
    bank[e].centre[0] = bank[e].centre[1] = 128;
    bank[e].good[0] = bank[e].good[1] = 128;
    bank[e].dac[0] = bank[e].dac[1] = 128;
  }
  request_valid = 0;
  request_cancel = 0;
  job_outstanding = 0;
  job_cancelled = 0;
  clear_mask = 0;
}

static void clear_ident(bank_t *b)
{
  b->step = NSD_STEP_IDLE;
  b->count = 0;
  b->sum[0] = b->sum[1] = 0;
}

static void cancel_job(int elem)
{
  if (request_valid && request_elem == elem)
    request_cancel = 1;
  if (job_outstanding && job_elem == elem)
    job_cancelled = 1;
}

void nsd_loop_ctrl_enable(int elem)
{
  bank_t *b = &bank[elem];

  commit(b, cfg_start(0, elem), cfg_start(1, elem));
  b->good[0] = b->code[0];
  b->good[1] = b->code[1];
  b->good_metric = 0;
  b->res[0] = b->res[1] = 0;
  b->err[0] = b->err[1] = 0;
  b->filt[0] = b->filt[1] = 0;
  clear_ident(b);
  b->mu_log2 = 0;
  b->halve_count = 0;
  b->good_run = 0;
  b->adapt_ref = 0;
  b->adapt_ref_valid = 0;
  b->held[0] = b->held[1] = 0;
  b->alarm = 0;
  b->wd_armed = 0;
  b->wd_run = 0;
  b->adapt_count = 0;
  b->trip_count = 0;
  b->centre_sum[0] = b->centre_sum[1] = 0;
  b->centre_err[0] = b->centre_err[1] = 0;
  b->centre_fmetric = 0;
  b->good_fmetric = 0;
  b->run_metric = 0;
  b->run_fmetric = 0;
  b->settle[0] = b->settle[1] = 0;
  b->still[0] = b->still[1] = 0;
  b->last_move[0] = b->last_move[1] = MOVE_NONE;
  b->growth_run = 0;
  b->bound_run[0] = b->bound_run[1] = 0;
  b->trip_cause = 0;
  b->excluded = 0;
  b->force_load = 1;
  b->done_next = 0;
  clear_reference(b);
  cancel_job(elem);
}

static void start_point(bank_t *b, int step)
{
  int delta = cfg_delta();

  b->step = step;
  b->count = 0;
  switch (step) {
  case NSD_STEP_PLUS_I:
    commit(b, b->centre[0] + delta, b->centre[1]);
    break;
  case NSD_STEP_MINUS_I:
    commit(b, b->centre[0] - delta, b->centre[1]);
    break;
  case NSD_STEP_PLUS_Q:
    commit(b, b->centre[0], b->centre[1] + delta);
    break;
  case NSD_STEP_MINUS_Q:
    commit(b, b->centre[0], b->centre[1] - delta);
    break;
  default:
    commit(b, b->centre[0], b->centre[1]);
    break;
  }
}

/* Every start and restart samples the averaging exponent, and the points,
 * the columns and the centre error of that identification all use it */
static void restart_ident(bank_t *b)
{
  b->avg_log2 = (int)cfg("ident_avg_log2");
  b->res[0] = b->res[1] = 0;
  b->sum[0] = b->sum[1] = 0;
  b->centre_sum[0] = b->centre_sum[1] = 0;
  b->adapt_ref_valid = 0;
  clear_reference(b);
  b->wd_armed = 0;
  b->wd_run = 0;
  b->growth_run = 0;
  b->bound_run[0] = b->bound_run[1] = 0;
  b->adapt_count = 0;
  b->settle[0] = b->settle[1] = 0;
  b->still[0] = b->still[1] = 0;
  b->last_move[0] = b->last_move[1] = MOVE_NONE;
  start_point(b, NSD_STEP_PLUS_I);
}

void nsd_loop_ctrl_ident_start(int elem)
{
  bank_t *b = &bank[elem];
  int delta = cfg_delta();

  if (b->step == NSD_STEP_IDLE) {
    for (int axis = 0; axis < 2; axis++) {
      int low = code_bound(axis, 0) + delta;
      int high = code_bound(axis, 1) - delta;
      b->centre[axis] = max_int(low, min_int(high, b->code[axis]));
    }
  }
  b->done_next = 0;
  cancel_job(elem);
  restart_ident(b);
}

void nsd_loop_ctrl_abandon(int elem)
{
  bank_t *b = &bank[elem];

  if (b->step == NSD_STEP_IDLE)
    return;
  commit(b, b->centre[0], b->centre[1]);
  b->restore = 1;
  clear_ident(b);
  b->done_next = 0;
  cancel_job(elem);
}

static void ident_finish(bank_t *b)
{
  b->step = NSD_STEP_IDLE;
  b->mu_log2 = cfg_mu("mu_adapt_log2");
  b->halve_count = 0;
  b->good_run = 0;
  b->alarm = 0;
}

static int stale(const bank_t *b, int seq)
{
  if (load_pending(b))
    return 1;
  return b->seq_check && ((seq - b->load_seq) & 0xff) >= 128;
}

static void write_column(bank_t *b, int column)
{
  int shift = 3 - min_int((int)cfg("delta_log2"), 4) - b->avg_log2;

  for (int row = 0; row < 2; row++) {
    wide_t value = b->sum[row];
    if (shift >= 0)
      value = value * ((wide_t)1 << shift);
    else
      value = (value + ((wide_t)1 << (-shift - 1))) >> -shift;
    b->jac[2 * row + column] = (int)sat_signed(value, 24);
    b->sum[row] = 0;
  }
}

static long long metric_of(int r3_re, int r3_im)
{
  long long square = (long long)r3_re * r3_re + (long long)r3_im * r3_im;
  long long metric = square >> 12;

  return metric > 0xffffffffLL ? 0xffffffffLL : metric;
}

static long long saturate_metric(long long value, int shift)
{
  wide_t scaled = (wide_t)value << min_int(shift, 62);

  return scaled > 0xffffffffLL ? 0xffffffffLL : (long long)scaled;
}

static long long max_metric(long long a, long long b) { return a > b ? a : b; }

static void trip(bank_t *b, int cause)
{
  b->code[0] = b->good[0];
  b->code[1] = b->good[1];
  b->res[0] = b->res[1] = 0;
  b->filt[0] = b->filt[1] = 0;
  b->good_run = 0;
  b->wd_run = 0;
  b->growth_run = 0;
  b->bound_run[0] = b->bound_run[1] = 0;
  b->settle[0] = b->settle[1] = 0;
  b->still[0] = b->still[1] = 0;
  b->last_move[0] = b->last_move[1] = MOVE_NONE;
  b->trip_cause = cause;
  b->adapt_count = 0;
  b->wd_armed = 0;
  b->trip_count = min_int(b->trip_count + 1, 15);
  b->alarm = 1;
  b->restore = 1;
  clear_reference(b);
}

static int filter_shift(int log2n)
{
  int excess = max_int(0, log2n - 10);

  return max_int(0, (int)cfg("conv_filt_log2") - excess);
}

/* e = -K r3 in codes with 12 fraction bits, rounded and saturated */
static void code_error(const bank_t *b, int r3_re, int r3_im, int err[2])
{
  int shift = b->k_exp - 5;

  for (int axis = 0; axis < 2; axis++) {
    wide_t x = -((wide_t)b->kinv[2 * axis] * r3_re + (wide_t)b->kinv[2 * axis + 1] * r3_im);
    if (shift >= 0)
      x = x * ((wide_t)1 << min_int(shift, 60));
    else
      x = (x + ((wide_t)1 << (-shift - 1))) >> -shift;
    err[axis] = (int)sat_signed(x, 21);
  }
}

static long long fmetric_of(long long f_i, long long f_q)
{
  return (f_i * f_i + f_q * f_q) >> 12;
}

/* Growth floor, constant in codes while keff > 0 */
static long long growth_floor(int log2n)
{
  long long floor_f = cfg("wd_floor_f");
  int x = max_int(0, max_int(0, log2n - 10) - (int)cfg("conv_filt_log2"));

  return (floor_f * floor_f) >> (12 + x);
}

static long long threshold(long long reference, long long floor_value)
{
  return max_metric(floor_value, saturate_metric(reference, (int)cfg("wd_gain_log2")));
}

static long long magnitude_of(long long value) { return value < 0 ? -value : value; }

/* Error at the identification centre, written once K is known */
static void centre_write(bank_t *b)
{
  int a = b->avg_log2;
  int r3[2];

  for (int axis = 0; axis < 2; axis++)
    r3[axis] = (int)sat_signed(((wide_t)b->centre_sum[axis] + ((wide_t)1 << (a + 1))) >> (a + 2),
                               24);
  code_error(b, r3[0], r3[1], b->centre_err);
  b->filt[0] = b->centre_err[0];
  b->filt[1] = b->centre_err[1];
  b->adapt_ref = metric_of(r3[0], r3[1]);
  b->adapt_ref_valid = 1;
  b->centre_fmetric = fmetric_of(b->centre_err[0], b->centre_err[1]);
}

static int update(bank_t *b, int mode, int log2n, int r3_re, int r3_im)
{
  int events = NSD_EV_UPDATE;
  int track = mode == NSD_MODE_TRACK;
  int hyst = track ? (int)cfg("track_hyst") : 0;
  int threshold_t = 2048 + hyst;
  int mu;
  int good_both = 1;
  int magnitude_both = 1;
  int settle_block = 0;
  int before[2] = {b->code[0], b->code[1]};
  int above, growth_above, entry, metric_fail, limit_fail, growth_fail, bound_fail, cause;
  int keff = filter_shift(log2n);
  int wd_count = (int)cfg("wd_count");
  int run_before = b->good_run;
  long long margin = 1024LL << min_int((int)cfg("delta_log2"), 4);
  long long floor_code = cfg("wd_floor_f");
  int bound_cond[2];
  long long fm[2];
  long long metric = metric_of(r3_re, r3_im);
  long long fmetric, floor_f;

  /* error and filtered error */
  code_error(b, r3_re, r3_im, b->err);
  for (int axis = 0; axis < 2; axis++) {
    long long e = b->err[axis];
    long long f = b->filt[axis];

    if (!b->adapt_ref_valid || keff == 0)
      fm[axis] = e;
    else
      fm[axis] = f + floor_div(e - f + (1LL << (keff - 1)), keff);
  }
  fmetric = fmetric_of(fm[0], fm[1]);
  floor_f = growth_floor(log2n);
  if (!b->adapt_ref_valid) {
    b->adapt_ref = metric;
    b->centre_fmetric = fmetric;
    b->adapt_ref_valid = 1;
  }

  /* one-window and growth tests */
  if (mode == NSD_MODE_ADAPT) {
    /* The floor's square grows by 2^j while the step is 2^j times the track step */
    int gain = cfg_mu("mu_track_log2") - b->mu_log2;

    above = metric > threshold(b->adapt_ref, cfg("wd_floor"));
    growth_above = fmetric > threshold(b->centre_fmetric, gain > 0 ? floor_f << gain : floor_f);
  } else if (b->wd_armed) {
    above = metric > threshold(b->good_metric, cfg("wd_floor"));
    growth_above = fmetric > threshold(b->good_fmetric, floor_f);
  } else {
    above = 0;
    growth_above = 0;
  }

  /* step exponent */
  if (track) {
    mu = cfg_mu("mu_track_log2");
    b->mu_log2 = mu;
  } else {
    mu = b->mu_log2;
    b->halve_count++;
    if (cfg("mu_halve_updates") != 0 && b->halve_count >= cfg("mu_halve_updates")) {
      b->halve_count = 0;
      if (b->mu_log2 < cfg_mu("mu_track_log2"))
        b->mu_log2++;
    }
  }

  /* accumulator, code, filtered error, held and settle count */
  for (int axis = 0; axis < 2; axis++) {
    long long drive = track ? fm[axis] : b->err[axis];
    long long diff = drive - b->res[axis];
    long long step = mu == 0 ? diff : floor_div(diff + (1LL << (mu - 1)), mu);
    long long acc = b->res[axis] + step;
    int code = b->code[axis];
    int low = code_bound(axis, 0);
    int high = code_bound(axis, 1);
    int outward = (code == high && fm[axis] > 0) || (code == low && fm[axis] < 0);
    int inward = (code == high && fm[axis] < -floor_code) || (code == low && fm[axis] > floor_code);
    int same = (b->centre_err[axis] > 0 && fm[axis] > 0) || (b->centre_err[axis] < 0 && fm[axis] < 0);
    int held = outward && same &&
               magnitude_of(fm[axis]) < magnitude_of(b->centre_err[axis]) - margin &&
               !(track && growth_above);
    int move;
    int small;

    b->held[axis] = held;
    bound_cond[axis] = outward && !held;

    if ((acc < 0 ? -acc : acc) <= threshold_t) {
      b->res[axis] = (int)acc;
      move = 0;
    } else {
      long long quantum = floor_div(acc + 2048, 12);
      long long step_max = cfg("step_max");
      long long limited = quantum > step_max ? step_max : (quantum < -step_max ? -step_max : quantum);
      long long next = code + limited;
      long long residue;
      next = next < low ? low : (next > high ? high : next);
      residue = acc - 4096 * (next - code);
      residue = residue > threshold_t ? threshold_t : (residue < -threshold_t ? -threshold_t : residue);
      if (next != code)
        b->restore = 0;
      b->code[axis] = (int)next;
      b->res[axis] = (int)residue;
      move = (int)(next - code);
    }
    b->filt[axis] = (int)sat_signed(fm[axis] - 4096LL * move, 21);

    if (move >= 2 || move <= -2 || inward ||
        (move == 1 && (b->last_move[axis] == MOVE_UP || b->still[axis] >= (1 << keff))) ||
        (move == -1 && (b->last_move[axis] == MOVE_DOWN || b->still[axis] >= (1 << keff))))
      b->settle[axis] = 0;
    else
      b->settle[axis] = min_int(b->settle[axis] + 1, 255);
    if (move != 0) {
      b->last_move[axis] = move > 0 ? MOVE_UP : MOVE_DOWN;
      b->still[axis] = 0;
    } else {
      b->still[axis] = min_int(b->still[axis] + 1, 255);
    }

    small = magnitude_of(fm[axis]) <= cfg("good_thresh") || held;
    if (!small)
      magnitude_both = 0;
    if (b->settle[axis] < (1 << keff))
      settle_block = 1;
    if (!(small && b->settle[axis] >= (1 << keff)))
      good_both = 0;
  }
  b->excluded = magnitude_both && settle_block;

  /* largest metrics of the good run */
  if (good_both && run_before == 0) {
    b->run_metric = metric;
    b->run_fmetric = fmetric;
  } else if (good_both) {
    b->run_metric = max_metric(b->run_metric, metric);
    b->run_fmetric = max_metric(b->run_fmetric, fmetric);
  }

  /* watchdog counters */
  if (wd_count == 0) {
    b->wd_run = 0;
    b->growth_run = 0;
    b->bound_run[0] = b->bound_run[1] = 0;
  } else {
    b->wd_run = above ? min_int(b->wd_run + 1, 255) : 0;
    b->growth_run = growth_above ? min_int(b->growth_run + 1, 255) : 0;
    for (int axis = 0; axis < 2; axis++)
      b->bound_run[axis] = bound_cond[axis] ? min_int(b->bound_run[axis] + 1, 255) : 0;
  }
  metric_fail = wd_count != 0 && above && b->wd_run >= wd_count;
  growth_fail = wd_count != 0 && growth_above && b->growth_run >= wd_count;
  bound_fail = wd_count != 0 && ((bound_cond[0] && b->bound_run[0] >= wd_count) ||
                                 (bound_cond[1] && b->bound_run[1] >= wd_count));

  /* TRACK entry, save and limit test */
  entry = 0;
  limit_fail = 0;
  if (mode == NSD_MODE_ADAPT) {
    int needed = cfg("track_count") == 0 ? 1 : (int)cfg("track_count");
    /* the limit counts in units of 2^(keff - 5) updates above keff = 5 */
    long long limit = cfg("adapt_limit") << max_int(0, keff - 5);

    b->good_run = good_both ? min_int(b->good_run + 1, 255) : 0;
    b->adapt_count = min_int(b->adapt_count + 1, 1023);
    entry = b->good_run >= needed && b->adapt_count >= (1 << keff);
    limit_fail = limit != 0 && b->adapt_count >= limit && !entry;
  }
  cause = metric_fail ? TRIP_CAUSE_METRIC
        : limit_fail  ? TRIP_CAUSE_LIMIT
        : growth_fail ? TRIP_CAUSE_GROWTH
        : bound_fail  ? TRIP_CAUSE_BOUND
                      : 0;

  if (mode == NSD_MODE_ADAPT) {
    if (entry && cause == 0) {
      b->good_run = 0;
      events |= NSD_EV_CONVERGE;
    }
  } else if (cfg("save_count") == 0) {
    b->good_run = 0;
  } else {
    b->good_run = good_both ? min_int(b->good_run + 1, 255) : 0;
    if (b->good_run >= cfg("save_count") && cause == 0) {
      b->good_run = 0;
      b->good[0] = before[0];
      b->good[1] = before[1];
      b->good_metric = b->run_metric;
      b->good_fmetric = b->run_fmetric;
      b->wd_armed = 1;
      b->trip_count = 0;
      events |= NSD_EV_SAVE;
    }
  }

  /* trip */
  if (cause != 0) {
    trip(b, cause);
    events |= NSD_EV_ROLLBACK | NSD_EV_ALARM;
    if (cfg("trip_limit") != 0 && b->trip_count >= cfg("trip_limit"))
      events |= NSD_EV_PARK;
  }
  return events;
}

static int measure(bank_t *b, int r3_re, int r3_im)
{
  int sign = (b->step == NSD_STEP_PLUS_I || b->step == NSD_STEP_PLUS_Q) ? 1 : -1;
  int needed = 1 << b->avg_log2;

  b->sum[0] += sign * r3_re;
  b->sum[1] += sign * r3_im;
  b->centre_sum[0] += r3_re;
  b->centre_sum[1] += r3_im;
  b->count++;
  if (b->count < needed)
    return NSD_EV_SUMS;

  switch (b->step) {
  case NSD_STEP_PLUS_I:
    start_point(b, NSD_STEP_MINUS_I);
    break;
  case NSD_STEP_MINUS_I:
    write_column(b, 0);
    start_point(b, NSD_STEP_PLUS_Q);
    break;
  case NSD_STEP_PLUS_Q:
    start_point(b, NSD_STEP_MINUS_Q);
    break;
  default:
    write_column(b, 1);
    start_point(b, NSD_STEP_JOB);
    return NSD_EV_SUMS | NSD_EV_JOB_REQ;
  }
  return NSD_EV_SUMS;
}

static void twin_take(int jacobian, int status, int seeding, int elem, int seq, int log2n,
                      int r3_re, int r3_im, int mode, int obs_elem, int obs_settled,
                      int fe_next_seq);

int nsd_loop_ctrl_take(int jacobian, int status, int seeding, int elem, int seq,
                       int log2n, int r3_re, int r3_im, int k00, int k01, int k10,
                       int k11, int k_exp, int mode, int obs_elem, int obs_settled,
                       int fe_next_seq)
{
  bank_t *b;
  int writable = obs_settled && elem == obs_elem && elem < bank_count;
  int running;

  twin_take(jacobian, status, seeding, elem, seq, log2n, r3_re, r3_im, mode, obs_elem,
            obs_settled, fe_next_seq);

  /* Jacobian result */
  if (jacobian) {
    int cancelled = job_cancelled;
    if (!job_outstanding)
      return 0;
    job_outstanding = 0;
    job_cancelled = 0;
    b = &bank[job_elem];
    if (cancelled || b->step != NSD_STEP_JOB)
      return 0;
    if (!(obs_settled && job_elem == obs_elem))
      return NSD_EV_JOB_REQ;
    if (status == NSD_RES_JAC_OK) {
      b->kinv[0] = k00;
      b->kinv[1] = k01;
      b->kinv[2] = k10;
      b->kinv[3] = k11;
      b->k_exp = k_exp;
      ident_finish(b);
      centre_write(b);
      if (load_pending(b)) {
        b->step = NSD_STEP_CENTRE;
        return 0;
      }
      return NSD_EV_IDENT_DONE;
    }
    b->alarm = 1;
    b->step = NSD_STEP_HOLDOFF;
    b->count = (int)cfg("ident_holdoff");
    if (b->count == 0)
      restart_ident(b);
    return NSD_EV_IDENT_FAIL | NSD_EV_ALARM;
  }

  /* window result */
  if (!writable)
    return 0;
  b = &bank[elem];

  if (b->step == NSD_STEP_HOLDOFF) {
    if (b->count > 0)
      b->count--;
    if (b->count != 0)
      return 0;
    restart_ident(b);
    return NSD_EV_RESTART;
  }
  if (status != NSD_RES_OK)
    return 0;

  running = (mode == NSD_MODE_IDENTIFY && b->step >= NSD_STEP_PLUS_I &&
             b->step <= NSD_STEP_MINUS_Q) ||
            ((mode == NSD_MODE_ADAPT || mode == NSD_MODE_TRACK) &&
             b->step == NSD_STEP_IDLE);
  if (!running)
    return 0;
  if (mode != NSD_MODE_IDENTIFY && seeding)
    return 0;
  if (stale(b, seq))
    return NSD_EV_STALE;
  if (mode == NSD_MODE_IDENTIFY)
    return measure(b, r3_re, r3_im);
  return update(b, mode, log2n, r3_re, r3_im);
}

int nsd_loop_ctrl_result(int jacobian, int status, int elem, int seq,
                         int r3_re, int r3_im, int k00, int k01, int k10,
                         int k11, int k_exp, int mode, int obs_elem,
                         int obs_settled, int fe_next_seq)
{
  return nsd_loop_ctrl_take(jacobian, status, 0, elem, seq, 10, r3_re, r3_im, k00, k01,
                            k10, k11, k_exp, mode, obs_elem, obs_settled, fe_next_seq);
}

int nsd_loop_ctrl_grant(int elem, int fe_next_seq)
{
  bank_t *b = &bank[elem];

  if (!load_pending(b))
    return 0;
  b->dac[0] = b->code[0];
  b->dac[1] = b->code[1];
  b->load_count = (b->load_count + 1) & 0xffffffffLL;
  b->load_seq = fe_next_seq & 0xff;
  b->seq_check = 1;
  b->force_load = 0;
  b->restore = 0;
  if (b->step == NSD_STEP_CENTRE)
    b->done_next = 1;
  return NSD_EV_LOAD;
}

/* Once per clock, after the grants of the cycle. Returns the elements whose
 * identification completes on a centre load, one bit per element. */
int nsd_loop_ctrl_tick(int fe_next_seq)
{
  int done = 0;

  for (int e = 0; e < bank_count; e++) {
    bank_t *b = &bank[e];
    if (b->seq_check && ((fe_next_seq - b->load_seq) & 0xff) >= 127)
      b->seq_check = 0;
    if (b->done_next) {
      b->done_next = 0;
      if (b->step == NSD_STEP_CENTRE) {
        b->step = NSD_STEP_IDLE;
        done |= 1 << e;
      }
    }
  }
  return done;
}

/* Reference clears since the last call, one bit per element */
int nsd_loop_ctrl_clears(void)
{
  int mask = clear_mask;

  clear_mask = 0;
  return mask;
}

int nsd_loop_ctrl_job_request(int *elem, int *j00, int *j01, int *j10, int *j11)
{
  if (!request_valid && !job_outstanding) {
    for (int e = 0; e < bank_count; e++) {
      if (bank[e].step == NSD_STEP_JOB) {
        request_valid = 1;
        request_elem = e;
        request_cancel = 0;
        break;
      }
    }
  }
  if (!request_valid)
    return 0;
  *elem = request_elem;
  *j00 = bank[request_elem].jac[0];
  *j01 = bank[request_elem].jac[1];
  *j10 = bank[request_elem].jac[2];
  *j11 = bank[request_elem].jac[3];
  return 1;
}

void nsd_loop_ctrl_job_accept(void)
{
  if (!request_valid)
    return;
  request_valid = 0;
  job_outstanding = 1;
  job_elem = request_elem;
  job_cancelled = request_cancel;
}

long long nsd_loop_ctrl_get(int elem, const char *field)
{
  const bank_t *b = &bank[elem];
  static const char *names[] = {
    "code_i", "code_q", "res_i", "res_q", "err_i", "err_q", "j00", "j01",
    "j10", "j11", "k00", "k01", "k10", "k11", "k_exp", "ident_step",
    "mu_log2", "load_pending", "restore_pending", "alarm", "good_i", "good_q",
    "good_metric", "dac_i", "dac_q", "load_count", "held_i", "held_q",
    "centre_i", "centre_q", "job_outstanding", "good_run", "count",
    "adapt_ref", "wd_armed", "wd_run", "adapt_count", "trip_count", "filt_i",
    "filt_q", "centre_err_i", "centre_err_q", "trip_cause", "excluded", "ident_avg_log2",
    NULL
  };
  long long values[] = {
    b->code[0], b->code[1], b->res[0], b->res[1], b->err[0], b->err[1],
    b->jac[0], b->jac[1], b->jac[2], b->jac[3], b->kinv[0], b->kinv[1],
    b->kinv[2], b->kinv[3], b->k_exp, b->step, b->mu_log2, load_pending(b),
    load_pending(b) && b->restore, b->alarm, b->good[0], b->good[1],
    b->good_metric, b->dac[0], b->dac[1], b->load_count, b->held[0],
    b->held[1], b->centre[0], b->centre[1], job_outstanding, b->good_run, b->count,
    b->adapt_ref, b->wd_armed, b->wd_run, b->adapt_count, b->trip_count, b->filt[0],
    b->filt[1], b->centre_err[0], b->centre_err[1], b->trip_cause, b->excluded,
    b->avg_log2
  };

  for (int i = 0; names[i]; i++)
    if (strcmp(names[i], field) == 0)
      return values[i];
  abort();
}

/* ============================================================================
 * Sequencer
 * ============================================================================ */

typedef struct {
  int mode;
  int ident_wait;
  int ident_active;
  int enable_prev;
  int refused;
  int enable_pulse;
  int start_pulse;
  int abandon_pulse;
  int skew_start_pulse;
  int grant;
} element_t;

static element_t element[MAX_ELEMENTS];
static int element_count = 1;
static int run_state;
static int tx_sample;
static int idle_count;
static int low_count;
static int hold_entry;

void nsd_loop_seq_reset(int elements)
{
  element_count = elements;
  memset(element, 0, sizeof element);
  run_state = NSD_RUN_HOLD;
  tx_sample = 0;
  idle_count = 0;
  low_count = 0;
  hold_entry = 0;
}

static int enable_checks_pass(int elem)
{
  int delta = 1 << (int)cfg("delta_log2");

  for (int axis = 0; axis < 2; axis++) {
    int low = code_bound(axis, 0);
    int high = code_bound(axis, 1);
    int start = cfg_start(axis, elem);
    if (start < low || start > high || high - low < 2 * delta)
      return 0;
  }
  return 1;
}

void nsd_loop_seq_step(int tx_en, int load_strobe, int idle, int switch_pending,
                       int observed, int ident_done, int ident_fail, int converge,
                       int rollback, int park, int skew_done, int load_pending_mask,
                       int restore_pending_mask)
{
  int freeze = (int)cfg("freeze");
  int hold_request = !tx_sample || freeze;
  int opportunity;
  int next_state = run_state;
  int idle_done;

  (void)ident_fail;

  /* idle run of a drain or a switch, one count for both */
  if (run_state == NSD_RUN_DRAIN || switch_pending)
    idle_count = idle ? idle_count + 1 : 0;
  else
    idle_count = 0;
  idle_done = idle_count >= 4;
  if (idle_done)
    idle_count = 0;

  /* global state */
  switch (run_state) {
  case NSD_RUN_RUN:
    if (hold_request)
      next_state = NSD_RUN_DRAIN;
    break;
  case NSD_RUN_DRAIN:
    if (idle_done)
      next_state = NSD_RUN_HOLD;
    break;
  default:
    if (!hold_request)
      next_state = NSD_RUN_RUN;
    break;
  }
  hold_entry = next_state == NSD_RUN_HOLD && run_state != NSD_RUN_HOLD;

  /* load opportunity */
  low_count = tx_en ? 0 : min_int(low_count + 1, 256);
  opportunity = (!tx_en && low_count >= cfg("load_guard") + 1) ||
                (load_strobe && cfg("boundary_load_en"));

  /* element modes and grants, rows in priority order */
  for (int e = 0; e < element_count; e++) {
    element_t *el = &element[e];
    int enabled = (int)((cfg("enable") >> e) & 1);
    int may_load = ((restore_pending_mask >> e) & 1) ||
                   (!freeze && el->mode != NSD_MODE_DISABLED && el->mode != NSD_MODE_PARKED);
    int grant = opportunity && ((load_pending_mask >> e) & 1) && !el->grant && may_load;
    int done = (ident_done >> e) & 1;
    int updating = el->mode == NSD_MODE_ADAPT || el->mode == NSD_MODE_TRACK;
    int adjusting = updating || el->mode == NSD_MODE_IDENTIFY;

    el->enable_pulse = 0;
    el->start_pulse = 0;
    el->abandon_pulse = 0;
    el->skew_start_pulse = 0;

    if (!enabled && el->mode != NSD_MODE_DISABLED) {
      el->abandon_pulse = el->ident_active && !done;
      el->mode = NSD_MODE_DISABLED;
      el->ident_wait = 0;
      el->ident_active = 0;
    } else if (enabled && !el->enable_prev && el->mode == NSD_MODE_DISABLED) {
      if (enable_checks_pass(e)) {
        el->enable_pulse = 1;
        if (cfg("skew_en")) {
          el->mode = NSD_MODE_SKEW;
          el->skew_start_pulse = 1;
        } else {
          el->mode = NSD_MODE_IDENTIFY;
          el->ident_wait = 1;
        }
      } else {
        el->refused = 1;
      }
    } else if (((park >> e) & 1) && updating) {
      el->mode = NSD_MODE_PARKED;
      el->ident_wait = 0;
      el->ident_active = 0;
    } else if (done && el->mode == NSD_MODE_IDENTIFY) {
      el->mode = NSD_MODE_ADAPT;
      el->ident_wait = 0;
      el->ident_active = 0;
    } else if (((rollback >> e) & 1) && updating) {
      el->mode = NSD_MODE_IDENTIFY;
      el->ident_wait = 1;
    } else if (((converge >> e) & 1) && el->mode == NSD_MODE_ADAPT) {
      el->mode = NSD_MODE_TRACK;
    } else if (((skew_done >> e) & 1) && el->mode == NSD_MODE_SKEW) {
      el->mode = NSD_MODE_IDENTIFY;
      el->ident_wait = 1;
    } else if (((cfg("skew_cmd") >> e) & 1) && adjusting) {
      el->abandon_pulse = el->ident_active;
      el->skew_start_pulse = 1;
      el->mode = NSD_MODE_SKEW;
      el->ident_wait = 0;
      el->ident_active = 0;
    } else if (freeze && el->ident_active) {
      el->abandon_pulse = 1;
      el->ident_active = 0;
      el->ident_wait = 1;
    } else if (el->ident_wait && el->mode == NSD_MODE_IDENTIFY && !freeze &&
               ((observed >> e) & 1)) {
      el->start_pulse = 1;
      el->ident_wait = 0;
      el->ident_active = 1;
    }
    if (!enabled)
      el->refused = 0;
    el->enable_prev = enabled;
    el->grant = grant;
  }

  run_state = next_state;
  tx_sample = tx_en;
}

int nsd_loop_seq_get(int elem, const char *field)
{
  const element_t *el = &element[elem];

  if (strcmp(field, "mode") == 0)
    return el->mode;
  if (strcmp(field, "enable") == 0)
    return el->enable_pulse;
  if (strcmp(field, "ident_start") == 0)
    return el->start_pulse;
  if (strcmp(field, "abandon") == 0)
    return el->abandon_pulse;
  if (strcmp(field, "grant") == 0)
    return el->grant;
  if (strcmp(field, "skew_start") == 0)
    return el->skew_start_pulse;
  if (strcmp(field, "refused") == 0)
    return el->refused;
  if (strcmp(field, "run_state") == 0)
    return run_state;
  if (strcmp(field, "run") == 0)
    return run_state == NSD_RUN_RUN;
  if (strcmp(field, "hold_entry") == 0)
    return hold_entry;
  abort();
}

/* ============================================================================
 * Fault-free twins
 * ============================================================================ */

#define TWIN_CASES 16
#define TWIN_SUMS  9

typedef struct {
  int       used;
  int       elem;
  int       seq;
  long long sums[TWIN_SUMS];
  int       twin_accept;
  int       twin_block_step;
  long long twin_sums[TWIN_SUMS];
  int       solved;
  int       status;
  int       r3[2];
  int       twin_status;
  int       twin_r3[2];
  int       twin_seeding;
  int       taken;
  int       code_before[2];
  int       code[2];
  int       twin_code[2];
} twin_case_t;

/* Controller and reference state that one result can change */
typedef struct {
  bank_t        bank[MAX_ELEMENTS];
  int           clear_mask;
  int           request_valid;
  int           request_elem;
  int           request_cancel;
  int           job_outstanding;
  int           job_elem;
  int           job_cancelled;
  reference_t   reference[MAX_ELEMENTS];
  solve_start_t solve_start;
} twin_state_t;

static twin_case_t  twin_cases[TWIN_CASES];
static twin_state_t twin_saved;
static int          twin_busy;
static int          twin_errors;

static void twin_save(void)
{
  memcpy(twin_saved.bank, bank, sizeof bank);
  twin_saved.clear_mask = clear_mask;
  twin_saved.request_valid = request_valid;
  twin_saved.request_elem = request_elem;
  twin_saved.request_cancel = request_cancel;
  twin_saved.job_outstanding = job_outstanding;
  twin_saved.job_elem = job_elem;
  twin_saved.job_cancelled = job_cancelled;
  memcpy(twin_saved.reference, reference, sizeof reference);
  twin_saved.solve_start = solve_start;
}

static void twin_restore(void)
{
  memcpy(bank, twin_saved.bank, sizeof bank);
  clear_mask = twin_saved.clear_mask;
  request_valid = twin_saved.request_valid;
  request_elem = twin_saved.request_elem;
  request_cancel = twin_saved.request_cancel;
  job_outstanding = twin_saved.job_outstanding;
  job_elem = twin_saved.job_elem;
  job_cancelled = twin_saved.job_cancelled;
  memcpy(reference, twin_saved.reference, sizeof reference);
  solve_start = twin_saved.solve_start;
}

/* A faulty window that the qualifier accepted, with the sums and verdict of
 * its twin. Returns -1 when every case is in use. */
int nsd_loop_twin_expect(int elem, int seq, long long a, long long b_re, long long b_im,
                         long long c, long long c1_re, long long c1_im, long long c2_re,
                         long long c2_im, long long py, int twin_accept, int twin_block_step,
                         long long twin_a, long long twin_b_re, long long twin_b_im,
                         long long twin_c, long long twin_c1_re, long long twin_c1_im,
                         long long twin_c2_re, long long twin_c2_im, long long twin_py)
{
  for (int i = 0; i < TWIN_CASES; i++) {
    twin_case_t *t = &twin_cases[i];
    if (t->used)
      continue;
    memset(t, 0, sizeof *t);
    t->used = 1;
    t->elem = elem;
    t->seq = seq & 0xff;
    t->sums[0] = a;
    t->sums[1] = b_re;
    t->sums[2] = b_im;
    t->sums[3] = c;
    t->sums[4] = c1_re;
    t->sums[5] = c1_im;
    t->sums[6] = c2_re;
    t->sums[7] = c2_im;
    t->sums[8] = py;
    t->twin_accept = twin_accept;
    t->twin_block_step = twin_block_step;
    t->twin_sums[0] = twin_a;
    t->twin_sums[1] = twin_b_re;
    t->twin_sums[2] = twin_b_im;
    t->twin_sums[3] = twin_c;
    t->twin_sums[4] = twin_c1_re;
    t->twin_sums[5] = twin_c1_im;
    t->twin_sums[6] = twin_c2_re;
    t->twin_sums[7] = twin_c2_im;
    t->twin_sums[8] = twin_py;
    return 0;
  }
  twin_errors++;
  return -1;
}

/* The twin is solved with the reference that the faulty window's solve read
 * at its start, because a twin never changes the reference. */
static void twin_solve(int elem, const solve_start_t *start, int phi_shift, long long a,
                       long long b_re, long long b_im, long long c, long long c1_re,
                       long long c1_im, long long c2_re, long long c2_im, long long py,
                       int status, int r3_re, int r3_im)
{
  long long sums[TWIN_SUMS] = {a, b_re, b_im, c, c1_re, c1_im, c2_re, c2_im, py};

  for (int i = 0; i < TWIN_CASES; i++) {
    twin_case_t *t = &twin_cases[i];
    int rho2;
    int resid;
    const long long *w;

    if (!t->used || t->solved || t->elem != elem || memcmp(t->sums, sums, sizeof sums) != 0)
      continue;
    t->solved = 1;
    t->status = status;
    t->r3[0] = r3_re;
    t->r3[1] = r3_im;
    t->twin_seeding = !start->valid;
    t->twin_status = -1;
    if (!t->twin_accept)
      return;
    w = t->twin_sums;
    t->twin_status = nsd_loop_solve_ext(w[0], w[1], w[2], w[3], w[4], w[5], w[6], w[7], w[8],
                                        phi_shift, t->twin_block_step, start->det_tau,
                                        start->resid_max, start->valid, (int)start->limit,
                                        &t->twin_r3[0], &t->twin_r3[1], &rho2, &resid);
    return;
  }
}

/* The faulty result and its twin each run on a copy of the controller state
 * that the faulty result meets, before the faulty result is taken for real. */
static void twin_take(int jacobian, int status, int seeding, int elem, int seq, int log2n,
                      int r3_re, int r3_im, int mode, int obs_elem, int obs_settled,
                      int fe_next_seq)
{
  if (jacobian || twin_busy)
    return;
  for (int i = 0; i < TWIN_CASES; i++) {
    twin_case_t *t = &twin_cases[i];
    if (!t->used || !t->solved || t->taken || t->elem != elem || t->seq != (seq & 0xff))
      continue;

    twin_busy = 1;
    twin_save();
    t->code_before[0] = bank[elem].code[0];
    t->code_before[1] = bank[elem].code[1];
    nsd_loop_ctrl_take(0, status, seeding, elem, seq, log2n, r3_re, r3_im, 0, 0, 0, 0, 0, mode,
                       obs_elem, obs_settled, fe_next_seq);
    t->code[0] = bank[elem].code[0];
    t->code[1] = bank[elem].code[1];
    twin_restore();
    if (t->twin_status >= 0)
      nsd_loop_ctrl_take(0, t->twin_status, t->twin_seeding, elem, seq, log2n, t->twin_r3[0],
                         t->twin_r3[1], 0, 0, 0, 0, 0, mode, obs_elem, obs_settled,
                         fe_next_seq);
    t->twin_code[0] = bank[elem].code[0];
    t->twin_code[1] = bank[elem].code[1];
    twin_restore();
    twin_busy = 0;
    t->taken = 1;
    return;
  }
}

/* Oldest case whose result reached the controller, removed once read.
 * Returns 0 when there is none. */
int nsd_loop_twin_outcome(int *elem, int *seq, int *status, int *r3_re, int *r3_im,
                          int *twin_status, int *twin_r3_re, int *twin_r3_im,
                          int *code_before_i, int *code_before_q, int *code_i, int *code_q,
                          int *twin_code_i, int *twin_code_q)
{
  for (int i = 0; i < TWIN_CASES; i++) {
    twin_case_t *t = &twin_cases[i];
    if (!t->used || !t->taken)
      continue;
    *elem = t->elem;
    *seq = t->seq;
    *status = t->status;
    *r3_re = t->r3[0];
    *r3_im = t->r3[1];
    *twin_status = t->twin_status;
    *twin_r3_re = t->twin_r3[0];
    *twin_r3_im = t->twin_r3[1];
    *code_before_i = t->code_before[0];
    *code_before_q = t->code_before[1];
    *code_i = t->code[0];
    *code_q = t->code[1];
    *twin_code_i = t->twin_code[0];
    *twin_code_q = t->twin_code[1];
    t->used = 0;
    return 1;
  }
  return 0;
}

/* Drops the case of a window whose result never reached the controller.
 * Returns 1 when the case was solved, 2 when no solve matched its sums and
 * 0 when there is no case. */
int nsd_loop_twin_drop(int seq)
{
  for (int i = 0; i < TWIN_CASES; i++) {
    if (twin_cases[i].used && twin_cases[i].seq == (seq & 0xff)) {
      twin_cases[i].used = 0;
      return twin_cases[i].solved ? 1 : 2;
    }
  }
  return 0;
}

void nsd_loop_twin_reset(void)
{
  memset(twin_cases, 0, sizeof twin_cases);
  twin_busy = 0;
  twin_errors = 0;
}

int nsd_loop_twin_errors(void) { return twin_errors; }

/* ============================================================================
 * Outputs that the checker compares in every cycle
 * ============================================================================ */

/* The same values as the getters above, without their name look-ups, which
 * cost more than a whole model step. out holds NSD_LOOP_PEEK_FIELDS values
 * per element in the order of the header, refs each element's reference. */
void nsd_loop_peek(int elements, long long *out, long long *refs, int *run)
{
  for (int elem = 0; elem < elements; elem++) {
    const element_t *el = &element[elem];
    const bank_t *b = &bank[elem];
    long long *o = &out[NSD_LOOP_PEEK_FIELDS * elem];

    o[NSD_LOOP_PEEK_MODE] = el->mode;
    o[NSD_LOOP_PEEK_ENABLE] = el->enable_pulse;
    o[NSD_LOOP_PEEK_IDENT_START] = el->start_pulse;
    o[NSD_LOOP_PEEK_ABANDON] = el->abandon_pulse;
    o[NSD_LOOP_PEEK_SKEW_START] = el->skew_start_pulse;
    o[NSD_LOOP_PEEK_GRANT] = el->grant;
    o[NSD_LOOP_PEEK_REFUSED] = el->refused;
    o[NSD_LOOP_PEEK_DAC_I] = b->dac[0];
    o[NSD_LOOP_PEEK_DAC_Q] = b->dac[1];
    o[NSD_LOOP_PEEK_LOAD_PENDING] = load_pending(b);
    o[NSD_LOOP_PEEK_REF_VALID] = reference[elem].valid;
    refs[elem] = reference[elem].ref;
  }
  *run = run_state;
}
