/* =============================================================================
 * nsd_plant.c
 * DACs, predistorter, PA, coupler switch and ADCs
 * ============================================================================= */

#include "nsd_plant.h"

#include <math.h>
#include <limits.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* ---------------------------------------------------------------------------
 * Limits and types
 * --------------------------------------------------------------------------- */
#define PLANT_ELEMENTS   4
#define PLANT_CODES      256
#define PLANT_MID_CODE   128
#define PLANT_FULL_SCALE 512.0
#define PLANT_FAULTS     128
#define PLANT_RAILS      4
#define PLANT_RAIL_EDGE  509.5
#define PLANT_FIT_STEPS  8

typedef struct {
  double re;
  double im;
} cplx_t;

typedef enum {
  FAULT_GAIN_STEP,
  FAULT_GAP,
  FAULT_IDLE,
  FAULT_CONST_ENV,
  FAULT_DC_JUMP,
  FAULT_X_GAIN,
  FAULT_B3_STEP_RE,
  FAULT_B3_STEP_IM,
  FAULT_KINDS
} fault_kind_e;

static const char *const fault_names[FAULT_KINDS] = {
  "gain_step", "gap", "idle", "const_env",
  "dc_jump", "x_gain", "b3_step_re", "b3_step_im"
};

typedef struct {
  fault_kind_e kind;
  int          index;
  long long    start;
  long long    end;
  double       value;
  int          applied;
  long long    twin_end;
} fault_t;

typedef struct {
  double gain;
  double phase;
  double i_axis_gain;
  double q_axis_gain;
  cplx_t b3;
  cplx_t b5;
  cplx_t b3_drift;
  cplx_t b5_drift;
  double level_i[PLANT_CODES];
  double level_q[PLANT_CODES];
  int    code_i;
  int    code_q;
  long   loads;
  cplx_t out[3];
  cplx_t clean_out[3];
} element_t;

typedef struct {
  int       ready;
  int       elements;
  uint64_t  rng;
  uint64_t  seed;
  cplx_t   *x;
  long      x_len;
  long      x_pos;
  double    x_rms;
  long long cycle;

  /* settings */
  double x_gain;
  double ref_gain;
  double snr_db;
  double ref_snr_db;
  double dc[PLANT_RAILS];
  double rotation_deg;
  int    swap_axes;
  double a3_lsb;
  double dnl_rms;
  double skew_step;
  double skew_best;
  int    switch_settle;
  double tone_step;

  /* derived */
  double obs_sigma;
  double ref_sigma;
  int    noise_dirty;

  element_t elem[PLANT_ELEMENTS];
  cplx_t    x_hist[3];
  cplx_t    clean_x_hist[3];
  int       words[PLANT_RAILS];
  int       clean_words[PLANT_RAILS];
  int       last_sel;
  int       settle_left;
  int       settle_from;

  fault_t faults[PLANT_FAULTS];
  int     fault_count;

  /* least-squares optimum, per element */
  int    fit_valid[PLANT_ELEMENTS];
  double fit_opt[PLANT_ELEMENTS][2];
  double fit_jac[PLANT_ELEMENTS][4];
} plant_t;

static plant_t plant;
static int     plant_errors;

static void fit_forget(void);

static void plant_error(const char *text, const char *name) {
  fprintf(stderr, "nsd_plant: %s %s\n", text, name);
  plant_errors++;
}

int nsd_plant_errors(void) { return plant_errors; }

/* ---------------------------------------------------------------------------
 * Random numbers
 * --------------------------------------------------------------------------- */
static uint64_t rng_next(uint64_t *state) {
  uint64_t z = (*state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static double rng_uniform(uint64_t *state) {
  return ((double)(rng_next(state) >> 11) + 0.5) * (1.0 / 9007199254740992.0);
}

static double rng_gauss(uint64_t *state) {
  double u1 = rng_uniform(state);
  double u2 = rng_uniform(state);
  return sqrt(-2.0 * log(u1)) * cos(2.0 * M_PI * u2);
}

/* ---------------------------------------------------------------------------
 * Complex helpers
 * --------------------------------------------------------------------------- */
static cplx_t c_make(double re, double im) {
  cplx_t z = {re, im};
  return z;
}

static cplx_t c_add(cplx_t a, cplx_t b) { return c_make(a.re + b.re, a.im + b.im); }
static cplx_t c_sub(cplx_t a, cplx_t b) { return c_make(a.re - b.re, a.im - b.im); }
static cplx_t c_scale(cplx_t a, double s) { return c_make(a.re * s, a.im * s); }
static double c_pow(cplx_t a) { return a.re * a.re + a.im * a.im; }

static cplx_t c_mul(cplx_t a, cplx_t b) {
  return c_make(a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re);
}

static cplx_t c_polar(double mag, double angle) {
  return c_make(mag * cos(angle), mag * sin(angle));
}

/* ---------------------------------------------------------------------------
 * DAC transfer with DNL
 * --------------------------------------------------------------------------- */
static void build_levels(double *level, uint64_t seed) {
  uint64_t state = seed;
  double   sum = 0.0;

  level[0] = 0.0;
  for (int code = 1; code < PLANT_CODES; code++) {
    sum += 1.0 + plant.dnl_rms * rng_gauss(&state);
    level[code] = sum;
  }

  double mid = level[PLANT_MID_CODE];
  for (int code = 0; code < PLANT_CODES; code++) level[code] -= mid;
}

static void build_all_levels(void) {
  for (int e = 0; e < PLANT_ELEMENTS; e++) {
    build_levels(plant.elem[e].level_i, plant.seed ^ (0x1000u + 2u * e));
    build_levels(plant.elem[e].level_q, plant.seed ^ (0x1001u + 2u * e));
  }
}

static cplx_t element_a3(const element_t *el) {
  double axis_i = el->level_i[el->code_i] * el->i_axis_gain;
  double axis_q = el->level_q[el->code_q] * el->q_axis_gain;
  cplx_t code = plant.swap_axes ? c_make(axis_q, axis_i) : c_make(axis_i, axis_q);
  cplx_t turn = c_polar(plant.a3_lsb, plant.rotation_deg * M_PI / 180.0);
  return c_mul(code, turn);
}

/* ---------------------------------------------------------------------------
 * Faults
 * --------------------------------------------------------------------------- */
static int fault_active(const fault_t *f) {
  return plant.cycle >= f->start && (f->end < 0 || plant.cycle < f->end);
}

/* Active and part of the fault-free twin as well */
static int fault_in_twin(const fault_t *f) {
  return fault_active(f) && plant.cycle >= f->twin_end;
}

static void apply_steps(void) {
  for (int k = 0; k < plant.fault_count; k++) {
    fault_t *f = &plant.faults[k];
    if (f->applied || plant.cycle < f->start) continue;
    if (f->kind == FAULT_B3_STEP_RE || f->kind == FAULT_B3_STEP_IM) {
      element_t *el = &plant.elem[f->index % PLANT_ELEMENTS];
      if (f->kind == FAULT_B3_STEP_RE) el->b3.re += f->value;
      else el->b3.im += f->value;
      f->applied = 1;
      fit_forget();
    }
  }
}

/* ---------------------------------------------------------------------------
 * Noise levels follow the nominal observed power
 * --------------------------------------------------------------------------- */
static void update_noise(void) {
  double obs_rms = plant.x_rms * plant.x_gain * plant.elem[0].gain * PLANT_FULL_SCALE;
  double ref_rms = plant.x_rms * plant.x_gain * plant.ref_gain * PLANT_FULL_SCALE;
  plant.obs_sigma = obs_rms / sqrt(2.0) * pow(10.0, -plant.snr_db / 20.0);
  plant.ref_sigma = ref_rms / sqrt(2.0) * pow(10.0, -plant.ref_snr_db / 20.0);
  plant.noise_dirty = 0;
}

static int adc_word(double value) {
  double q = floor(value + 0.5);
  if (q > PLANT_FULL_SCALE - 1.0) q = PLANT_FULL_SCALE - 1.0;
  if (q < -PLANT_FULL_SCALE) q = -PLANT_FULL_SCALE;
  return (int)q;
}

/* ---------------------------------------------------------------------------
 * Least-squares optimum of the cubic fit
 * --------------------------------------------------------------------------- */
static double level_at(const double *level, double code) {
  if (code <= 0.0) return level[0] + code * (level[1] - level[0]);
  if (code >= PLANT_CODES - 1) {
    double top = level[PLANT_CODES - 1];
    return top + (code - (PLANT_CODES - 1)) * (top - level[PLANT_CODES - 2]);
  }
  int    low = (int)floor(code);
  double frac = code - low;
  return level[low] + frac * (level[low + 1] - level[low]);
}

static cplx_t element_a3_at(const element_t *el, double code_i, double code_q) {
  double axis_i = level_at(el->level_i, code_i) * el->i_axis_gain;
  double axis_q = level_at(el->level_q, code_q) * el->q_axis_gain;
  cplx_t code = plant.swap_axes ? c_make(axis_q, axis_i) : c_make(axis_i, axis_q);
  cplx_t turn = c_polar(plant.a3_lsb, plant.rotation_deg * M_PI / 180.0);
  return c_mul(code, turn);
}

static int near_rail(cplx_t z) {
  return fabs(z.re) >= PLANT_RAIL_EDGE || fabs(z.im) >= PLANT_RAIL_EDGE;
}

/* r3 = g3 / g1 of the noise-free fit over the whole stimulus, at fractional
 * codes, with pairs near an ADC rail left out as the front end does. */
static cplx_t fit_r3(const element_t *el, double code_i, double code_q) {
  cplx_t a3 = element_a3_at(el, code_i, code_q);
  cplx_t turn = c_polar(el->gain, el->phase);
  double sxx = 0.0, spp = 0.0;
  cplx_t sxp = c_make(0.0, 0.0), sxy = c_make(0.0, 0.0), spy = c_make(0.0, 0.0);

  for (long k = 0; k < plant.x_len; k++) {
    cplx_t x = c_scale(plant.x[k], plant.x_gain);
    double px = c_pow(x);
    cplx_t u = c_add(x, c_scale(c_mul(a3, x), px));
    double pu = c_pow(u);
    cplx_t shape = c_add(c_make(1.0, 0.0), c_add(c_scale(el->b3, pu), c_scale(el->b5, pu * pu)));
    cplx_t y = c_mul(c_mul(u, shape), turn);
    cplx_t xr = c_scale(x, plant.ref_gain);
    if (near_rail(c_scale(xr, PLANT_FULL_SCALE)) || near_rail(c_scale(y, PLANT_FULL_SCALE)))
      continue;

    cplx_t phi = c_scale(xr, c_pow(xr));
    cplx_t xc = c_make(xr.re, -xr.im);
    cplx_t pc = c_make(phi.re, -phi.im);
    sxx += c_pow(xr);
    spp += c_pow(phi);
    sxp = c_add(sxp, c_mul(xc, phi));
    sxy = c_add(sxy, c_mul(xc, y));
    spy = c_add(spy, c_mul(pc, y));
  }

  /* r3 = (A c2 - conj(B) c1) / (C c1 - B c2) */
  cplx_t bc = c_make(sxp.re, -sxp.im);
  cplx_t num = c_sub(c_scale(spy, sxx), c_mul(bc, sxy));
  cplx_t den = c_sub(c_scale(sxy, spp), c_mul(sxp, spy));
  double mag = c_pow(den);
  if (mag == 0.0) return c_make(0.0, 0.0);
  return c_scale(c_mul(num, c_make(den.re, -den.im)), 1.0 / mag);
}

/* Newton steps in code space from the ideal-DAC cubic optimum */
static void fit_optimum(int elem) {
  const element_t *el = &plant.elem[elem];
  double code[2];
  double jac[4] = {0.0, 0.0, 0.0, 0.0};
  cplx_t turn = c_polar(1.0 / plant.a3_lsb, -plant.rotation_deg * M_PI / 180.0);
  cplx_t axes = c_mul(c_scale(el->b3, -1.0), turn);

  code[0] = PLANT_MID_CODE + (plant.swap_axes ? axes.im : axes.re);
  code[1] = PLANT_MID_CODE + (plant.swap_axes ? axes.re : axes.im);
  for (int step = 0; step < PLANT_FIT_STEPS; step++) {
    cplx_t r3 = fit_r3(el, code[0], code[1]);
    cplx_t up_i = fit_r3(el, code[0] + 0.5, code[1]);
    cplx_t dn_i = fit_r3(el, code[0] - 0.5, code[1]);
    cplx_t up_q = fit_r3(el, code[0], code[1] + 0.5);
    cplx_t dn_q = fit_r3(el, code[0], code[1] - 0.5);
    jac[0] = (up_i.re - dn_i.re) / plant.a3_lsb;
    jac[1] = (up_q.re - dn_q.re) / plant.a3_lsb;
    jac[2] = (up_i.im - dn_i.im) / plant.a3_lsb;
    jac[3] = (up_q.im - dn_q.im) / plant.a3_lsb;
    double det = jac[0] * jac[3] - jac[1] * jac[2];
    if (det == 0.0) break;
    double move_i = (jac[3] * r3.re - jac[1] * r3.im) / (det * plant.a3_lsb);
    double move_q = (jac[0] * r3.im - jac[2] * r3.re) / (det * plant.a3_lsb);
    code[0] -= move_i;
    code[1] -= move_q;
    if (fabs(move_i) < 1e-4 && fabs(move_q) < 1e-4) break;
  }

  plant.fit_opt[elem][0] = code[0];
  plant.fit_opt[elem][1] = code[1];
  memcpy(plant.fit_jac[elem], jac, sizeof(jac));
  plant.fit_valid[elem] = el->b3_drift.re == 0.0 && el->b3_drift.im == 0.0 &&
                          el->b5_drift.re == 0.0 && el->b5_drift.im == 0.0;
}

static void fit_forget(void) { memset(plant.fit_valid, 0, sizeof(plant.fit_valid)); }

/* ---------------------------------------------------------------------------
 * Set-up
 * --------------------------------------------------------------------------- */
int nsd_plant_init(const char *x_path, int elements, int seed) {
  FILE *file = fopen(x_path, "rb");
  if (!file) {
    fprintf(stderr, "nsd_plant: cannot open %s\n", x_path);
    return -1;
  }

  fseek(file, 0, SEEK_END);
  long bytes = ftell(file);
  fseek(file, 0, SEEK_SET);
  long pairs = bytes / (2 * (long)sizeof(float));
  if (pairs < 16) {
    fclose(file);
    fprintf(stderr, "nsd_plant: %s holds %ld pairs\n", x_path, pairs);
    return -1;
  }

  float *raw = (float *)malloc((size_t)pairs * 2 * sizeof(float));
  size_t got = fread(raw, sizeof(float), (size_t)pairs * 2, file);
  fclose(file);
  if (got != (size_t)pairs * 2) {
    free(raw);
    fprintf(stderr, "nsd_plant: short read on %s\n", x_path);
    return -1;
  }

  free(plant.x);
  memset(&plant, 0, sizeof(plant));
  plant.x = (cplx_t *)malloc((size_t)pairs * sizeof(cplx_t));
  double sum = 0.0;
  for (long k = 0; k < pairs; k++) {
    plant.x[k] = c_make(raw[2 * k], raw[2 * k + 1]);
    sum += c_pow(plant.x[k]);
  }
  free(raw);

  plant.x_len = pairs;
  plant.x_rms = sqrt(sum / pairs);
  plant.elements = elements < 1 ? 1 : (elements > PLANT_ELEMENTS ? PLANT_ELEMENTS : elements);
  plant.seed = 0xC0FFEEull * (uint64_t)(seed + 1);
  plant.rng = plant.seed;
  plant.x_pos = (long)(rng_next(&plant.rng) % (uint64_t)pairs);

  /* defaults */
  plant.x_gain = 1.0;
  plant.ref_gain = 1.0;
  plant.snr_db = 35.0;
  plant.ref_snr_db = 60.0;
  plant.a3_lsb = 1.0 / 512.0;
  plant.skew_step = 1.0 / 64.0;
  plant.skew_best = 32.0;
  plant.switch_settle = 16;
  plant.tone_step = 0.0371;
  for (int e = 0; e < PLANT_ELEMENTS; e++) {
    element_t *el = &plant.elem[e];
    el->gain = 0.9;
    el->i_axis_gain = 1.0;
    el->q_axis_gain = 1.0;
    el->b3 = c_make(-0.05 - 0.01 * e, 0.02 + 0.005 * e);
    el->b5 = c_make(-0.02, 0.005);
    el->code_i = PLANT_MID_CODE;
    el->code_q = PLANT_MID_CODE;
  }
  build_all_levels();
  update_noise();
  plant.ready = 1;
  return 0;
}

int nsd_plant_set(const char *name, double value) {
  if (!strcmp(name, "x_gain")) plant.x_gain = value;
  else if (!strcmp(name, "ref_gain")) plant.ref_gain = value;
  else if (!strcmp(name, "snr_db")) plant.snr_db = value;
  else if (!strcmp(name, "ref_snr_db")) plant.ref_snr_db = value;
  else if (!strcmp(name, "dc_ref_i")) plant.dc[0] = value;
  else if (!strcmp(name, "dc_ref_q")) plant.dc[1] = value;
  else if (!strcmp(name, "dc_obs_i")) plant.dc[2] = value;
  else if (!strcmp(name, "dc_obs_q")) plant.dc[3] = value;
  else if (!strcmp(name, "rotation_deg")) plant.rotation_deg = value;
  else if (!strcmp(name, "swap_axes")) plant.swap_axes = value != 0.0;
  else if (!strcmp(name, "a3_lsb")) plant.a3_lsb = value;
  else if (!strcmp(name, "skew_step")) plant.skew_step = value;
  else if (!strcmp(name, "skew_best")) plant.skew_best = value;
  else if (!strcmp(name, "switch_settle")) plant.switch_settle = (int)value;
  else if (!strcmp(name, "tone_step")) plant.tone_step = value;
  else if (!strcmp(name, "dnl_rms")) {
    plant.dnl_rms = value;
    build_all_levels();
  } else {
    plant_error("unknown setting", name);
    return -1;
  }
  plant.noise_dirty = 1;
  fit_forget();
  return 0;
}

int nsd_plant_set_elem(int elem, const char *name, double value) {
  if (elem < 0 || elem >= PLANT_ELEMENTS) {
    plant_error("no element for", name);
    return -1;
  }
  element_t *el = &plant.elem[elem];

  if (!strcmp(name, "gain")) el->gain = value;
  else if (!strcmp(name, "phase_deg")) el->phase = value * M_PI / 180.0;
  else if (!strcmp(name, "i_axis_gain")) el->i_axis_gain = value;
  else if (!strcmp(name, "q_axis_gain")) el->q_axis_gain = value;
  else if (!strcmp(name, "b3_re")) el->b3.re = value;
  else if (!strcmp(name, "b3_im")) el->b3.im = value;
  else if (!strcmp(name, "b5_re")) el->b5.re = value;
  else if (!strcmp(name, "b5_im")) el->b5.im = value;
  else if (!strcmp(name, "b3_drift_re")) el->b3_drift.re = value;
  else if (!strcmp(name, "b3_drift_im")) el->b3_drift.im = value;
  else if (!strcmp(name, "b5_drift_re")) el->b5_drift.re = value;
  else if (!strcmp(name, "b5_drift_im")) el->b5_drift.im = value;
  else {
    plant_error("unknown element setting", name);
    return -1;
  }
  plant.noise_dirty = 1;
  fit_forget();
  return 0;
}

double nsd_plant_get(int elem, const char *name) {
  if (!strcmp(name, "cycle")) return (double)plant.cycle;
  if (!strcmp(name, "skew_best")) return plant.skew_best;
  if (elem < 0 || elem >= PLANT_ELEMENTS) return NAN;
  const element_t *el = &plant.elem[elem];
  cplx_t a3 = element_a3(el);

  if (!strcmp(name, "code_i")) return el->code_i;
  if (!strcmp(name, "code_q")) return el->code_q;
  if (!strcmp(name, "loads")) return (double)el->loads;
  if (!strcmp(name, "a3_re")) return a3.re;
  if (!strcmp(name, "a3_im")) return a3.im;
  if (!strcmp(name, "b3_re")) return el->b3.re;
  if (!strcmp(name, "b3_im")) return el->b3.im;
  if (!strcmp(name, "b5_re")) return el->b5.re;
  if (!strcmp(name, "b5_im")) return el->b5.im;
  if (!strcmp(name, "r3_re")) return a3.re + el->b3.re;
  if (!strcmp(name, "r3_im")) return a3.im + el->b3.im;

  /* Codes where the noise-free cubic fit over the stimulus gives r3 = 0,
   * and d r3 / d code there in a3_lsb units */
  if (!strncmp(name, "lsq_", 4)) {
    if (!plant.fit_valid[elem]) fit_optimum(elem);
    if (!strcmp(name, "lsq_opt_i")) return plant.fit_opt[elem][0];
    if (!strcmp(name, "lsq_opt_q")) return plant.fit_opt[elem][1];
    if (!strcmp(name, "lsq_j00")) return plant.fit_jac[elem][0];
    if (!strcmp(name, "lsq_j01")) return plant.fit_jac[elem][1];
    if (!strcmp(name, "lsq_j10")) return plant.fit_jac[elem][2];
    if (!strcmp(name, "lsq_j11")) return plant.fit_jac[elem][3];
  }

  /* Optimum codes for a3 = -b3 on an ideal DAC */
  if (!strcmp(name, "opt_i") || !strcmp(name, "opt_q")) {
    cplx_t turn = c_polar(1.0 / plant.a3_lsb, -plant.rotation_deg * M_PI / 180.0);
    cplx_t axes = c_mul(c_scale(el->b3, -1.0), turn);
    double along_i = plant.swap_axes ? axes.im : axes.re;
    double along_q = plant.swap_axes ? axes.re : axes.im;
    return PLANT_MID_CODE + (name[4] == 'i' ? along_i : along_q);
  }

  plant_error("unknown reading", name);
  return NAN;
}

int nsd_plant_fault(const char *kind, int index, long long start, long long length,
                    double value) {
  /* Drop faults that have ended */
  int kept = 0;
  for (int k = 0; k < plant.fault_count; k++) {
    const fault_t *f = &plant.faults[k];
    int ended = f->kind == FAULT_B3_STEP_RE || f->kind == FAULT_B3_STEP_IM
                    ? f->applied
                    : f->end >= 0 && plant.cycle >= f->end;
    if (!ended) plant.faults[kept++] = *f;
  }
  plant.fault_count = kept;

  if (plant.fault_count >= PLANT_FAULTS) {
    plant_error("fault table full at", kind);
    return -1;
  }

  for (int k = 0; k < FAULT_KINDS; k++) {
    if (!strcmp(kind, fault_names[k])) {
      fault_t *f = &plant.faults[plant.fault_count++];
      f->kind = (fault_kind_e)k;
      f->index = index;
      f->start = start;
      f->end = length < 0 ? -1 : start + length;
      f->value = value;
      f->applied = 0;
      f->twin_end = LLONG_MAX;
      return 0;
    }
  }
  plant_error("unknown fault", kind);
  return -1;
}

void nsd_plant_clear_faults(void) { plant.fault_count = 0; }

/* ---------------------------------------------------------------------------
 * Per cycle
 * --------------------------------------------------------------------------- */
void nsd_plant_dac(int elem, int code_i, int code_q, int load) {
  if (elem < 0 || elem >= PLANT_ELEMENTS || !load) return;
  element_t *el = &plant.elem[elem];
  el->code_i = code_i & (PLANT_CODES - 1);
  el->code_q = code_q & (PLANT_CODES - 1);
  el->loads++;
}

static cplx_t faulty_x(cplx_t x, int twin) {
  for (int k = 0; k < plant.fault_count; k++) {
    const fault_t *f = &plant.faults[k];
    if (!(twin ? fault_in_twin(f) : fault_active(f))) continue;
    switch (f->kind) {
      case FAULT_GAP: x = c_make(0.0, 0.0); break;
      case FAULT_IDLE: x = c_scale(x, f->value); break;
      case FAULT_X_GAIN: x = c_scale(x, f->value); break;
      case FAULT_CONST_ENV:
        x = c_polar(f->value, 2.0 * M_PI * plant.tone_step * (double)plant.cycle);
        break;
      default: break;
    }
  }
  return x;
}

static cplx_t next_x(cplx_t *clean) {
  cplx_t x = c_scale(plant.x[plant.x_pos], plant.x_gain);
  plant.x_pos = (plant.x_pos + 1) % plant.x_len;
  *clean = faulty_x(x, 1);
  return faulty_x(x, 0);
}

static cplx_t element_shape(const element_t *el, cplx_t x) {
  cplx_t a3 = element_a3(el);
  double px = c_pow(x);

  /* predistorter */
  cplx_t u = c_add(x, c_scale(c_mul(a3, x), px));

  /* PA, AM-AM and AM-PM to fifth order */
  double pu = c_pow(u);
  cplx_t shape = c_add(c_make(1.0, 0.0), c_add(c_scale(el->b3, pu), c_scale(el->b5, pu * pu)));
  return c_mul(c_mul(u, shape), c_polar(el->gain, el->phase));
}

static cplx_t element_output(element_t *el, cplx_t x) {
  cplx_t v = element_shape(el, x);

  el->b3 = c_add(el->b3, el->b3_drift);
  el->b5 = c_add(el->b5, el->b5_drift);
  return v;
}

/* Observed sample of element now, with the switch ramp from the element before */
static cplx_t observed(const cplx_t *now, const cplx_t *before, double tau, int settle_left) {
  cplx_t slope = c_scale(c_sub(now[2], now[0]), 0.5);
  cplx_t y = c_sub(now[1], c_scale(slope, tau));

  if (settle_left > 0) {
    double weight = (double)settle_left / (plant.switch_settle + 1);
    y = c_add(c_scale(y, 1.0 - weight), c_scale(before[1], weight));
  }
  return y;
}

void nsd_plant_step(int obs_sel, int obs_skew, int *ref_i, int *ref_q, int *obs_i,
                    int *obs_q) {
  if (!plant.ready) {
    *ref_i = *ref_q = *obs_i = *obs_q = 0;
    memset(plant.words, 0, sizeof(plant.words));
    memset(plant.clean_words, 0, sizeof(plant.clean_words));
    return;
  }
  if (plant.noise_dirty) update_noise();
  apply_steps();

  /* One sample of look-ahead for the skew interpolation */
  cplx_t clean_x;
  cplx_t x = next_x(&clean_x);
  for (int e = 0; e < PLANT_ELEMENTS; e++) {
    element_t *el = &plant.elem[e];
    el->clean_out[0] = el->clean_out[1];
    el->clean_out[1] = el->clean_out[2];
    el->clean_out[2] = e < plant.elements ? element_shape(el, clean_x) : c_make(0.0, 0.0);
    el->out[0] = el->out[1];
    el->out[1] = el->out[2];
    el->out[2] = e < plant.elements ? element_output(el, x) : c_make(0.0, 0.0);
  }
  plant.x_hist[0] = plant.x_hist[1];
  plant.x_hist[1] = plant.x_hist[2];
  plant.x_hist[2] = x;
  plant.clean_x_hist[0] = plant.clean_x_hist[1];
  plant.clean_x_hist[1] = plant.clean_x_hist[2];
  plant.clean_x_hist[2] = clean_x;

  /* Coupler switch with a linear settling ramp */
  int sel = obs_sel & (PLANT_ELEMENTS - 1);
  if (sel >= plant.elements) sel = 0;
  if (sel != plant.last_sel) {
    plant.settle_from = plant.last_sel;
    plant.settle_left = plant.switch_settle;
    plant.last_sel = sel;
  }

  const element_t *now = &plant.elem[sel];
  const element_t *before = &plant.elem[plant.settle_from];
  double tau = ((double)obs_skew - plant.skew_best) * plant.skew_step;
  cplx_t y = observed(now->out, before->out, tau, plant.settle_left);
  cplx_t clean_y = observed(now->clean_out, before->clean_out, tau, plant.settle_left);
  if (plant.settle_left > 0) plant.settle_left--;

  /* Receiver gain and offsets */
  double gain_db = 0.0;
  double clean_gain_db = 0.0;
  double offset[PLANT_RAILS];
  double clean_offset[PLANT_RAILS];
  memcpy(offset, plant.dc, sizeof(offset));
  memcpy(clean_offset, plant.dc, sizeof(clean_offset));
  for (int k = 0; k < plant.fault_count; k++) {
    const fault_t *f = &plant.faults[k];
    if (!fault_active(f)) continue;
    if (f->kind == FAULT_GAIN_STEP) gain_db += f->value;
    if (f->kind == FAULT_DC_JUMP) offset[f->index & (PLANT_RAILS - 1)] += f->value;
    if (!fault_in_twin(f)) continue;
    if (f->kind == FAULT_GAIN_STEP) clean_gain_db += f->value;
    if (f->kind == FAULT_DC_JUMP) clean_offset[f->index & (PLANT_RAILS - 1)] += f->value;
  }
  y = c_scale(y, pow(10.0, gain_db / 20.0));
  clean_y = c_scale(clean_y, pow(10.0, clean_gain_db / 20.0));

  /* ADCs, with the same noise in the twin */
  double noise[PLANT_RAILS];
  noise[0] = plant.ref_sigma * rng_gauss(&plant.rng);
  noise[1] = plant.ref_sigma * rng_gauss(&plant.rng);
  noise[2] = plant.obs_sigma * rng_gauss(&plant.rng);
  noise[3] = plant.obs_sigma * rng_gauss(&plant.rng);
  cplx_t xr = c_scale(plant.x_hist[1], plant.ref_gain * PLANT_FULL_SCALE);
  cplx_t yr = c_scale(y, PLANT_FULL_SCALE);
  cplx_t clean_xr = c_scale(plant.clean_x_hist[1], plant.ref_gain * PLANT_FULL_SCALE);
  cplx_t clean_yr = c_scale(clean_y, PLANT_FULL_SCALE);
  *ref_i = adc_word(xr.re + offset[0] + noise[0]);
  *ref_q = adc_word(xr.im + offset[1] + noise[1]);
  *obs_i = adc_word(yr.re + offset[2] + noise[2]);
  *obs_q = adc_word(yr.im + offset[3] + noise[3]);
  plant.words[0] = *ref_i;
  plant.words[1] = *ref_q;
  plant.words[2] = *obs_i;
  plant.words[3] = *obs_q;
  plant.clean_words[0] = adc_word(clean_xr.re + clean_offset[0] + noise[0]);
  plant.clean_words[1] = adc_word(clean_xr.im + clean_offset[1] + noise[1]);
  plant.clean_words[2] = adc_word(clean_yr.re + clean_offset[2] + noise[2]);
  plant.clean_words[3] = adc_word(clean_yr.im + clean_offset[3] + noise[3]);

  plant.cycle++;
}

/* ---------------------------------------------------------------------------
 * Fault-free twin
 * --------------------------------------------------------------------------- */
/* A fault that is left out of the twin's words for its first twin_length
 * cycles only, so that a lasting step becomes part of the twin afterwards */
int nsd_plant_fault_twin(const char *kind, int index, long long start, long long length,
                         double value, long long twin_length) {
  if (nsd_plant_fault(kind, index, start, length, value) != 0) return -1;
  plant.faults[plant.fault_count - 1].twin_end = start + twin_length;
  return 0;
}

/* ADC words of the last step, with and without the faults left out of the
 * twin */
void nsd_plant_twin_words(int *ref_i, int *ref_q, int *obs_i, int *obs_q, int *twin_ref_i,
                          int *twin_ref_q, int *twin_obs_i, int *twin_obs_q) {
  *ref_i = plant.words[0];
  *ref_q = plant.words[1];
  *obs_i = plant.words[2];
  *obs_q = plant.words[3];
  *twin_ref_i = plant.clean_words[0];
  *twin_ref_q = plant.clean_words[1];
  *twin_obs_i = plant.clean_words[2];
  *twin_obs_q = plant.clean_words[3];
}

/* Drops the faults that start at or after plant cycle start */
void nsd_plant_cancel_from(long long start) {
  int kept = 0;
  for (int k = 0; k < plant.fault_count; k++)
    if (plant.faults[k].start < start) plant.faults[kept++] = plant.faults[k];
  plant.fault_count = kept;
}
