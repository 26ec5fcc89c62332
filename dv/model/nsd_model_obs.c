/* =============================================================================
 * nsd_model_obs.c
 * Front end, qualifier and correlation reference model
 * ============================================================================= */

#include "nsd_model_obs.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* ---------------------------------------------------------------------------
 * Sizes and timing
 * --------------------------------------------------------------------------- */
#define HISTORY        128
#define MAX_ELEMENTS   4
#define DELAY_LINE     64
#define SCHEDULE       64
#define RAILS          4
#define SEGMENTS       8
#define HIST_BINS      64
#define WAITING        8
#define LOG2N_MAX      16
#define ADC_MAX        511
#define ADC_MIN        (-512)
#define DC_FRAC        22
#define FE_LATENCY     5   /* ports to fe_bus */
#define S1_CYCLE       2   /* slot processed in the framer */
#define CLOSE_DECIDE   5   /* overrun decided with the release of t + D + 5 */
#define CLOSE_VERDICT  1   /* close report to the earliest verdict */
#define VERDICT_DELAY  8
#define LOOK_DELAY     7   /* look-ahead end to verdict */
#define BLOCK_LOG2MAX  6
#define STATUS_SLOTS   6   /* fe_status.phi_shift holds scale blocks up to slot t - 6 */
#define CORR_LINE      128 /* correlation delay line ring, at least D + 1 */
#define PHI_SHIFT_MAX  15
#define PHI_SHIFT_RESET 0
#define PHI_LOW_POWER  (1 << 18)
#define PHI_MARGIN_MAX 2

/* ---------------------------------------------------------------------------
 * Types
 * --------------------------------------------------------------------------- */
typedef struct {
  int dc_en, dc_shift, rail_margin, tx_delay, guard_on, guard_off, settle_cycles, win_log2;
  int pwr_min, pwr_max, papr_min, papr_max, clip_frac, hist_shift, occ_bin, occ_min, gain_tol,
      gap_floor, block_tol;
  int gap_run, dc_limit, crest_min, level_tol;
} cfg_t;

typedef struct {
  int valid;
  int raw[RAILS];
  int tx, win, elem, event, look;
} port_t;

typedef struct {
  int service, pair, first, last, clip, rail_hit, abort_flag, abort_cause, tag, phi_margin;
  int x_re, x_im, y_re, y_im, x_pow, y_pow;
} fe_entry_t;

/* One entry of the correlation engine's delay line */
typedef struct {
  int8_t  pair, first, last, clip;
  int16_t x_re, x_im, y_re, y_im;
} line_entry_t;

typedef struct {
  int valid, ok, halt, tag;
} tail_entry_t;

typedef struct {
  int pwr_x, pwr_y, peak_x, clip_rail[RAILS], clip_pair, occ_count, gain_dev_max, tag;
} stats_t;

typedef struct {
  int64_t a, b_re, b_im, c, c1_re, c1_im, c2_re, c2_im, py;
} sums_t;

/* Block test of one window, then its look-ahead block */
typedef struct {
  int     length;
  int     position;
  int64_t sum_x, sum_y;
  int     has_ratio;
  int     ratio;
  int     fail;
  int     skipped;
  int     dev;
  int     gap_floor, tol;
  int     level_tol, level_has, level_lg, level_fail;
  int     span_tol;
  int64_t group_x, group_y, prev_group_x, prev_group_y;
} block_test_t;

typedef struct {
  int     active;
  int     done;
  int     count;
  int64_t sum_x, sum_y;
} look_t;

typedef struct {
  int          tag;
  int          limit_mask;
  stats_t      stats;
  int          tail_seen;
  int          tail_mask;
  int64_t      due;
  int          overrun_known;
  int          overrun;
  int          phi_sat;
  int          phi_low;
  block_test_t block;
  look_t       look;
} closed_t;

typedef struct {
  int64_t cycle;
  int     tag;
  int     phi_sat;
  int     phi_low;
  sums_t  sums;
} pending_close_t;

typedef struct {
  int     valid;
  int64_t cycle;
  int     accept, block_step, cause, mask, tag;
  int     closed;
  int     block_dev;
  stats_t stats;
} verdict_event_t;

typedef struct {
  int     valid;
  int64_t cycle;
  int     overrun, phi_sat, phi_low, tag;
} close_event_t;

/* ---------------------------------------------------------------------------
 * State
 * --------------------------------------------------------------------------- */
static struct {
  int     elements;
  int     log2n_low;
  int64_t cycle;
  cfg_t   cfg;
  int     delay_prev;
  int     delay_now;
  int64_t last_win;
  int     look_next;
  port_t  port[HISTORY];

  /* front end */
  int64_t dc_est[RAILS];
  int     on_count;
  int     blank_count;
  int     open;
  int     count;
  int     open_tag;
  int     open_margin;
  int     open_guard;
  int     next_seq;
  int     tail_active;
  int     tail_left;
  int     tail_tag;
  int     scale_log2;
  int     scale_count;
  int64_t scale_sum;
  int     phi_store[MAX_ELEMENTS];
  int     phi_history[SCHEDULE][MAX_ELEMENTS];

  fe_entry_t   fe_sched[SCHEDULE];
  tail_entry_t tail_sched[SCHEDULE];

  /* qualifier */
  cfg_t    qcfg;
  int      q_index;
  int64_t  sum_x, sum_y;
  int      peak_x;
  int      clip_rail[RAILS];
  int      clip_pair;
  int      occ_count;
  int64_t  seg_x[SEGMENTS], seg_y[SEGMENTS];
  int      peak_seg[SEGMENTS];
  int64_t  dc_sum[RAILS];
  int64_t  dc_seg[RAILS][SEGMENTS];
  int      run_length;
  int      run_fail;
  block_test_t block;
  int      block_dev_now;
  int      hist[HIST_BINS];
  int      hist_pending;
  int64_t  hist_pending_cycle;
  int      hist_staged[HIST_BINS];
  int      hist_copy[HIST_BINS];
  int      tlm_hold;
  closed_t waiting[WAITING];
  int      waiting_count;
  verdict_event_t verdicts[WAITING * 2];
  int      verdict_next;
  int      verdict_owed;
  stats_t  stats_now;
  stats_t  stats_staged;
  int64_t  stats_cycle;
  int      stats_pending;

  /* correlation */
  line_entry_t    line[CORR_LINE];
  int             line_lasts;
  int             corr_tag;
  int             corr_margin;
  sums_t          acc;
  int             acc_phi_sat;
  int             acc_phi_big;
  pending_close_t closes[WAITING];
  int             close_count;
  close_event_t   close_now;
  close_event_t   close_next;
  int             snap_valid;
  int             snap_tag;
  sums_t          snap;

  /* outputs of the current cycle */
  int             out_dc[RAILS];
  int             out_open;
  int             out_tail_pending;
  int             out_next_seq;
  int             out_phi_store[MAX_ELEMENTS];
  int             out_fe_busy;
  int             out_qual_busy;
  int             out_corr_busy;
  int             out_snap_valid;
  int             out_snap_tag;
  sums_t          out_snap;
  fe_entry_t      out_fe;
  tail_entry_t    out_tail;
  verdict_event_t out_verdict;

  int errors;
} m;

static void model_error(const char *text) {
  if (m.errors < 20) fprintf(stderr, "nsd_model_obs: cycle %lld: %s\n", (long long)m.cycle, text);
  m.errors++;
}

int nsd_obs_errors(void) { return m.errors; }

/* ---------------------------------------------------------------------------
 * Helpers
 * --------------------------------------------------------------------------- */
static int tag_make(int seq, int elem, int log2n, int phi_shift) {
  return ((seq & 0xFF) << OBS_TAG_SEQ_LSB) | ((elem & 0x3) << OBS_TAG_ELEM_LSB) |
         ((log2n & 0x1F) << OBS_TAG_LOG2N_LSB) | ((phi_shift & 0xF) << OBS_TAG_PHI_SHIFT_LSB);
}

static int tag_log2n(int tag) { return (tag >> OBS_TAG_LOG2N_LSB) & 0x1F; }
static int tag_phi_shift(int tag) { return (tag >> OBS_TAG_PHI_SHIFT_LSB) & 0xF; }
static int tag_seq(int tag) { return (tag >> OBS_TAG_SEQ_LSB) & 0xFF; }

static int sign10(int value) {
  value &= 0x3FF;
  return value >= 512 ? value - 1024 : value;
}

static int clamp_int(int value, int low, int high) {
  return value < low ? low : (value > high ? high : value);
}

static int64_t floor_shift(int64_t value, int shift) {
  /* arithmetic right shift, which is floor division by 2^shift */
  return value >= 0 ? value >> shift : -((-value + ((int64_t)1 << shift) - 1) >> shift);
}

/* Mantissa table of the gain test: round(64 log2(1 + (2m + 1) / 128)) */
static int log2_table[64];

static void build_log2_table(void) {
  for (int mant = 0; mant < 64; mant++) {
    double value = 64.0 * log2(1.0 + (2.0 * mant + 1.0) / 128.0);
    log2_table[mant] = (int)(value + 0.5);
  }
}

static int lg(int64_t value) {
  if (value <= 0) return log2_table[0];
  int     exponent = 63 - __builtin_clzll((uint64_t)value);
  int64_t scaled = exponent <= 6 ? value << (6 - exponent) : value >> (exponent - 6);
  int     mant = (int)(scaled - 64);
  return 64 * exponent + log2_table[mant];
}

/* ---------------------------------------------------------------------------
 * Reset
 * --------------------------------------------------------------------------- */
static void clear_state(void) {
  memset(m.port, 0, sizeof(m.port));
  m.delay_prev = 0;
  m.delay_now = 0;
  m.last_win = -2 * HISTORY;
  memset(m.dc_est, 0, sizeof(m.dc_est));
  m.on_count = 0;
  m.blank_count = 0;
  m.open = 0;
  m.count = 0;
  m.open_tag = 0;
  m.open_margin = 0;
  m.open_guard = 0;
  m.next_seq = 0;
  m.tail_active = 0;
  m.tail_left = 0;
  m.tail_tag = 0;
  m.scale_count = 0;
  m.scale_sum = 0;
  for (int elem = 0; elem < MAX_ELEMENTS; elem++) {
    m.phi_store[elem] = PHI_SHIFT_RESET;
    for (int slot = 0; slot < SCHEDULE; slot++) m.phi_history[slot][elem] = PHI_SHIFT_RESET;
  }
  memset(m.fe_sched, 0, sizeof(m.fe_sched));
  memset(m.tail_sched, 0, sizeof(m.tail_sched));
  m.q_index = 0;
  m.hist_pending = 0;
  memset(m.hist_copy, 0, sizeof(m.hist_copy));
  m.waiting_count = 0;
  m.verdict_next = 0;
  m.verdict_owed = -1;
  memset(m.verdicts, 0, sizeof(m.verdicts));
  memset(&m.stats_now, 0, sizeof(m.stats_now));
  m.block_dev_now = 0;
  m.stats_pending = 0;
  memset(m.line, 0, sizeof(m.line));
  m.line_lasts = 0;
  m.corr_tag = 0;
  m.corr_margin = 0;
  m.close_count = 0;
  memset(&m.close_now, 0, sizeof(m.close_now));
  memset(&m.close_next, 0, sizeof(m.close_next));
  m.snap_valid = 0;
  m.snap_tag = 0;
  memset(&m.snap, 0, sizeof(m.snap));
  memset(&m.out_fe, 0, sizeof(m.out_fe));
  memset(&m.out_tail, 0, sizeof(m.out_tail));
  memset(&m.out_verdict, 0, sizeof(m.out_verdict));
  memset(m.out_dc, 0, sizeof(m.out_dc));
  m.out_fe_busy = 0;
  m.out_qual_busy = 0;
  m.out_corr_busy = 0;
  m.out_open = 0;
  m.out_tail_pending = 0;
  m.out_next_seq = 0;
  for (int elem = 0; elem < MAX_ELEMENTS; elem++) m.out_phi_store[elem] = PHI_SHIFT_RESET;
  m.out_snap_valid = 0;
  m.out_snap_tag = 0;
  memset(&m.out_snap, 0, sizeof(m.out_snap));
}

void nsd_obs_init(int elements, int log2n_low) {
  memset(&m, 0, sizeof(m));
  m.elements = elements;
  m.log2n_low = log2n_low;
  m.scale_log2 = log2n_low - 3 < BLOCK_LOG2MAX ? log2n_low - 3 : BLOCK_LOG2MAX;
  build_log2_table();
  clear_state();
}

void nsd_obs_cfg_frontend(int dc_en, int dc_shift, int rail_margin, int tx_delay, int guard_on,
                          int guard_off, int settle_cycles, int win_log2) {
  m.cfg.dc_en = dc_en & 1;
  m.cfg.dc_shift = dc_shift & 0x1F;
  m.cfg.rail_margin = rail_margin & 0x3F;
  m.cfg.tx_delay = tx_delay & 0x3F;
  m.cfg.guard_on = guard_on & 0xFF;
  m.cfg.guard_off = guard_off & 0xFF;
  m.cfg.settle_cycles = settle_cycles & 0x3FF;
  m.cfg.win_log2 = win_log2 & 0x1F;
}

void nsd_obs_cfg_hold(int tlm_hold) { m.tlm_hold = tlm_hold & 1; }

void nsd_obs_cfg_block(int block_tol) { m.cfg.block_tol = block_tol & 0xFF; }

void nsd_obs_cfg_short(int gap_run, int dc_limit, int crest_min, int level_tol) {
  m.cfg.gap_run = gap_run & 0x3FF;
  m.cfg.dc_limit = dc_limit & 0xFFFF;
  m.cfg.crest_min = crest_min & 0xFF;
  m.cfg.level_tol = level_tol & 0xFF;
}

void nsd_obs_look(int look_en) { m.look_next = look_en & 1; }

int nsd_obs_hist(int bin) { return bin >= 0 && bin < HIST_BINS ? m.hist_copy[bin] : -1; }

void nsd_obs_cfg_qualifier(int pwr_min, int pwr_max, int papr_min, int papr_max, int clip_frac,
                           int hist_shift, int occ_bin, int occ_min, int gain_tol,
                           int gap_floor) {
  m.cfg.pwr_min = pwr_min & 0xFFFFF;
  m.cfg.pwr_max = pwr_max & 0xFFFFF;
  m.cfg.papr_min = papr_min & 0xFF;
  m.cfg.papr_max = papr_max & 0xFF;
  m.cfg.clip_frac = clip_frac & 0xFFFF;
  m.cfg.hist_shift = hist_shift & 0x1F;
  m.cfg.occ_bin = occ_bin & 0x3F;
  m.cfg.occ_min = occ_min & 0x1FFFF;
  m.cfg.gain_tol = gain_tol & 0xFF;
  m.cfg.gap_floor = gap_floor & 0xFFFFF;
}

static tail_entry_t tail_event(int ok, int halt, int tag) {
  tail_entry_t event;
  event.valid = 1;
  event.ok = ok;
  event.halt = halt;
  event.tag = tag;
  return event;
}

/* ---------------------------------------------------------------------------
 * Phi scale from the scale block of each window
 * --------------------------------------------------------------------------- */
/* Expected peak-to-mean ratio of |x|^2 over 2^L pairs, 1/16 octave */
static const int peak_to_mean[LOG2N_MAX + 1] = {0,  0,  0,  0,  28, 33, 36, 40, 42,
                                                45, 47, 49, 51, 53, 54, 56, 57};

/* 1/16 octave with a truncated linear mantissa */
static int lg16(int64_t sum) {
  if (sum <= 0) return 0;
  int     exponent = 63 - __builtin_clzll((uint64_t)sum);
  int64_t mantissa = exponent <= 4 ? sum << (4 - exponent) : sum >> (exponent - 4);
  return 16 * exponent + (int)mantissa - 16;
}

/* Unclamped scale q of a block: p is q clamped to 0..15, and the clamp
 * margin m is -q clamped to 0..2 */
static int phi_steps_of_block(int64_t sum, int log2n, int block_log2) {
  int z = lg16(sum) - 16 * block_log2 + peak_to_mean[log2n];
  int numerator = 832 - 3 * z;
  return numerator >= 0 ? numerator / 32 : -((-numerator + 31) / 32);
}

static void tag_set_phi(int *tag, int shift) {
  *tag = (*tag & ~(0xF << OBS_TAG_PHI_SHIFT_LSB)) | ((shift & 0xF) << OBS_TAG_PHI_SHIFT_LSB);
}

/* The block's last pair is taken here in S1. The front end forms p two
 * slots later in S3, and the entry of the next slot takes it by a bypass,
 * so the open window's tag carries p from the next slot on. */
static void window_takes_phi(void) {
  int steps = phi_steps_of_block(m.scale_sum, tag_log2n(m.open_tag), m.scale_log2);
  int shift = clamp_int(steps, 0, PHI_SHIFT_MAX);
  tag_set_phi(&m.open_tag, shift);
  m.open_margin = clamp_int(-steps, 0, PHI_MARGIN_MAX);
  m.phi_store[(m.open_tag >> OBS_TAG_ELEM_LSB) & 3] = shift;
}

/* ---------------------------------------------------------------------------
 * Front end: one slot in its S1 cycle
 * --------------------------------------------------------------------------- */
static void frontend_slot(int64_t slot) {
  const port_t *pair_in = &m.port[slot % HISTORY];
  const port_t *control = &m.port[(slot - m.delay_prev + HISTORY) % HISTORY];
  fe_entry_t    entry;
  tail_entry_t  tail;
  memset(&entry, 0, sizeof(entry));
  memset(&tail, 0, sizeof(tail));

  /* DC correction and rails */
  int shift = clamp_int(m.cfg.dc_shift, 8, 16);
  int margin = m.cfg.rail_margin;
  int corrected[RAILS];
  int raw_hit_any = 0;
  int rail_hit = 0;
  for (int rail = 0; rail < RAILS; rail++) {
    int raw = pair_in->raw[rail];
    int dc = (int)floor_shift(m.dc_est[rail] + ((int64_t)1 << (DC_FRAC - 1)), DC_FRAC);
    int corr = raw - dc;
    int raw_hit = raw >= ADC_MAX - margin || raw <= ADC_MIN + margin;
    int sat = corr > ADC_MAX || corr < ADC_MIN;
    corrected[rail] = clamp_int(corr, ADC_MIN, ADC_MAX);
    raw_hit_any |= raw_hit;
    if (raw_hit || sat) rail_hit |= 1 << rail;
  }

  /* Guards and blanking */
  int tx_ok = control->tx && m.on_count >= m.cfg.guard_on;
  m.on_count = control->tx ? (m.on_count < 255 ? m.on_count + 1 : 255) : 0;

  int settle = m.cfg.settle_cycles;
  int blanked = control->event ? settle != 0 : m.blank_count != 0;
  if (control->event) m.blank_count = settle > 0 ? settle - 1 : 0;
  else m.blank_count = m.blank_count > 0 ? m.blank_count - 1 : 0;

  int in_service = pair_in->valid && tx_ok && !blanked;
  int win_d = control->win;

  /* DC estimate update */
  if (pair_in->valid && m.cfg.dc_en && !blanked && !raw_hit_any) {
    for (int rail = 0; rail < RAILS; rail++) {
      int64_t target = (int64_t)pair_in->raw[rail] * ((int64_t)1 << DC_FRAC);
      m.dc_est[rail] += floor_shift(target - m.dc_est[rail], shift);
    }
  }

  /* Framer decision */
  enum framer_action { IDLE, OPEN, TAKE, CLOSE, ABORT, HALT };
  enum framer_action action = IDLE;
  if (!m.open) {
    if (win_d && in_service) action = OPEN;
  } else if (!in_service) {
    action = ABORT;
  } else if (!win_d) {
    action = HALT;
  } else if (m.count == (1 << tag_log2n(m.open_tag)) - 1) {
    action = CLOSE;
  } else {
    action = TAKE;
  }

  /* Tail guard of an earlier close */
  int guard_running = m.tail_active;
  if (m.tail_active) {
    if (!win_d) {
      tail = tail_event(0, 1, m.tail_tag);
      m.tail_active = 0;
    } else if (!in_service) {
      tail = tail_event(0, 0, m.tail_tag);
      m.tail_active = 0;
    } else if (m.tail_left == 1 || action == CLOSE) {
      tail = tail_event(1, 0, m.tail_tag);
      m.tail_active = 0;
    } else {
      m.tail_left--;
    }
  }

  /* Framer state and bus entry */
  switch (action) {
    case OPEN: {
      int log2n = clamp_int(m.cfg.win_log2, m.log2n_low, LOG2N_MAX);
      m.open_tag = tag_make(m.next_seq, control->elem, log2n, 0);
      m.open_margin = 0;
      m.open_guard = m.cfg.guard_off;
      m.next_seq = (m.next_seq + 1) & 0xFF;
      m.open = 1;
      m.count = 1;
      m.scale_count = 0;
      m.scale_sum = 0;
      entry.pair = 1;
      entry.first = 1;
      break;
    }
    case TAKE:
      m.count++;
      entry.pair = 1;
      break;
    case CLOSE:
      m.open = 0;
      entry.pair = 1;
      entry.last = 1;
      if (!guard_running && m.open_guard == 0) {
        tail = tail_event(1, 0, m.open_tag);
      } else {
        m.tail_active = 1;
        m.tail_tag = m.open_tag;
        m.tail_left = guard_running && m.open_guard == 0 ? 1 : m.open_guard;
      }
      break;
    case ABORT:
    case HALT:
      m.open = 0;
      entry.abort_flag = 1;
      entry.abort_cause = action == ABORT ? OBS_CAUSE_ABORT : OBS_CAUSE_HALT;
      entry.tag = m.open_tag;
      entry.phi_margin = m.open_margin;
      break;
    default: break;
  }

  entry.service = in_service && (control->look || win_d);
  if (entry.service) {
    entry.rail_hit = rail_hit;
    entry.clip = rail_hit != 0;
    entry.x_re = corrected[0];
    entry.x_im = corrected[1];
    entry.y_re = corrected[2];
    entry.y_im = corrected[3];
    entry.x_pow = entry.x_re * entry.x_re + entry.x_im * entry.x_im;
    entry.y_pow = entry.y_re * entry.y_re + entry.y_im * entry.y_im;
  }
  if (entry.pair) {
    entry.tag = m.open_tag;
    entry.phi_margin = m.open_margin;
  }

  /* Scale block, the first 2^s pairs of the window */
  if (entry.pair && m.scale_count < 1 << m.scale_log2) {
    m.scale_sum += entry.x_pow;
    if (++m.scale_count == 1 << m.scale_log2) window_takes_phi();
  }
  memcpy(m.phi_history[slot % SCHEDULE], m.phi_store, sizeof(m.phi_store));

  int64_t out_cycle = slot + FE_LATENCY;
  m.fe_sched[out_cycle % SCHEDULE] = entry;
  m.tail_sched[out_cycle % SCHEDULE] = tail;
}

/* ---------------------------------------------------------------------------
 * Verdict scheduling
 * --------------------------------------------------------------------------- */
static int lowest_cause(int mask) {
  for (int cause = 1; cause < 32; cause++)
    if (mask & (1 << cause)) return cause;
  return OBS_CAUSE_NONE;
}

static void schedule_verdict(int64_t due, int mask, int tag, const closed_t *closed) {
  for (int k = 0; k < WAITING * 2; k++) {
    verdict_event_t *v = &m.verdicts[k];
    if (!v->valid || v->closed != (closed != NULL)) continue;
    if (closed) {
      model_error("a closed window reached the verdict join while another waits");
      return;
    }
    if (v->cycle == due) {
      model_error("two aborted windows' verdicts in one cycle");
      return;
    }
  }
  for (int k = 0; k < WAITING * 2; k++) {
    verdict_event_t *v = &m.verdicts[k];
    if (v->valid) continue;
    v->valid = 1;
    v->cycle = due;
    v->mask = mask;
    v->cause = lowest_cause(mask);
    v->accept = mask == 0;
    v->tag = tag;
    v->closed = closed != NULL;
    v->block_step = 0;
    v->block_dev = 0;
    if (closed) {
      v->stats = closed->stats;
      v->block_step = v->accept && closed->block.fail;
      v->block_dev = clamp_int(closed->block.dev, -128, 127);
    }
    return;
  }
  model_error("verdict schedule full");
}

/* An aborted window's verdict keeps its cycle t + 8. A closed window's
 * verdict that is due in that cycle moves on by one cycle, so the two are
 * looked up apart. */
static verdict_event_t *abort_verdict_at(int64_t cycle) {
  for (int n = 0; n < WAITING * 2; n++)
    if (m.verdicts[n].valid && !m.verdicts[n].closed && m.verdicts[n].cycle == cycle)
      return &m.verdicts[n];
  return NULL;
}

static verdict_event_t *closed_verdict_due(int64_t cycle) {
  for (int n = 0; n < WAITING * 2; n++)
    if (m.verdicts[n].valid && m.verdicts[n].closed && m.verdicts[n].cycle <= cycle)
      return &m.verdicts[n];
  return NULL;
}

/* Closed window with this sequence number that has no verdict yet */
static int closed_window_waits(int seq) {
  for (int k = 0; k < m.waiting_count; k++)
    if (tag_seq(m.waiting[k].tag) == seq) return 1;
  for (int n = 0; n < WAITING * 2; n++)
    if (m.verdicts[n].valid && m.verdicts[n].closed && tag_seq(m.verdicts[n].tag) == seq)
      return 1;
  return 0;
}

/* Verdict order. Windows get their verdicts in sequence order, except that
 * aborted windows can pass the one closed window that waits at the join.
 * That window is owed a verdict until it gets one, and no other closed
 * window may come first. */
static void verdict_order(const verdict_event_t *v) {
  int  seq = tag_seq(v->tag);
  char text[96];

  if (seq == m.verdict_owed) {
    if (!v->closed) {
      snprintf(text, sizeof text, "aborted window %d was passed by a later window", seq);
      model_error(text);
    }
    m.verdict_owed = -1;
  } else if (seq == m.verdict_next) {
    if (v->closed && m.verdict_owed >= 0) {
      snprintf(text, sizeof text, "closed window %d passed closed window %d", seq,
               m.verdict_owed);
      model_error(text);
      m.verdict_owed = -1;
    }
    m.verdict_next = (seq + 1) & 0xFF;
  } else if (seq == ((m.verdict_next + 1) & 0xFF) && !v->closed && m.verdict_owed < 0 &&
             closed_window_waits(m.verdict_next)) {
    m.verdict_owed = m.verdict_next;
    m.verdict_next = (seq + 1) & 0xFF;
  } else {
    snprintf(text, sizeof text, "verdict of window %d where window %d is next", seq,
             m.verdict_owed >= 0 ? m.verdict_owed : m.verdict_next);
    model_error(text);
    m.verdict_owed = -1;
    m.verdict_next = (seq + 1) & 0xFF;
  }
}

/* Release the oldest closed windows whose inputs are complete */
static void flush_waiting(void) {
  while (m.waiting_count > 0) {
    closed_t *w = &m.waiting[0];
    if (!w->tail_seen || !w->overrun_known || !w->look.done) return;
    int mask = w->limit_mask | w->tail_mask | (w->overrun ? 1 << OBS_CAUSE_OVERRUN : 0) |
               (w->phi_sat ? 1 << OBS_CAUSE_PHI_SAT : 0) |
               (w->phi_low ? 1 << OBS_CAUSE_PHI_SCALE : 0);
    schedule_verdict(w->due, mask, w->tag, w);
    memmove(&m.waiting[0], &m.waiting[1], sizeof(closed_t) * (size_t)(m.waiting_count - 1));
    m.waiting_count--;
  }
}

/* ---------------------------------------------------------------------------
 * Qualifier and correlation engine: one fe_bus entry
 * --------------------------------------------------------------------------- */
#define PHI_MAX 32767
#define PHI_MIN (-32768)

/* phi = round(cube * 2^-(13 - p)), ties toward plus infinity, saturated */
static int64_t round_phi(int64_t cube, int shift, int *saturated) {
  int64_t phi = floor_shift(cube * ((int64_t)1 << shift) + 4096, 13);
  if (phi > PHI_MAX || phi < PHI_MIN) {
    *saturated = 1;
    return phi > PHI_MAX ? PHI_MAX : PHI_MIN;
  }
  return phi;
}

/* DC limit of a sum over 2^l pairs, dc_limit * sqrt(2^l) */
static int64_t dc_bound(int dc_limit, int l) {
  int64_t k = (l & 1) ? 181 : 128;
  return ((int64_t)dc_limit * k << (l >> 1)) >> 7;
}

static void limit_tests(closed_t *w) {
  const cfg_t *c = &m.qcfg;
  int          log2n = tag_log2n(w->tag);
  int          mask = 0;
  int64_t      pwr_x = m.sum_x >> log2n;
  int64_t      pwr_y = m.sum_y >> log2n;

  if (pwr_x < c->pwr_min) mask |= 1 << OBS_CAUSE_POWER_LOW;
  if (pwr_x > c->pwr_max) mask |= 1 << OBS_CAUSE_POWER_HIGH;
  if ((int64_t)m.peak_x << (log2n + 3) < (int64_t)c->papr_min * m.sum_x)
    mask |= 1 << OBS_CAUSE_PAPR_LOW;
  if ((int64_t)m.peak_x << (log2n + 3) > (int64_t)c->papr_max * m.sum_x)
    mask |= 1 << OBS_CAUSE_PAPR_HIGH;
  if ((int64_t)m.clip_pair << (16 - log2n) > c->clip_frac) mask |= 1 << OBS_CAUSE_CLIP;
  /* occupied pairs on each side of the edge of bin occ_bin */
  if (m.occ_count < c->occ_min || ((1 << log2n) - m.clip_pair - m.occ_count) < c->occ_min)
    mask |= 1 << OBS_CAUSE_OCCUPANCY;
  if (m.block.skipped) mask |= 1 << OBS_CAUSE_GAP;

  int r0 = lg(m.seg_y[0]) - lg(m.seg_x[0]);
  int worst = 0;
  for (int s = 0; s < SEGMENTS; s++) {
    if (m.seg_x[s] < ((int64_t)c->gap_floor << (log2n - 3))) mask |= 1 << OBS_CAUSE_GAP;
    int dev = lg(m.seg_y[s]) - lg(m.seg_x[s]) - r0;
    if (s > 0 && abs(dev) > c->gain_tol) mask |= 1 << OBS_CAUSE_GAIN_STEP;
    if (abs(dev) > abs(worst)) worst = dev;
  }

  /* Short-fault tests */
  if (m.run_fail) mask |= 1 << OBS_CAUSE_GAP_RUN;
  if (c->dc_limit != 0) {
    int64_t window_limit = dc_bound(c->dc_limit, log2n);
    int64_t segment_limit = dc_bound(c->dc_limit, log2n - 3);
    for (int rail = 0; rail < RAILS; rail++) {
      if (llabs(m.dc_sum[rail]) > window_limit) mask |= 1 << OBS_CAUSE_DC;
      for (int s = 0; s < SEGMENTS; s++)
        if (llabs(m.dc_seg[rail][s]) > segment_limit) mask |= 1 << OBS_CAUSE_DC;
    }
  }
  if (c->crest_min != 0 && log2n >= 10) {
    for (int s = 0; s < SEGMENTS; s++)
      if (((int64_t)m.peak_seg[s] << log2n) < (int64_t)c->crest_min * m.seg_x[s])
        mask |= 1 << OBS_CAUSE_CREST;
  }
  if (m.block.level_fail) mask |= 1 << OBS_CAUSE_BLOCK_LEVEL;

  /* Scale of the window's own mean level, two or more steps above its p */
  int shift = tag_phi_shift(w->tag);
  if (shift <= PHI_SHIFT_MAX - 2 && phi_steps_of_block(pwr_x, log2n, 0) >= shift + 2)
    mask |= 1 << OBS_CAUSE_PHI_SCALE;

  w->limit_mask = mask;
  w->stats.tag = w->tag;
  w->stats.pwr_x = (int)pwr_x;
  w->stats.pwr_y = (int)pwr_y;
  w->stats.peak_x = m.peak_x;
  for (int rail = 0; rail < RAILS; rail++) w->stats.clip_rail[rail] = m.clip_rail[rail];
  w->stats.clip_pair = m.clip_pair;
  w->stats.occ_count = m.occ_count;
  w->stats.gain_dev_max = clamp_int(worst, -128, 127);
}

/* ---------------------------------------------------------------------------
 * Short-block gain test and look-ahead block
 * --------------------------------------------------------------------------- */
/* The first comparison of largest magnitude is kept */
static void block_compare(block_test_t *b, int dev) {
  if (abs(dev) > b->tol) b->fail = 1;
  if (abs(dev) > abs(b->dev)) b->dev = dev;
}

static void block_start(block_test_t *b, int log2n) {
  int shift = log2n - 3 < BLOCK_LOG2MAX ? log2n - 3 : BLOCK_LOG2MAX;
  memset(b, 0, sizeof(*b));
  b->length = 1 << shift;
  b->gap_floor = m.qcfg.gap_floor;
  b->tol = m.qcfg.block_tol;
  b->span_tol = m.qcfg.block_tol + m.qcfg.block_tol / 4;
  b->span_tol += b->span_tol * (log2n > 10 ? log2n - 10 : 0) / 16;
  b->level_tol = m.qcfg.level_tol == 0
                     ? 0
                     : m.qcfg.level_tol + m.qcfg.level_tol * (log2n > 10 ? log2n - 10 : 0) / 16;
}

/* Spans of 16 pairs, one ending every 8 pairs, against the latest unskipped
 * block that ended before the span's last pair. Call before block_pair. */
#define SPAN_GROUP 8

static void span_pair(block_test_t *b, const fe_entry_t *e, int index) {
  if (b->length != 1 << BLOCK_LOG2MAX) return;
  if (!e->clip) {
    b->group_x += e->x_pow;
    b->group_y += e->y_pow;
  }
  if (index % SPAN_GROUP != SPAN_GROUP - 1) return;

  if (index >= 2 * SPAN_GROUP - 1) {
    int64_t sx = b->prev_group_x + b->group_x;
    int64_t sy = b->prev_group_y + b->group_y;
    if (index >= b->length && sx >= (int64_t)b->gap_floor * 2 * SPAN_GROUP && b->has_ratio) {
      if (abs(lg(sy) - lg(sx) - b->ratio) > b->span_tol) b->fail = 1;
    }
  }
  b->prev_group_x = b->group_x;
  b->prev_group_y = b->group_y;
  b->group_x = b->group_y = 0;
}

static void block_pair(block_test_t *b, const fe_entry_t *e) {
  if (!e->clip) {
    b->sum_x += e->x_pow;
    b->sum_y += e->y_pow;
  }
  if (++b->position < b->length) return;

  if (b->sum_x >= (int64_t)b->gap_floor * b->length) {
    int ratio = lg(b->sum_y) - lg(b->sum_x);
    int level = lg(b->sum_x);
    if (b->has_ratio) block_compare(b, ratio - b->ratio);
    if (b->level_tol != 0 && b->has_ratio && abs(level - b->level_lg) > b->level_tol)
      b->level_fail = 1;
    b->level_lg = level;
    b->ratio = ratio;
    b->has_ratio = 1;
  } else {
    b->skipped = 1;
  }
  b->position = 0;
  b->sum_x = b->sum_y = 0;
}

/* One fe_bus entry for the look-ahead of a closed window; the verdict follows
 * the entry that ends it by LOOK_DELAY cycles */
static void look_entry(closed_t *w, int64_t cycle, const fe_entry_t *e) {
  look_t       *a = &w->look;
  block_test_t *b = &w->block;
  int           ended = !e->service;

  if (e->service) {
    a->count++;
    if (!e->clip) {
      a->sum_x += e->x_pow;
      a->sum_y += e->y_pow;
    }
    ended = a->count == b->length || e->last || e->abort_flag;
  }
  if (!ended) return;

  int least = b->length / 4 > 2 ? b->length / 4 : 2;
  if (a->count >= least && a->sum_x >= (int64_t)b->gap_floor * a->count && b->has_ratio)
    block_compare(b, lg(a->sum_y) - lg(a->sum_x) - b->ratio);
  a->active = 0;
  a->done = 1;
  if (cycle + LOOK_DELAY > w->due) w->due = cycle + LOOK_DELAY;
}

/* ---------------------------------------------------------------------------
 * Qualifier and correlation engine: one fe_bus entry
 * --------------------------------------------------------------------------- */
static void consume_fe(int64_t cycle, const fe_entry_t *e, const tail_entry_t *tail) {
  /* Look-ahead of an earlier close, before this entry can close another window */
  for (int k = 0; k < m.waiting_count; k++)
    if (m.waiting[k].look.active) look_entry(&m.waiting[k], cycle, e);

  if (e->pair) {
    if (e->first) {
      m.qcfg = m.cfg;
      m.q_index = 0;
      m.sum_x = m.sum_y = 0;
      m.peak_x = 0;
      m.clip_pair = 0;
      m.occ_count = 0;
      memset(m.clip_rail, 0, sizeof(m.clip_rail));
      memset(m.seg_x, 0, sizeof(m.seg_x));
      memset(m.seg_y, 0, sizeof(m.seg_y));
      memset(m.peak_seg, 0, sizeof(m.peak_seg));
      memset(m.dc_sum, 0, sizeof(m.dc_sum));
      memset(m.dc_seg, 0, sizeof(m.dc_seg));
      m.run_length = 0;
      m.run_fail = 0;
      memset(m.hist, 0, sizeof(m.hist));
      block_start(&m.block, tag_log2n(e->tag));
    }

    /* qualifier statistics */
    int log2n = tag_log2n(e->tag);
    int segment = m.q_index >> (log2n - 3);
    if (segment >= SEGMENTS) {
      model_error("pair beyond the window length");
      segment = SEGMENTS - 1;
    }
    m.q_index++;
    for (int rail = 0; rail < RAILS; rail++)
      if (e->rail_hit & (1 << rail)) m.clip_rail[rail]++;
    span_pair(&m.block, e, m.q_index - 1);
    block_pair(&m.block, e);

    /* gap run, R = gap_run * 2^floor(max(0, L - 10) / 2) */
    if (!e->clip && e->x_pow < m.qcfg.gap_floor) {
      int run_limit = m.qcfg.gap_run << ((log2n > 10 ? log2n - 10 : 0) >> 1);
      m.run_length++;
      if (m.qcfg.gap_run != 0 && m.run_length >= run_limit) m.run_fail = 1;
    } else {
      m.run_length = 0;
    }

    if (e->clip) {
      m.clip_pair++;
    } else {
      int bin = e->x_pow >> m.qcfg.hist_shift;
      if (bin > HIST_BINS - 1) bin = HIST_BINS - 1;
      m.sum_x += e->x_pow;
      m.sum_y += e->y_pow;
      if (e->x_pow > m.peak_x) m.peak_x = e->x_pow;
      if (bin >= m.qcfg.occ_bin) m.occ_count++;
      m.hist[bin]++;
      m.seg_x[segment] += e->x_pow;
      m.seg_y[segment] += e->y_pow;
      if (e->x_pow > m.peak_seg[segment]) m.peak_seg[segment] = e->x_pow;
      {
        int word[RAILS] = {e->x_re, e->x_im, e->y_re, e->y_im};
        for (int rail = 0; rail < RAILS; rail++) {
          m.dc_sum[rail] += word[rail];
          m.dc_seg[rail][segment] += word[rail];
        }
      }
    }

    if (e->last) {
      if (m.waiting_count >= WAITING) {
        model_error("too many windows waiting");
      } else {
        closed_t *w = &m.waiting[m.waiting_count++];
        memset(w, 0, sizeof(*w));
        w->tag = e->tag;
        w->due = cycle + VERDICT_DELAY;
        limit_tests(w);
        w->block = m.block;
        w->look.active = 1;

        /* Statistics are published in cycle t + 8, ahead of a late verdict */
        m.stats_staged = w->stats;
        m.stats_cycle = cycle + VERDICT_DELAY;
        m.stats_pending = 1;

        memcpy(m.hist_staged, m.hist, sizeof(m.hist));
        m.hist_pending = 1;
        m.hist_pending_cycle = cycle + 1;
      }
    }
  }

  if (e->abort_flag) schedule_verdict(cycle + VERDICT_DELAY, 1 << e->abort_cause, e->tag, NULL);

  /* Tail event of the oldest closed window still waiting for one */
  if (tail->valid) {
    int matched = 0;
    for (int k = 0; k < m.waiting_count; k++) {
      closed_t *w = &m.waiting[k];
      if (w->tail_seen) continue;
      if (w->tag != tail->tag) model_error("tail event out of order");
      w->tail_seen = 1;
      if (tail->halt) w->tail_mask = 1 << OBS_CAUSE_HALT;
      else if (!tail->ok) w->tail_mask = 1 << OBS_CAUSE_TAIL;
      if (cycle + 1 > w->due) w->due = cycle + 1;
      matched = 1;
      break;
    }
    if (!matched) model_error("tail event without a closed window");
  }
}

/* ---------------------------------------------------------------------------
 * Correlation engine: delay line and accumulators
 * --------------------------------------------------------------------------- */
static int corr_delay(void) { return 1 << m.scale_log2; }

static void line_load(int64_t cycle, const fe_entry_t *e) {
  line_entry_t *l = &m.line[cycle % CORR_LINE];
  l->pair = (int8_t)e->pair;
  l->first = (int8_t)e->first;
  l->last = (int8_t)e->last;
  l->clip = (int8_t)e->clip;
  l->x_re = (int16_t)e->x_re;
  l->x_im = (int16_t)e->x_im;
  l->y_re = (int16_t)e->y_re;
  l->y_im = (int16_t)e->y_im;
  if (e->pair && e->last) m.line_lasts++;
}

/* The pair leaving the line in this cycle. A window takes its tag and
 * margin from the fe_bus entry of the cycle in which its first pair
 * leaves, which is the entry after its scale block. */
static void correlation_pair(int64_t cycle, const fe_entry_t *bus) {
  line_entry_t *l = &m.line[(cycle - corr_delay()) % CORR_LINE];
  if (!l->pair) return;

  if (l->first) {
    m.corr_tag = bus->tag;
    m.corr_margin = bus->phi_margin;
    memset(&m.acc, 0, sizeof(m.acc));
    m.acc_phi_sat = 0;
    m.acc_phi_big = 0;
  }

  /* products of an unclipped pair */
  if (!l->clip) {
    int64_t xr = l->x_re, xi = l->x_im, yr = l->y_re, yi = l->y_im;
    int64_t x_pow = xr * xr + xi * xi;
    int     shift = tag_phi_shift(m.corr_tag);
    int64_t pr = round_phi(xr * x_pow, shift, &m.acc_phi_sat);
    int64_t pi = round_phi(xi * x_pow, shift, &m.acc_phi_sat);
    if (pr * pr + pi * pi >= (int64_t)PHI_LOW_POWER << (2 * m.corr_margin)) m.acc_phi_big = 1;
    m.acc.a += x_pow;
    m.acc.b_re += xr * pr + xi * pi;
    m.acc.b_im += xr * pi - xi * pr;
    m.acc.c += pr * pr + pi * pi;
    m.acc.c1_re += xr * yr + xi * yi;
    m.acc.c1_im += xr * yi - xi * yr;
    m.acc.c2_re += pr * yr + pi * yi;
    m.acc.c2_im += pr * yi - pi * yr;
    m.acc.py += yr * yr + yi * yi;
  }

  if (l->last) {
    m.line_lasts--;
    if (m.close_count >= WAITING) {
      model_error("too many closes pending");
    } else {
      pending_close_t *p = &m.closes[m.close_count++];
      p->cycle = cycle;
      p->tag = m.corr_tag;
      p->phi_sat = m.acc_phi_sat;
      p->phi_low = tag_phi_shift(m.corr_tag) < PHI_SHIFT_MAX && !m.acc_phi_big;
      p->sums = m.acc;
    }
  }
}

/* Overrun decision with the release of cycle t + D + 5, capture in t + D + 6 */
static void correlation_close(int64_t cycle, int release) {
  memset(&m.close_next, 0, sizeof(m.close_next));
  int capture = 0;
  int held_next = m.snap_valid && !release;

  if (m.close_count > 0 && m.closes[0].cycle + CLOSE_DECIDE == cycle) {
    pending_close_t p = m.closes[0];
    memmove(&m.closes[0], &m.closes[1], sizeof(pending_close_t) * (size_t)(m.close_count - 1));
    m.close_count--;

    int overrun = m.snap_valid && !release;
    m.close_next.valid = 1;
    m.close_next.cycle = cycle + 1;
    m.close_next.overrun = overrun;
    m.close_next.phi_sat = p.phi_sat;
    m.close_next.phi_low = p.phi_low;
    m.close_next.tag = p.tag;
    for (int k = 0; k < m.waiting_count; k++) {
      if (!m.waiting[k].overrun_known) {
        if (m.waiting[k].tag != p.tag) model_error("close report with another tag than its window");
        m.waiting[k].overrun_known = 1;
        m.waiting[k].overrun = overrun;
        m.waiting[k].phi_sat = p.phi_sat;
        m.waiting[k].phi_low = p.phi_low;
        if (cycle + 1 + CLOSE_VERDICT > m.waiting[k].due) m.waiting[k].due = cycle + 1 + CLOSE_VERDICT;
        break;
      }
    }
    if (!overrun) {
      capture = 1;
      m.snap = p.sums;
      m.snap_tag = p.tag;
    }
  }
  m.snap_valid = capture || held_next;
}

/* ---------------------------------------------------------------------------
 * Busy flags for the sequencer's drain
 * --------------------------------------------------------------------------- */
static void busy_flags(int64_t k) {
  int fe_busy = m.open || m.tail_active;

  /* window enable in any cycle from k - d - 2 to k - 1 */
  for (int64_t c = k - m.delay_now - 2; c <= k - 1; c++)
    if (c >= 0 && m.port[c % HISTORY].win) fe_busy = 1;

  /* slots k - 5 to k - 3, on fe_bus in cycles k to k + 2 */
  for (int64_t c = k; c <= k + 2; c++) {
    const fe_entry_t   *e = &m.fe_sched[c % SCHEDULE];
    const tail_entry_t *t = &m.tail_sched[c % SCHEDULE];
    if (e->pair || e->abort_flag || t->valid) fe_busy = 1;
  }
  m.out_fe_busy = fe_busy;

  int qual_busy = m.waiting_count > 0;
  for (int n = 0; n < WAITING * 2; n++)
    if (m.verdicts[n].valid && m.verdicts[n].cycle > k) qual_busy = 1;
  if (closed_verdict_due(k) && abort_verdict_at(k)) qual_busy = 1;
  m.out_qual_busy = qual_busy;

  m.out_corr_busy = m.snap_valid || m.close_count > 0 || m.line_lasts > 0;
}

/* ---------------------------------------------------------------------------
 * One cycle
 * --------------------------------------------------------------------------- */
void nsd_obs_step(int rst_n, int adc_valid, int ref_i, int ref_q, int obs_i, int obs_q,
                  int tx_en, int win_en, int elem, int blank_start, int dac_load,
                  int snap_release) {
  int64_t k = m.cycle;

  if (!rst_n) {
    clear_state();
    m.cycle++;
    return;
  }

  /* A new tx_delay is taken only once no window enable is in the line */
  m.delay_now = m.last_win < k - DELAY_LINE ? m.cfg.tx_delay : m.delay_prev;

  /* Busy flags of this cycle, before anything of it is taken */
  busy_flags(k);

  /* Outputs of this cycle */
  m.out_fe = m.fe_sched[k % SCHEDULE];
  m.out_tail = m.tail_sched[k % SCHEDULE];
  memset(&m.fe_sched[k % SCHEDULE], 0, sizeof(fe_entry_t));
  memset(&m.tail_sched[k % SCHEDULE], 0, sizeof(tail_entry_t));

  /* corr_close keeps its fields between reports */
  if (m.close_next.valid) m.close_now = m.close_next;
  else m.close_now.valid = 0;
  memset(&m.close_next, 0, sizeof(m.close_next));

  /* Verdict of this cycle, an aborted window's first */
  memset(&m.out_verdict, 0, sizeof(m.out_verdict));
  verdict_event_t *aborted = abort_verdict_at(k);
  verdict_event_t *closed = closed_verdict_due(k);
  verdict_event_t *chosen = aborted ? aborted : closed;
  if (aborted && closed) closed->cycle = k + 1;
  if (chosen) {
    m.out_verdict = *chosen;
    verdict_order(chosen);
    if (chosen->closed) m.block_dev_now = chosen->block_dev;
    chosen->valid = 0;
  }
  for (int n = 0; n < WAITING * 2; n++) {
    verdict_event_t *v = &m.verdicts[n];
    if (v->valid && v->cycle < k) {
      model_error("verdict missed its cycle");
      v->valid = 0;
    }
  }

  if (m.stats_pending && m.stats_cycle == k) {
    m.stats_now = m.stats_staged;
    m.stats_pending = 0;
  }

  /* Histogram copy at the end of cycle t + 1 unless held */
  if (m.hist_pending && m.hist_pending_cycle == k) {
    if (!m.tlm_hold) memcpy(m.hist_copy, m.hist_staged, sizeof(m.hist_copy));
    m.hist_pending = 0;
  }

  /* Snapshot state seen in this cycle, then this cycle's release and close */
  m.out_snap_valid = m.snap_valid;
  m.out_snap_tag = m.snap_tag;
  m.out_snap = m.snap;
  correlation_close(k, snap_release);

  /* Qualifier and correlation inputs on fe_bus in this cycle */
  consume_fe(k, &m.out_fe, &m.out_tail);
  correlation_pair(k, &m.out_fe);
  line_load(k, &m.out_fe);
  flush_waiting();

  /* Framer status after slot k - 3, then S1 of slot k - 2 */
  for (int rail = 0; rail < RAILS; rail++)
    m.out_dc[rail] = (int)floor_shift(m.dc_est[rail] + ((int64_t)1 << (DC_FRAC - 1)), DC_FRAC);
  m.out_open = m.open;
  m.out_tail_pending = m.tail_active;
  m.out_next_seq = m.next_seq;
  if (k >= STATUS_SLOTS)
    memcpy(m.out_phi_store, m.phi_history[(k - STATUS_SLOTS) % SCHEDULE], sizeof(m.out_phi_store));

  /* S1 of slot k - 2 */
  if (k >= S1_CYCLE) frontend_slot(k - S1_CYCLE);

  /* Capture of this cycle's ports and control */
  port_t *p = &m.port[k % HISTORY];
  p->valid = adc_valid & 1;
  if (p->valid) {
    p->raw[0] = sign10(ref_i);
    p->raw[1] = sign10(ref_q);
    p->raw[2] = sign10(obs_i);
    p->raw[3] = sign10(obs_q);
  } else {
    const port_t *before = &m.port[(k + HISTORY - 1) % HISTORY];
    memcpy(p->raw, before->raw, sizeof(p->raw));
  }
  p->tx = tx_en & 1;
  p->win = win_en & 1;
  p->elem = elem & 3;
  if (p->win && p->elem >= m.elements) model_error("window enable for an element outside the build");
  p->event = (blank_start | dac_load) & 1;
  p->look = m.look_next;

  if (p->win) m.last_win = k;
  m.delay_prev = m.delay_now;
  m.cycle++;
}

/* ---------------------------------------------------------------------------
 * Outputs of the last step
 * --------------------------------------------------------------------------- */
int nsd_obs_fe(int *pair, int *first, int *last, int *clip, int *rail_hit, int *abort_flag,
               int *abort_cause, int *tag, int *x_re, int *x_im, int *y_re, int *y_im,
               int *x_pow, int *y_pow) {
  const fe_entry_t *e = &m.out_fe;
  *pair = e->pair;
  *first = e->first;
  *last = e->last;
  *clip = e->clip;
  *rail_hit = e->rail_hit;
  *abort_flag = e->abort_flag;
  *abort_cause = e->abort_cause;
  *tag = e->tag;
  *x_re = e->x_re;
  *x_im = e->x_im;
  *y_re = e->y_re;
  *y_im = e->y_im;
  *x_pow = e->x_pow;
  *y_pow = e->y_pow;
  return e->pair || e->abort_flag || e->service;
}

int nsd_obs_service(void) { return m.out_fe.service; }

int nsd_obs_phi_margin(void) { return m.out_fe.phi_margin; }

int nsd_obs_tail(int *ok, int *halt, int *tag) {
  *ok = m.out_tail.ok;
  *halt = m.out_tail.halt;
  *tag = m.out_tail.tag;
  return m.out_tail.valid;
}

int nsd_obs_verdict(int *accept, int *cause, int *cause_mask, int *tag) {
  *accept = m.out_verdict.accept;
  *cause = m.out_verdict.cause;
  *cause_mask = m.out_verdict.mask;
  *tag = m.out_verdict.tag;
  return m.out_verdict.valid;
}

void nsd_obs_stats(int *tag, int *pwr_x, int *pwr_y, int *peak_x, int *clip_rail0,
                   int *clip_rail1, int *clip_rail2, int *clip_rail3, int *clip_pair,
                   int *occ_count, int *gain_dev_max) {
  const stats_t *s = &m.stats_now;
  *tag = s->tag;
  *pwr_x = s->pwr_x;
  *pwr_y = s->pwr_y;
  *peak_x = s->peak_x;
  *clip_rail0 = s->clip_rail[0];
  *clip_rail1 = s->clip_rail[1];
  *clip_rail2 = s->clip_rail[2];
  *clip_rail3 = s->clip_rail[3];
  *clip_pair = s->clip_pair;
  *occ_count = s->occ_count;
  *gain_dev_max = s->gain_dev_max;
}

int nsd_obs_block_step(void) { return m.out_verdict.block_step; }

int nsd_obs_block_dev_max(void) { return m.block_dev_now; }

int nsd_obs_phi_sat(void) { return m.close_now.phi_sat; }

int nsd_obs_phi_low(void) { return m.close_now.phi_low; }

int nsd_obs_close(int *overrun, int *tag) {
  *overrun = m.close_now.overrun;
  *tag = m.close_now.tag;
  return m.close_now.valid;
}

int nsd_obs_snap(int *tag, long long *a, long long *b_re, long long *b_im, long long *c, long long *c1_re,
                 long long *c1_im, long long *c2_re, long long *c2_im, long long *py) {
  const sums_t *s = &m.out_snap;
  *tag = m.out_snap_tag;
  *a = s->a;
  *b_re = s->b_re;
  *b_im = s->b_im;
  *c = s->c;
  *c1_re = s->c1_re;
  *c1_im = s->c1_im;
  *c2_re = s->c2_re;
  *c2_im = s->c2_im;
  *py = s->py;
  return m.out_snap_valid;
}

void nsd_obs_status(int *dc_ref_i, int *dc_ref_q, int *dc_obs_i, int *dc_obs_q, int *open,
                    int *tail_pending, int *next_seq) {
  *dc_ref_i = m.out_dc[0];
  *dc_ref_q = m.out_dc[1];
  *dc_obs_i = m.out_dc[2];
  *dc_obs_q = m.out_dc[3];
  *open = m.out_open;
  *tail_pending = m.out_tail_pending;
  *next_seq = m.out_next_seq;
}

int nsd_obs_phi_store(int elem) { return m.out_phi_store[elem & (MAX_ELEMENTS - 1)]; }

void nsd_obs_busy(int *fe_busy, int *qual_busy, int *corr_busy) {
  *fe_busy = m.out_fe_busy;
  *qual_busy = m.out_qual_busy;
  *corr_busy = m.out_corr_busy;
}

int nsd_obs_window(int *open, int *count, int *log2n, int *seq, int *tail_left) {
  *open = m.open;
  *count = m.count;
  *log2n = tag_log2n(m.open_tag);
  *seq = tag_seq(m.open_tag);
  *tail_left = m.tail_active ? m.tail_left : 0;
  return m.open;
}

/* ---------------------------------------------------------------------------
 * Fault-free twins
 * --------------------------------------------------------------------------- */
/* Every window gets a twin at its open. The twin is the state of the model
 * before the window's first pair was captured, stepped on the twin's words
 * from there on. Until the first pair whose twin words differ the twin is
 * the model itself, so it is copied only then. */
#define TWINS        8
#define TWIN_RING    8
#define TWIN_TIMEOUT ((1 << LOG2N_MAX) + 4096)

typedef struct {
  int valid;
  int raw[RAILS];
  int twin_raw[RAILS];
  int differs;
  int tx, win, elem, blank_start, dac_load, release, look;
} twin_input_t;

typedef struct {
  int     used;
  int     seq;
  int     diverged;
  int64_t opened;
  int     snap_seen;
  sums_t  snap;
  int     verdict_seen;
  int     accept, block_step, cause;
  unsigned char state[sizeof m];
} twin_t;

/* Outcome of one sequence number: 0 while running, 1 done, -1 lost */
typedef struct {
  int    state;
  int    diverged;
  int    accept, block_step, cause;
  sums_t snap;
  int    faulty_snap_seen;
  sums_t faulty_snap;
} twin_result_t;

static unsigned char twin_ring[TWIN_RING][sizeof m];
static twin_input_t  twin_in[TWIN_RING];
static unsigned char twin_hold[sizeof m];
static twin_t        twins[TWINS];
static twin_result_t twin_results[256];
static int64_t       twin_last = -1;
static int           twin_errors;

static void twin_error(const char *text, int seq) {
  if (twin_errors < 20)
    fprintf(stderr, "nsd_model_obs: cycle %lld: twin of window %d: %s\n", (long long)m.cycle, seq,
            text);
  twin_errors++;
}

static void twin_step(twin_t *t, const twin_input_t *in) {
  memcpy(twin_hold, &m, sizeof m);
  memcpy(&m, t->state, sizeof m);
  nsd_obs_look(in->look);
  nsd_obs_step(1, in->valid, in->twin_raw[0], in->twin_raw[1], in->twin_raw[2], in->twin_raw[3],
               in->tx, in->win, in->elem, in->blank_start, in->dac_load, in->release);
  memcpy(t->state, &m, sizeof m);
  memcpy(&m, twin_hold, sizeof m);
}

/* Outputs of a diverged twin are read from its own state, those of a
 * pending twin from the model */
static void twin_outputs(twin_t *t, int64_t k) {
  const __typeof__(m) *state = t->diverged ? (const __typeof__(m) *)(const void *)t->state : &m;
  twin_result_t *r = &twin_results[t->seq];

  if (state->out_snap_valid && tag_seq(state->out_snap_tag) == t->seq && !t->snap_seen) {
    t->snap_seen = 1;
    t->snap = state->out_snap;
  }
  if (state->out_verdict.valid && tag_seq(state->out_verdict.tag) == t->seq) {
    t->verdict_seen = 1;
    t->accept = state->out_verdict.accept;
    t->block_step = state->out_verdict.block_step;
    t->cause = state->out_verdict.cause;
  }
  if (t->verdict_seen && (t->snap_seen || !t->accept)) {
    r->state = 1;
    r->diverged = t->diverged;
    r->accept = t->accept;
    r->block_step = t->block_step;
    r->cause = t->cause;
    r->snap = t->snap;
    t->used = 0;
  } else if (k - t->opened > TWIN_TIMEOUT) {
    r->state = -1;
    t->used = 0;
    twin_error("no verdict or snapshot", t->seq);
  }
}

static void twin_clear(void) {
  memset(twins, 0, sizeof twins);
  for (int seq = 0; seq < 256; seq++) twin_results[seq].state = -1;
}

/* Once per cycle after nsd_obs_step, with that step's inputs and the words
 * of the twin */
void nsd_obs_twin_cycle(int rst_n, int adc_valid, int ref_i, int ref_q, int obs_i, int obs_q,
                        int tx_en, int win_en, int elem, int blank_start, int dac_load,
                        int snap_release, int look_en, int twin_ref_i, int twin_ref_q,
                        int twin_obs_i, int twin_obs_q) {
  int64_t       k = m.cycle - 1;
  twin_input_t *in = &twin_in[k % TWIN_RING];

  if (twin_last >= 0 && k != twin_last + 1) {
    twin_error("model stepped more or less than once since the last call", -1);
    twin_clear();
  }
  twin_last = k;
  memcpy(twin_ring[k % TWIN_RING], &m, sizeof m);
  if (!rst_n) {
    twin_clear();
    memset(in, 0, sizeof *in);
    return;
  }

  /* Inputs of this step */
  in->valid = adc_valid & 1;
  in->raw[0] = ref_i;
  in->raw[1] = ref_q;
  in->raw[2] = obs_i;
  in->raw[3] = obs_q;
  in->twin_raw[0] = twin_ref_i;
  in->twin_raw[1] = twin_ref_q;
  in->twin_raw[2] = twin_obs_i;
  in->twin_raw[3] = twin_obs_q;
  in->differs = 0;
  for (int rail = 0; rail < RAILS; rail++)
    if (in->valid && sign10(in->raw[rail]) != sign10(in->twin_raw[rail])) in->differs = 1;
  in->tx = tx_en & 1;
  in->win = win_en & 1;
  in->elem = elem;
  in->blank_start = blank_start & 1;
  in->dac_load = dac_load & 1;
  in->release = snap_release & 1;
  in->look = look_en & 1;

  /* Faulty sums and verdicts of the model */
  if (m.out_snap_valid) {
    twin_result_t *r = &twin_results[tag_seq(m.out_snap_tag)];
    r->faulty_snap_seen = 1;
    r->faulty_snap = m.out_snap;
  }

  /* Twins already running, then those that this step's words set apart */
  for (int i = 0; i < TWINS; i++) {
    twin_t *t = &twins[i];
    if (!t->used) continue;
    if (!t->diverged && in->differs) {
      memcpy(t->state, twin_ring[(k - 1) % TWIN_RING], sizeof m);
      t->diverged = 1;
    }
    if (t->diverged) twin_step(t, in);
    twin_outputs(t, k);
  }

  /* A window opened on the pair captured in step k - S1_CYCLE */
  if (m.open && m.count == 1) {
    int64_t slot = k - S1_CYCLE;
    int     seq = tag_seq(m.open_tag);
    int     differs = 0;
    twin_t *t = NULL;

    for (int i = 0; i < TWINS; i++)
      if (twins[i].used && twins[i].seq == seq && twins[i].opened >= k - 1) return;
    for (int i = 0; i < TWINS && !t; i++)
      if (!twins[i].used) t = &twins[i];
    twin_results[seq].state = 0;
    twin_results[seq].faulty_snap_seen = 0;
    if (!t) {
      twin_results[seq].state = -1;
      twin_error("no free twin", seq);
      return;
    }
    t->used = 1;
    t->seq = seq;
    t->diverged = 0;
    t->opened = k;
    t->snap_seen = 0;
    t->verdict_seen = 0;
    for (int64_t j = slot; j <= k; j++)
      if (twin_in[j % TWIN_RING].differs) differs = 1;
    if (differs) {
      memcpy(t->state, twin_ring[(slot - 1) % TWIN_RING], sizeof m);
      t->diverged = 1;
      for (int64_t j = slot; j <= k; j++) twin_step(t, &twin_in[j % TWIN_RING]);
    }
  }
}

/* Returns 1 with the twin's verdict and sums and the model's own sums of
 * window seq, 0 while the twin runs and -1 when it was lost */
int nsd_obs_twin_result(int seq, int *diverged, int *accept, int *block_step, int *cause,
                        long long *a, long long *b_re, long long *b_im, long long *c,
                        long long *c1_re, long long *c1_im, long long *c2_re, long long *c2_im,
                        long long *py, long long *faulty_a, long long *faulty_b_re,
                        long long *faulty_b_im, long long *faulty_c, long long *faulty_c1_re,
                        long long *faulty_c1_im, long long *faulty_c2_re,
                        long long *faulty_c2_im, long long *faulty_py) {
  const twin_result_t *r = &twin_results[seq & 0xFF];

  if (r->state != 1) return r->state;
  if (r->accept && !r->faulty_snap_seen) return 0;
  *diverged = r->diverged;
  *accept = r->accept;
  *block_step = r->block_step;
  *cause = r->cause;
  *a = r->snap.a;
  *b_re = r->snap.b_re;
  *b_im = r->snap.b_im;
  *c = r->snap.c;
  *c1_re = r->snap.c1_re;
  *c1_im = r->snap.c1_im;
  *c2_re = r->snap.c2_re;
  *c2_im = r->snap.c2_im;
  *py = r->snap.py;
  *faulty_a = r->faulty_snap.a;
  *faulty_b_re = r->faulty_snap.b_re;
  *faulty_b_im = r->faulty_snap.b_im;
  *faulty_c = r->faulty_snap.c;
  *faulty_c1_re = r->faulty_snap.c1_re;
  *faulty_c1_im = r->faulty_snap.c1_im;
  *faulty_c2_re = r->faulty_snap.c2_re;
  *faulty_c2_im = r->faulty_snap.c2_im;
  *faulty_py = r->faulty_snap.py;
  return 1;
}

/* Drops every twin, for a checker that starts or stops */
void nsd_obs_twin_reset(void) {
  twin_clear();
  twin_last = -1;
}

int nsd_obs_twin_errors(void) { return twin_errors; }
