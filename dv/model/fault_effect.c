/* =============================================================================
 * fault_effect.c
 * Effect of each fault kind on one window's r3
 * ============================================================================= */

/* The model sources are compiled into this program so that the plant and the
 * observation model can be saved just before the measured window and
 * restored for every trial. */
#include "nsd_plant.c"
#include "nsd_model_obs.c"
#define element_t loop_element_t
#include "nsd_model_loop.c"
#undef element_t

#include <getopt.h>

/* ---------------------------------------------------------------------------
 * Settings
 * --------------------------------------------------------------------------- */
#define WINDOWS_CLEAN  12   /* clean windows per seed for the noise */
#define FAULT_WINDOW   10   /* window that carries the fault */
#define REF_WINDOWS    8    /* clean windows before it that seed the reference */
#define MAX_SIZES      12
#define MAX_SEEDS      200
#define R3_PER_LSB     (1048576.0 / 512.0)
#define RESET_DET_TAU  0x0400
#define RESET_RESID    0x0080
#define REF_GAIN_LOG2  2
#define REF_LOG2       3

typedef struct {
  int       valid;
  int       tag;
  long long sums[9];
  int       verdict;
  int       accept;
  int       cause;
  int       mask;
  int       block_step;
  int64_t   first_fe;
  int       closed;
  int       gap_run;     /* longest run of low pairs */
  int       dc_need;     /* smallest dc_limit that passes */
  double    crest;       /* lowest segment peak-to-mean, in crest_min units */
  int       level_dev;   /* largest block level step, 1/64 octave */
} window_t;

/* Short-fault statistics of the open window, from the Qualifier
 * Specification, section 9 */
#define GAP_FLOOR 64
#define SEGMENTS_N 8

typedef struct {
  int       count;
  int       run;
  int       run_max;
  long long rail[4];
  long long rail_seg[4][SEGMENTS_N];
  long long seg_x[SEGMENTS_N];
  long long peak_seg[SEGMENTS_N];
  long long block_x;
  int       block_pairs;
  int       last_lg;
  int       have_lg;
  int       level_max;
} short_stats_t;

typedef struct {
  int       release;
  int64_t   cycle;
  window_t  win[256];
  int       fe_count[256];
  int       fe_x[2][2048][2];
  short_stats_t stats;
} run_t;

static run_t run;
static int   log2n = 10;
static int   pairs_n;

/* ---------------------------------------------------------------------------
 * Short-fault statistics
 * --------------------------------------------------------------------------- */
/* Smallest limit v with abs(sum) <= floor(v * K * 2^floor(l / 2) / 128) */
static int dc_need(long long sum, int l) {
  long long scale = (l & 1 ? 181LL : 128LL) << (l / 2);
  long long mag = sum < 0 ? -sum : sum;
  return (int)((mag * 128 + scale - 1) / scale);
}

static void block_close(short_stats_t *st) {
  if (st->block_x >= (long long)GAP_FLOOR * st->block_pairs) {
    int now = lg(st->block_x);
    if (st->have_lg) {
      int dev = abs(now - st->last_lg);
      if (dev > st->level_max) st->level_max = dev;
    }
    st->last_lg = now;
    st->have_lg = 1;
  }
  st->block_x = 0;
  st->block_pairs = 0;
}

static void stats_pair(short_stats_t *st, int first, int clip, const int word[4], int x_pow) {
  if (first) memset(st, 0, sizeof(*st));
  int seg = st->count >> (log2n - 3);
  int low = !clip && x_pow < GAP_FLOOR;

  st->run = low ? st->run + 1 : 0;
  if (st->run > st->run_max) st->run_max = st->run;
  if (!clip) {
    for (int r = 0; r < 4; r++) {
      st->rail[r] += word[r];
      st->rail_seg[r][seg] += word[r];
    }
    st->seg_x[seg] += x_pow;
    if (x_pow > st->peak_seg[seg]) st->peak_seg[seg] = x_pow;
    st->block_x += x_pow;
  }
  st->block_pairs++;
  st->count++;
  if (st->block_pairs == 64) block_close(st);
}

static void stats_close(const short_stats_t *st, window_t *w) {
  int need = 0;
  for (int r = 0; r < 4; r++) {
    int v = dc_need(st->rail[r], log2n);
    if (v > need) need = v;
    for (int seg = 0; seg < SEGMENTS_N; seg++) {
      v = dc_need(st->rail_seg[r][seg], log2n - 3);
      if (v > need) need = v;
    }
  }
  double crest = INFINITY;
  for (int seg = 0; seg < SEGMENTS_N; seg++)
    if (st->seg_x[seg] > 0) {
      double ratio = (double)st->peak_seg[seg] * (double)(1LL << log2n) / (double)st->seg_x[seg];
      if (ratio < crest) crest = ratio;
    }
  w->closed = 1;
  w->gap_run = st->run_max;
  w->dc_need = need;
  w->crest = crest;
  w->level_dev = st->level_max;
}

/* ---------------------------------------------------------------------------
 * One clock of plant and model
 * --------------------------------------------------------------------------- */
static void run_step(void) {
  int ri, rq, oi, oq;
  int tag, pair, first, last, clip, rail, abort_flag, abort_cause, x_re, x_im, y_re, y_im, xp, yp;
  long long s[9];

  nsd_plant_step(0, 32, &ri, &rq, &oi, &oq);
  nsd_obs_look(1);
  nsd_obs_step(1, 1, ri, rq, oi, oq, 1, 1, 0, 0, 0, run.release);
  run.release = 0;

  if (nsd_obs_fe(&pair, &first, &last, &clip, &rail, &abort_flag, &abort_cause, &tag, &x_re, &x_im,
                 &y_re, &y_im, &xp, &yp) && pair) {
    int seq = tag_seq(tag);
    int word[4] = {x_re, x_im, y_re, y_im};
    if (first) {
      memset(&run.win[seq], 0, sizeof(run.win[seq]));
      run.win[seq].first_fe = run.cycle;
      run.fe_count[seq] = 0;
    }
    stats_pair(&run.stats, first, clip, word, xp);
    if (last) stats_close(&run.stats, &run.win[seq]);
    if (seq == FAULT_WINDOW && run.fe_count[seq] < 2048) {
      int j = run.fe_count[seq];
      run.fe_x[0][j][0] = x_re;
      run.fe_x[0][j][1] = x_im;
      run.fe_x[1][j][0] = clip ? 0x7FFF : y_re;
      run.fe_x[1][j][1] = y_im;
    }
    run.fe_count[seq]++;
  }

  if (nsd_obs_snap(&tag, &s[0], &s[1], &s[2], &s[3], &s[4], &s[5], &s[6], &s[7], &s[8])) {
    window_t *w = &run.win[tag_seq(tag)];
    if (!w->valid) {
      w->valid = 1;
      w->tag = tag;
      memcpy(w->sums, s, sizeof(s));
      run.release = 1;
    }
  }

  int accept, cause, mask;
  if (nsd_obs_verdict(&accept, &cause, &mask, &tag)) {
    window_t *w = &run.win[tag_seq(tag)];
    w->verdict = 1;
    w->accept = accept;
    w->cause = cause;
    w->mask = mask;
    w->block_step = nsd_obs_block_step();
  }
  run.cycle++;
}

/* ---------------------------------------------------------------------------
 * Solve of one window: r3 with every test off, and the present tests' status
 * --------------------------------------------------------------------------- */
typedef struct {
  double r3[2];
  int    resid;
  int    status;
} solve_t;

static solve_t solve_window(const window_t *w, int ref_limit) {
  solve_t out;
  fit_t   fit;
  const long long *s = w->sums;
  int p = tag_phi_shift(w->tag);

  fit_window(s[0], s[1], s[2], s[3], s[4], s[5], s[6], s[7], s[8], p, 0, 0, &fit);
  out.r3[0] = fit.singular || fit.range ? NAN : fit.r3_re / R3_PER_LSB;
  out.r3[1] = fit.singular || fit.range ? NAN : fit.r3_im / R3_PER_LSB;

  fit_window(s[0], s[1], s[2], s[3], s[4], s[5], s[6], s[7], s[8], p, RESET_DET_TAU, RESET_RESID,
             &fit);
  out.resid = fit.resid;
  out.status = window_status(&fit, w->block_step, ref_limit > 0, ref_limit);
  return out;
}

/* ---------------------------------------------------------------------------
 * Checkpoint of plant, model and run
 * --------------------------------------------------------------------------- */
typedef struct {
  plant_t        plant;
  __typeof__(m)  obs;
  run_t          run;
} checkpoint_t;

static checkpoint_t saved;

static void save_state(void) {
  saved.plant = plant;
  memcpy(&saved.obs, &m, sizeof(m));
  saved.run = run;
}

static void restore_state(void) {
  plant = saved.plant;
  memcpy(&m, &saved.obs, sizeof(m));
  run = saved.run;
}

/* ---------------------------------------------------------------------------
 * Fault kinds
 * --------------------------------------------------------------------------- */
typedef struct {
  int64_t adc;   /* plant cycle of pair 0 for receiver and ADC faults */
  int64_t x;     /* plant cycle of pair 0 for faults on x */
  int     where; /* drawn pair for faults at a random position */
  int     sign;
} place_t;

typedef void (*apply_fn)(const place_t *at, int length, double size);

typedef struct {
  const char *name;
  const char *unit;
  const char *text;
  apply_fn    apply;
  int         length;   /* fixed length in pairs, 0 when the size is the length */
  double      sizes[MAX_SIZES];
  int         size_count;
} kind_t;

static double db_gain(double db) { return pow(10.0, db / 20.0); }

static void fault_or_die(const char *kind, int index, long long start, long long length, double value) {
  if (nsd_plant_fault(kind, index, start, length, value) != 0) {
    fprintf(stderr, "fault_effect: plant refused fault %s\n", kind);
    exit(1);
  }
}

/* receiver step over the last pairs of the window */
static void rx_last(const place_t *at, int length, double size) {
  fault_or_die("gain_step", 0, at->adc + pairs_n - length, length, at->sign * size);
}

/* receiver step that starts and ends inside the window */
static void rx_mid(const place_t *at, int length, double size) {
  fault_or_die("gain_step", 0, at->adc + at->where, length, at->sign * size);
}

/* dip of the receiver gain at a drawn pair */
static void rx_dip(const place_t *at, int length, double size) {
  fault_or_die("gain_step", 0, at->adc + at->where, length, -size);
}

static void x_raise_pairs(const place_t *at, int length, double size) {
  (void)length;
  fault_or_die("x_gain", 0, at->x + at->where, (long long)size, 3.0);
}

static void rail_both_pairs(const place_t *at, int length, double size) {
  (void)length;
  fault_or_die("dc_jump", 0, at->adc + at->where, (long long)size, 1000.0);
  fault_or_die("dc_jump", 2, at->adc + at->where, (long long)size, 1000.0);
}

static void rx_raise_pairs(const place_t *at, int length, double size) {
  (void)length;
  fault_or_die("gain_step", 0, at->adc + at->where, (long long)size, 12.0);
}

static void rail_obs_pairs(const place_t *at, int length, double size) {
  (void)length;
  fault_or_die("dc_jump", 2, at->adc + at->where, (long long)size, 1000.0);
}

static void gap_pairs(const place_t *at, int length, double size) {
  (void)length;
  fault_or_die("gap", 0, at->x + at->where, (long long)size, 0.0);
}

static void idle_pairs(const place_t *at, int length, double size) {
  (void)length;
  fault_or_die("idle", 0, at->x + at->where, (long long)size, 0.1);
}

static void idle_window(const place_t *at, int length, double size) {
  (void)length;
  fault_or_die("idle", 0, at->x + 25, pairs_n - 25, db_gain(-size));
}

static void tone_window_rms(const place_t *at, int length, double size) {
  (void)length;
  fault_or_die("const_env", 0, at->x + pairs_n - (long long)size, (long long)size, 0.25);
}

static void tone_weak(const place_t *at, int length, double size) {
  (void)length;
  fault_or_die("const_env", 0, at->x + pairs_n - (long long)size, (long long)size, 0.088);
}

static void x_raise_db(const place_t *at, int length, double size) {
  fault_or_die("x_gain", 0, at->x + at->where, length, db_gain(size));
}

static void dc_ref(const place_t *at, int length, double size) {
  fault_or_die("dc_jump", 0, at->adc + at->where, length, at->sign * size);
}

static void dc_obs(const place_t *at, int length, double size) {
  fault_or_die("dc_jump", 2, at->adc + at->where, length, at->sign * size);
}

static void dc_ref_offset(const place_t *at, int length, double size) {
  (void)length;
  fault_or_die("dc_jump", 0, at->adc, -1, at->sign * size);
}

static void dc_obs_offset(const place_t *at, int length, double size) {
  (void)length;
  fault_or_die("dc_jump", 2, at->adc, -1, at->sign * size);
}

#define DB_STEPS   {0.1, 0.2, 0.3, 0.5, 1, 2, 3, 6, 10, 20}, 10
#define PAIR_STEPS {1, 2, 4, 8, 16, 32, 64, 128}, 8
#define GAP_STEPS  {2, 4, 8, 16, 24, 32, 48, 64, 128, 300}, 10
#define DC_STEPS   {1, 2, 4, 8, 16, 24, 32, 48, 64, 100}, 10

static const kind_t kinds[] = {
  {"rx_last_1",     "dB",     "receiver step over the last pair (ending at the close or lasting)", rx_last, 1, DB_STEPS},
  {"rx_last_20",    "dB",     "receiver step over the last 20 pairs",     rx_last, 20,   DB_STEPS},
  {"rx_last_100",   "dB",     "receiver step over the last 100 pairs",    rx_last, 100,  DB_STEPS},
  {"rx_last_512",   "dB",     "receiver step from mid-window to the close", rx_last, 512, DB_STEPS},
  {"rx_last_1000",  "dB",     "receiver step over the last 1,000 pairs",  rx_last, 1000, DB_STEPS},
  {"rx_mid_10",     "dB",     "receiver step of 10 pairs inside the window", rx_mid, 10, DB_STEPS},
  {"rx_mid_64",     "dB",     "receiver step of 64 pairs inside the window", rx_mid, 64, DB_STEPS},
  {"rx_mid_256",    "dB",     "receiver step of 256 pairs inside the window", rx_mid, 256, DB_STEPS},
  {"rx_dip_10",     "dB",     "receiver dip of 10 pairs inside the window", rx_dip, 10, {1, 2, 3, 6}, 4},
  {"clip_both_x3",  "pairs",  "x raised 3 times, both ADCs clip on peaks", x_raise_pairs, 0, PAIR_STEPS},
  {"clip_both_rail","pairs",  "1,000-count offset on reference and observation I", rail_both_pairs, 0, PAIR_STEPS},
  {"clip_one_rx12", "pairs",  "receiver gain raised 12 dB, observation ADC clips on peaks", rx_raise_pairs, 0, PAIR_STEPS},
  {"clip_one_rail", "pairs",  "1,000-count offset on observation I", rail_obs_pairs, 0, PAIR_STEPS},
  {"x_gap",         "pairs",  "x = 0 with tx_en high",                     gap_pairs, 0, GAP_STEPS},
  {"idle_run",      "pairs",  "x scaled by 0.1",                           idle_pairs, 0, GAP_STEPS},
  {"idle_window",   "dB",     "x lowered from pair 25 to the close",       idle_window, 0,
   {1, 2, 3, 6, 10, 14, 20, 34}, 8},
  {"const_env",     "pairs",  "tone of amplitude 0.25 (the stimulus rms) over the last pairs", tone_window_rms, 0,
   {8, 16, 32, 64, 128, 256, 384, 512, 1000}, 9},
  {"tone_weak",     "pairs",  "tone of amplitude 0.088 over the last pairs", tone_weak, 0,
   {8, 16, 32, 64, 128, 256, 384, 512, 1000}, 9},
  {"x_raise_16",    "dB",     "x raised over 16 pairs",                    x_raise_db, 16,
   {0.5, 1, 2, 3, 4, 6, 8, 9.54, 12}, 9},
  {"x_raise_64",    "dB",     "x raised over 64 pairs",                    x_raise_db, 64,
   {0.25, 0.5, 1, 2, 3, 4, 6, 9.54}, 8},
  {"dc_jump_ref_64",  "counts", "offset step on reference I for 64 pairs",   dc_ref, 64,  DC_STEPS},
  {"dc_jump_obs_64",  "counts", "offset step on observation I for 64 pairs", dc_obs, 64,  DC_STEPS},
  {"dc_jump_ref_256", "counts", "offset step on reference I for 256 pairs",  dc_ref, 256, DC_STEPS},
  {"dc_jump_obs_256", "counts", "offset step on observation I for 256 pairs", dc_obs, 256, DC_STEPS},
  {"dc_offset_ref", "counts", "lasting offset on reference I from pair 0", dc_ref_offset, 0, DC_STEPS},
  {"dc_offset_obs", "counts", "lasting offset on observation I from pair 0", dc_obs_offset, 0, DC_STEPS},
};

#define KINDS ((int)(sizeof(kinds) / sizeof(kinds[0])))

/* Longest fault of a kind, for the drawn position */
static int kind_span(const kind_t *k) {
  if (k->length > 0) return k->length;
  double longest = 0.0;
  for (int n = 0; n < k->size_count; n++)
    if (k->sizes[n] > longest) longest = k->sizes[n];
  return (int)longest;
}

/* ---------------------------------------------------------------------------
 * Configuration at the register reset values
 * --------------------------------------------------------------------------- */
#define START_CODE  128
#define IDENT_DELTA 8

static void configure_model(void) {
  nsd_obs_init(1, 10);
  nsd_obs_cfg_frontend(1, 12, 2, 0, 16, 16, 64, log2n);
  nsd_obs_cfg_qualifier(256, 0x20000, 0x10, 0x80, 0x0100, 11, 1, 16, 32, 64);
  nsd_obs_cfg_block(8);
  nsd_obs_cfg_hold(0);
}

static void restart(const char *stim, int seed, int code_i, int code_q) {
  if (nsd_plant_init(stim, 1, 1000 + seed) != 0) exit(1);
  nsd_plant_dac(0, code_i, code_q, 1);
  configure_model();
  memset(&run, 0, sizeof(run));
}

/* ---------------------------------------------------------------------------
 * Short-fault limits, widened with L as the Qualifier Specification states
 * --------------------------------------------------------------------------- */
typedef struct {
  int gap_run;
  int dc_limit;
  int crest_min;
  int level_tol;
} limits_t;

static limits_t limits;

enum { TEST_GAP_RUN, TEST_DC, TEST_CREST, TEST_LEVEL, TESTS };

static const char *const test_names[TESTS] = {"gap run", "DC", "crest", "block level"};

static int test_fails(int test, const window_t *w) {
  int above = log2n > 10 ? log2n - 10 : 0;
  switch (test) {
    case TEST_GAP_RUN: return limits.gap_run && w->gap_run >= (limits.gap_run << (above / 2));
    case TEST_DC: return limits.dc_limit && w->dc_need > limits.dc_limit;
    case TEST_CREST: return limits.crest_min && log2n >= 10 && limits.crest_min > w->crest;
    default: return limits.level_tol && w->level_dev > limits.level_tol + limits.level_tol * above / 16;
  }
}

static int new_tests_fail(const window_t *w) {
  int mask = 0;
  for (int test = 0; test < TESTS; test++)
    if (test_fails(test, w)) mask |= 1 << test;
  return mask;
}

/* ---------------------------------------------------------------------------
 * Clean windows: distribution of each statistic and refusals at the limits
 * --------------------------------------------------------------------------- */
static int compare_double(const void *a, const void *b) {
  double x = *(const double *)a, y = *(const double *)b;
  return (x > y) - (x < y);
}

static double quantile(double *values, int count, double q) {
  qsort(values, (size_t)count, sizeof(double), compare_double);
  int index = (int)floor(q * (count - 1) + 0.5);
  return values[index < 0 ? 0 : (index >= count ? count - 1 : index)];
}

static void measure_clean(const char *stim, int seeds, int windows, FILE *out) {
  int total = seeds * windows;
  double *value[TESTS];
  int refused[TESTS] = {0};
  int refused_any = 0, accepted_before = 0, count = 0;

  for (int test = 0; test < TESTS; test++) value[test] = calloc((size_t)total, sizeof(double));
  for (int seed = 0; seed < seeds; seed++) {
    int done = 0;
    int next = 1;
    restart(stim, seed, START_CODE, START_CODE);
    int code_i = (int)floor(nsd_plant_get(0, "lsq_opt_i") + 0.5);
    int code_q = (int)floor(nsd_plant_get(0, "lsq_opt_q") + 0.5);
    nsd_plant_dac(0, code_i, code_q, 1);

    /* counts from window 1 */
    while (done < windows) {
      run_step();
      window_t *w = &run.win[next & 255];
      if (w->closed && w->verdict) {
        int mask = new_tests_fail(w);
        value[TEST_GAP_RUN][count] = w->gap_run;
        value[TEST_DC][count] = w->dc_need;
        value[TEST_CREST][count] = w->crest;
        value[TEST_LEVEL][count] = w->level_dev;
        for (int test = 0; test < TESTS; test++) refused[test] += (mask >> test) & 1;
        refused_any += mask != 0;
        accepted_before += w->accept;
        count++;
        done++;
        w->closed = 0;
        next++;
      }
      if (run.cycle > (int64_t)(windows + 8) * (pairs_n + 64) * 2) {
        fprintf(stderr, "fault_effect: clean windows stopped at %d\n", done);
        exit(1);
      }
    }
  }

  fprintf(out, "# Generated by dv/model/fault_effect.c: %d clean windows, N = %d, %.1f dBFS rms, %d seeds\n",
          count, pairs_n, 20.0 * log10(plant.x_rms), seeds);
  fprintf(out, "# short-fault limits: gap_run %d, dc_limit %d, crest_min %d, level_tol %d\n", limits.gap_run,
          limits.dc_limit, limits.crest_min, limits.level_tol);
  fprintf(out, "# accepted by the tests of this release: %d\n", accepted_before);
  fprintf(out, "test\trefused\tmedian\tq99.5\tq99.95\tworst\n");
  for (int test = 0; test < TESTS; test++) {
    int low = test == TEST_CREST;
    double median = quantile(value[test], count, 0.5);
    double q1 = quantile(value[test], count, low ? 0.005 : 0.995);
    double q2 = quantile(value[test], count, low ? 0.0005 : 0.9995);
    double worst = quantile(value[test], count, low ? 0.0 : 1.0);
    fprintf(out, "%s\t%d/%d\t%.2f\t%.2f\t%.2f\t%.2f\n", test_names[test], refused[test], count,
            median, q1, q2, worst);
  }
  fprintf(out, "any new test\t%d/%d\n", refused_any, count);
  for (int test = 0; test < TESTS; test++) free(value[test]);
}

/* ---------------------------------------------------------------------------
 * Results
 * --------------------------------------------------------------------------- */
/* Codes of the measured window: at the optimum, at the start code, and at the
 * first identification point from the start code (start + delta on I) */
enum { POINT_OPT, POINT_START, POINT_IDENT, POINTS };

static const char *const point_names[POINTS] = {"optimum", "start code", "identification point"};

typedef struct {
  double effect[MAX_SEEDS];
  int    cause[MAX_SEEDS];
  int    status[MAX_SEEDS];
  int    status_unseeded[MAX_SEEDS];
  double statistic[MAX_SEEDS][TESTS];
  int    new_mask[MAX_SEEDS];
} cell_t;

static cell_t cells[POINTS][32][MAX_SIZES];
static double point_noise[POINTS];

static uint64_t draw_state;

static unsigned draw(unsigned span) {
  draw_state ^= draw_state >> 12;
  draw_state ^= draw_state << 25;
  draw_state ^= draw_state >> 27;
  return (unsigned)(((draw_state * 0x2545F4914F6CDD1DULL) >> 32) % span);
}

static int point_kind(int point, const kind_t *kind) {
  return point != POINT_IDENT || !strcmp(kind->name, "rx_dip_10");
}

static int size_used(const kind_t *kind, double size) {
  return strcmp(kind->unit, "pairs") != 0 || size <= pairs_n - 64;
}

/* ---------------------------------------------------------------------------
 * One code point over every seed
 * --------------------------------------------------------------------------- */
static void measure_point(const char *stim, int point, int seeds, FILE *raw) {
  static int     calibrated = 0;
  static int64_t lead_adc = 0, lead_x = 0;
  double noise_sum = 0.0;
  int    noise_count = 0;

  for (int seed = 0; seed < seeds; seed++) {
    int code_i = START_CODE, code_q = START_CODE;
    if (nsd_plant_init(stim, 1, 1000 + seed) != 0) exit(1);
    if (point == POINT_OPT) {
      code_i = (int)floor(nsd_plant_get(0, "lsq_opt_i") + 0.5);
      code_q = (int)floor(nsd_plant_get(0, "lsq_opt_q") + 0.5);
    } else if (point == POINT_IDENT) {
      code_i += IDENT_DELTA;
    }

    /* Clean windows */
    restart(stim, seed, code_i, code_q);
    while (!(run.win[WINDOWS_CLEAN - 1].valid && run.win[WINDOWS_CLEAN - 1].verdict)) {
      run_step();
      if (run.cycle > (int64_t)(WINDOWS_CLEAN + 4) * pairs_n) {
        fprintf(stderr, "fault_effect: clean windows did not close\n");
        exit(1);
      }
    }

    /* Noise from consecutive clean windows, and the poor-fit reference */
    solve_t clean[WINDOWS_CLEAN];
    for (int w = 1; w < WINDOWS_CLEAN; w++) clean[w] = solve_window(&run.win[w], 0);
    for (int w = 2; w < WINDOWS_CLEAN; w++)
      for (int axis = 0; axis < 2; axis++) {
        double d = clean[w].r3[axis] - clean[w - 1].r3[axis];
        noise_sum += d * d;
        noise_count++;
      }
    long long ref_sum = 0;
    for (int w = FAULT_WINDOW - REF_WINDOWS; w < FAULT_WINDOW; w++) ref_sum += clean[w].resid;
    int ref_limit = (int)((ref_sum >> REF_LOG2) << REF_GAIN_LOG2);
    window_t twin = run.win[FAULT_WINDOW];
    int64_t first_fe = run.win[FAULT_WINDOW].first_fe;
    static int clean_fe[2][2048][2];
    memcpy(clean_fe, run.fe_x, sizeof(clean_fe));

    /* Checkpoint ahead of the measured window */
    int64_t check_cycle = first_fe - 200;
    restart(stim, seed, code_i, code_q);
    while (run.cycle < check_cycle) run_step();
    save_state();

    /* Pair alignment of receiver and x faults, found once with a probe */
    if (!calibrated) {
      for (int side = 0; side < 2; side++) {
        int64_t probe = first_fe + 300;
        restore_state();
        fault_or_die(side ? "gain_step" : "gap", 0, probe, 1, 20.0);
        while (!run.win[FAULT_WINDOW].valid) run_step();
        int hit = -1;
        for (int j = 0; j < pairs_n && hit < 0; j++)
          if (run.fe_x[side][j][0] != clean_fe[side][j][0] ||
              run.fe_x[side][j][1] != clean_fe[side][j][1])
            hit = j;
        if (hit < 0) {
          fprintf(stderr, "fault_effect: alignment probe changed no pair\n");
          exit(1);
        }
        if (side) lead_adc = probe - hit - first_fe;
        else lead_x = probe - hit - first_fe;
      }
      calibrated = 1;
    }
    if (first_fe + lead_x < check_cycle) {
      fprintf(stderr, "fault_effect: checkpoint after the window start\n");
      exit(1);
    }

    /* Faulty trials */
    for (int k = 0; k < KINDS; k++) {
      const kind_t *kind = &kinds[k];
      if (!point_kind(point, kind)) continue;
      draw_state = 0x9E3779B97F4A7C15ULL ^ ((uint64_t)(seed * 131 + k + 1) * 0xD1B54A32D192ED03ULL);
      place_t at;
      at.adc = first_fe + lead_adc;
      at.x = first_fe + lead_x;
      int span = kind_span(kind);
      int room = pairs_n - 128 - span;
      at.where = 64 + (room > 0 ? (int)draw((unsigned)room) : 0);
      at.sign = (seed & 1) ? -1 : 1;
      for (int n = 0; n < kind->size_count; n++) {
        double size = kind->sizes[n];
        if (!size_used(kind, size)) continue;
        restore_state();
        kind->apply(&at, kind->length, size);
        int64_t limit = run.cycle + 2 * pairs_n + 1000;
        while (!(run.win[FAULT_WINDOW].valid && run.win[FAULT_WINDOW].verdict)) {
          run_step();
          if (run.cycle > limit) {
            fprintf(stderr, "fault_effect: %s window did not close\n", kind->name);
            exit(1);
          }
        }
        solve_t faulty = solve_window(&run.win[FAULT_WINDOW], ref_limit);
        solve_t unseeded = solve_window(&run.win[FAULT_WINDOW], 0);
        solve_t clean_twin = solve_window(&twin, ref_limit);
        double de = faulty.r3[0] - clean_twin.r3[0];
        double dq = faulty.r3[1] - clean_twin.r3[1];
        double effect = isnan(de) || isnan(dq) ? INFINITY : sqrt(de * de + dq * dq);
        const window_t *w = &run.win[FAULT_WINDOW];
        cell_t *cell = &cells[point][k][n];
        cell->effect[seed] = effect;
        cell->cause[seed] = w->accept ? 0 : w->cause;
        cell->status[seed] = faulty.status;
        cell->status_unseeded[seed] = unseeded.status;
        cell->statistic[seed][TEST_GAP_RUN] = w->gap_run;
        cell->statistic[seed][TEST_DC] = w->dc_need;
        cell->statistic[seed][TEST_CREST] = w->crest;
        cell->statistic[seed][TEST_LEVEL] = w->level_dev;
        cell->new_mask[seed] = w->closed ? new_tests_fail(w) : 0;
        if (raw)
          fprintf(raw, "%s\t%s\t%g\t%d\t%.4f\t%d\t%d\n", point_names[point], kind->name, size,
                  seed, effect, cell->cause[seed], faulty.status);
      }
    }
  }
  point_noise[point] = sqrt(noise_sum / (2.0 * noise_count));
  fprintf(stderr, "fault_effect: %s done\n", point_names[point]);
}

/* ---------------------------------------------------------------------------
 * Tables
 * --------------------------------------------------------------------------- */
typedef struct {
  double mean;
  double sd;
  double top;
  int    refused;
  int    refused_unseeded;
  int    refused_new;
  int    refused_all;
  double median[TESTS];
  char   causes[160];
} summary_t;

static summary_t summarize(int point, int k, int n, int seeds) {
  const cell_t *cell = &cells[point][k][n];
  summary_t out;
  double sum = 0.0, sq = 0.0;
  int cause_hist[32] = {0};
  int status_hist[8] = {0};

  memset(&out, 0, sizeof(out));
  for (int seed = 0; seed < seeds; seed++) {
    double ratio = cell->effect[seed] / point_noise[point];
    sum += ratio;
    sq += ratio * ratio;
    if (ratio > out.top) out.top = ratio;
    out.refused += cell->cause[seed] != 0 || cell->status[seed] != NSD_RES_OK;
    out.refused_unseeded += cell->cause[seed] != 0 || cell->status_unseeded[seed] != NSD_RES_OK;
    out.refused_new += cell->new_mask[seed] != 0;
    out.refused_all += cell->new_mask[seed] != 0 || cell->cause[seed] != 0 ||
                       cell->status[seed] != NSD_RES_OK;
    if (cell->cause[seed]) cause_hist[cell->cause[seed] & 31]++;
    else if (cell->status[seed]) status_hist[cell->status[seed] & 7]++;
  }
  out.mean = sum / seeds;
  for (int test = 0; test < TESTS; test++) {
    double values[MAX_SEEDS];
    for (int seed = 0; seed < seeds; seed++) values[seed] = cell->statistic[seed][test];
    out.median[test] = quantile(values, seeds, 0.5);
  }
  out.sd = sqrt(fmax(0.0, sq / seeds - out.mean * out.mean) * seeds / (seeds - 1));
  for (int c = 0; c < 32; c++)
    if (cause_hist[c])
      snprintf(out.causes + strlen(out.causes), sizeof(out.causes) - strlen(out.causes),
               "%scause %d: %d", out.causes[0] ? ", " : "", c, cause_hist[c]);
  for (int c = 0; c < 8; c++)
    if (status_hist[c])
      snprintf(out.causes + strlen(out.causes), sizeof(out.causes) - strlen(out.causes),
               "%sstatus %d: %d", out.causes[0] ? ", " : "", c, status_hist[c]);
  if (!out.causes[0]) strcpy(out.causes, "none");
  return out;
}

static void print_tables(FILE *out, int seeds) {
  fprintf(out, "# Generated by dv/model/fault_effect.c from the plant, the observation model and\n"
               "# the solver model at the register reset values, N = %d, -12 dBFS rms,\n"
               "# 35 dB observation SNR, %d seeds. Effects are |r3 - twin r3| in units of one\n"
               "# window's r3 noise per axis. Refusals are by the qualifier and solver tests of\n"
               "# this release (cause value of the qualifier, or solver status), with the\n"
               "# solver's poor-fit reference seeded from eight clean windows.\n", pairs_n, seeds);
  fprintf(out, "# short-fault limits for the refused-new column: gap_run %d, dc_limit %d, crest_min %d,"
               " level_tol %d\n", limits.gap_run, limits.dc_limit, limits.crest_min, limits.level_tol);
  for (int point = 0; point < POINTS; point++)
    fprintf(out, "# noise at the %s: %.3f LSB-equivalent per axis\n", point_names[point],
            point_noise[point]);

  fprintf(out, "\n# smallest size whose mean effect is at least one half at either point\n");
  fprintf(out, "kind\tunit\tsizes tried\tsmallest size\n");
  for (int k = 0; k < KINDS; k++) {
    const kind_t *kind = &kinds[k];
    char tried[160] = "";
    char smallest[32] = "none";
    for (int n = 0; n < kind->size_count; n++) {
      if (!size_used(kind, kind->sizes[n])) continue;
      snprintf(tried + strlen(tried), sizeof(tried) - strlen(tried), "%s%g", tried[0] ? " " : "",
               kind->sizes[n]);
      double worst = 0.0;
      for (int point = 0; point < POINT_IDENT; point++)
        worst = fmax(worst, summarize(point, k, n, seeds).mean);
      if (worst >= 0.5 && !strcmp(smallest, "none")) snprintf(smallest, sizeof(smallest), "%g", kind->sizes[n]);
    }
    fprintf(out, "%s\t%s\t%s\t%s\n", kind->name, kind->unit, tried, smallest);
  }

  fprintf(out, "\n# effect per size\n");
  fprintf(out, "point\tkind\tunit\tsize\tmean\tsd\tmax\trefused\trefused unseeded\toutcomes"
               "\tmedian gap run\tmedian DC\tmedian crest\tmedian level\trefused new\trefused all\n");
  for (int point = 0; point < POINTS; point++)
    for (int k = 0; k < KINDS; k++) {
      const kind_t *kind = &kinds[k];
      if (!point_kind(point, kind)) continue;
      for (int n = 0; n < kind->size_count; n++) {
        if (!size_used(kind, kind->sizes[n])) continue;
        summary_t s = summarize(point, k, n, seeds);
        fprintf(out, "%s\t%s\t%s\t%g\t%.3f\t%.3f\t%.3f\t%d/%d\t%d/%d\t%s\t%.0f\t%.0f\t%.2f\t%.0f\t%d/%d\t%d/%d\n",
                point_names[point], kind->name, kind->unit, kind->sizes[n], s.mean, s.sd, s.top,
                s.refused, seeds, s.refused_unseeded, seeds, s.causes, s.median[TEST_GAP_RUN],
                s.median[TEST_DC], s.median[TEST_CREST], s.median[TEST_LEVEL], s.refused_new, seeds,
                s.refused_all, seeds);
      }
    }
}

/* ---------------------------------------------------------------------------
 * Main
 * --------------------------------------------------------------------------- */
static void usage(void) {
  fprintf(stderr,
          "usage: fault_effect --stim FILE [--seeds N] [--limits GAP,DC,CREST,LEVEL] [--out FILE]\n"
          "                    [--raw FILE] [--clean WINDOWS --log2n L]\n");
  exit(2);
}

int main(int argc, char **argv) {
  const char *stim = NULL;
  const char *raw_path = NULL;
  const char *out_path = NULL;
  int seeds = 40;

  static struct option options[] = {
    {"stim", required_argument, 0, 's'}, {"seeds", required_argument, 0, 'n'},
    {"out", required_argument, 0, 'o'},  {"raw", required_argument, 0, 'r'},
    {"clean", required_argument, 0, 'c'}, {"log2n", required_argument, 0, 'l'},
    {"limits", required_argument, 0, 'm'}, {0, 0, 0, 0}};
  int clean_windows = 0;
  int opt;
  while ((opt = getopt_long(argc, argv, "", options, NULL)) != -1) {
    switch (opt) {
      case 's': stim = optarg; break;
      case 'n': seeds = atoi(optarg); break;
      case 'o': out_path = optarg; break;
      case 'r': raw_path = optarg; break;
      case 'c': clean_windows = atoi(optarg); break;
      case 'l': log2n = atoi(optarg); break;
      case 'm':
        if (sscanf(optarg, "%d,%d,%d,%d", &limits.gap_run, &limits.dc_limit, &limits.crest_min,
                   &limits.level_tol) != 4)
          usage();
        break;
      default: usage();
    }
  }
  if (!stim || seeds < 2 || seeds > MAX_SEEDS || log2n < 10 || log2n > 16) usage();
  if (!clean_windows && log2n > 11) usage();
  pairs_n = 1 << log2n;

  FILE *raw = raw_path ? fopen(raw_path, "w") : NULL;
  FILE *out = out_path ? fopen(out_path, "w") : stdout;
  if ((raw_path && !raw) || !out) {
    fprintf(stderr, "fault_effect: cannot write the output\n");
    return 1;
  }
  if (clean_windows) {
    measure_clean(stim, seeds, clean_windows, out);
    if (out != stdout) fclose(out);
    return 0;
  }
  if (raw) fprintf(raw, "point\tkind\tsize\tseed\teffect_lsb\tcause\tstatus\n");

  for (int point = 0; point < POINTS; point++) measure_point(stim, point, seeds, raw);
  print_tables(out, seeds);
  if (raw) fclose(raw);
  if (out != stdout) fclose(out);
  return 0;
}
