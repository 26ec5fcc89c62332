/* =============================================================================
 * nsd_model_obs.h
 * Front end, qualifier and correlation reference model
 * ============================================================================= */

#ifndef NSD_MODEL_OBS_H
#define NSD_MODEL_OBS_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ---------------------------------------------------------------------------
 * Cause values, as in the shared package
 * --------------------------------------------------------------------------- */
enum {
  OBS_CAUSE_NONE        = 0,
  OBS_CAUSE_ABORT       = 1,
  OBS_CAUSE_HALT        = 2,
  OBS_CAUSE_TAIL        = 3,
  OBS_CAUSE_OVERRUN     = 4,
  OBS_CAUSE_GAP         = 5,
  OBS_CAUSE_GAIN_STEP   = 6,
  OBS_CAUSE_CLIP        = 7,
  OBS_CAUSE_POWER_LOW   = 8,
  OBS_CAUSE_POWER_HIGH  = 9,
  OBS_CAUSE_PAPR_LOW    = 10,
  OBS_CAUSE_PAPR_HIGH   = 11,
  OBS_CAUSE_OCCUPANCY   = 12,
  OBS_CAUSE_PHI_SAT     = 13,
  OBS_CAUSE_PHI_SCALE   = 14,
  OBS_CAUSE_GAP_RUN     = 15,
  OBS_CAUSE_DC          = 16,
  OBS_CAUSE_CREST       = 17,
  OBS_CAUSE_BLOCK_LEVEL = 18
};

/* ---------------------------------------------------------------------------
 * Window tag, packed as win_tag_t of the shared package
 * --------------------------------------------------------------------------- */
enum {
  OBS_TAG_PHI_SHIFT_LSB = 0,
  OBS_TAG_LOG2N_LSB     = 4,
  OBS_TAG_ELEM_LSB      = 9,
  OBS_TAG_SEQ_LSB       = 11,
  OBS_TAG_BITS          = 18
};

/* ---------------------------------------------------------------------------
 * Set-up and configuration
 * --------------------------------------------------------------------------- */
void nsd_obs_init(int elements, int log2n_low);
void nsd_obs_cfg_frontend(int dc_en, int dc_shift, int rail_margin, int tx_delay,
                          int guard_on, int guard_off, int settle_cycles, int win_log2);
void nsd_obs_cfg_hold(int tlm_hold);
void nsd_obs_cfg_block(int block_tol);
void nsd_obs_cfg_short(int gap_run, int dc_limit, int crest_min, int level_tol);
void nsd_obs_cfg_qualifier(int pwr_min, int pwr_max, int papr_min, int papr_max,
                           int clip_frac, int hist_shift, int occ_bin, int occ_min,
                           int gain_tol, int gap_floor);

/* ---------------------------------------------------------------------------
 * One clock cycle: inputs of the cycle, then the outputs it predicts
 * --------------------------------------------------------------------------- */
/* Look-ahead enable of the next nsd_obs_step */
void nsd_obs_look(int look_en);
void nsd_obs_step(int rst_n, int adc_valid, int ref_i, int ref_q, int obs_i, int obs_q,
                  int tx_en, int win_en, int elem, int blank_start, int dac_load,
                  int snap_release);

int nsd_obs_fe(int *pair, int *first, int *last, int *clip, int *rail_hit, int *abort_flag,
               int *abort_cause, int *tag, int *x_re, int *x_im, int *y_re, int *y_im,
               int *x_pow, int *y_pow);
int nsd_obs_service(void);
int nsd_obs_phi_margin(void);
int nsd_obs_tail(int *ok, int *halt, int *tag);
int nsd_obs_verdict(int *accept, int *cause, int *cause_mask, int *tag);
void nsd_obs_stats(int *tag, int *pwr_x, int *pwr_y, int *peak_x, int *clip_rail0,
                   int *clip_rail1, int *clip_rail2, int *clip_rail3, int *clip_pair,
                   int *occ_count, int *gain_dev_max);
int nsd_obs_block_step(void);
int nsd_obs_block_dev_max(void);
int nsd_obs_close(int *overrun, int *tag);
int nsd_obs_phi_sat(void);
int nsd_obs_phi_low(void);
int nsd_obs_phi_store(int elem);
void nsd_obs_status(int *dc_ref_i, int *dc_ref_q, int *dc_obs_i, int *dc_obs_q, int *open,
                    int *tail_pending, int *next_seq);
int nsd_obs_snap(int *tag, long long *a, long long *b_re, long long *b_im, long long *c,
                 long long *c1_re, long long *c1_im, long long *c2_re, long long *c2_im,
                 long long *py);

/* ---------------------------------------------------------------------------
 * Framer state after the last step, for tests that place events
 * --------------------------------------------------------------------------- */
int nsd_obs_hist(int bin);
void nsd_obs_busy(int *fe_busy, int *qual_busy, int *corr_busy);
int nsd_obs_errors(void);
int nsd_obs_window(int *open, int *count, int *log2n, int *seq, int *tail_left);

/* ---------------------------------------------------------------------------
 * Fault-free twins
 * --------------------------------------------------------------------------- */
void nsd_obs_twin_cycle(int rst_n, int adc_valid, int ref_i, int ref_q, int obs_i, int obs_q,
                        int tx_en, int win_en, int elem, int blank_start, int dac_load,
                        int snap_release, int look_en, int twin_ref_i, int twin_ref_q,
                        int twin_obs_i, int twin_obs_q);
int nsd_obs_twin_result(int seq, int *diverged, int *accept, int *block_step, int *cause,
                        long long *a, long long *b_re, long long *b_im, long long *c,
                        long long *c1_re, long long *c1_im, long long *c2_re, long long *c2_im,
                        long long *py, long long *faulty_a, long long *faulty_b_re,
                        long long *faulty_b_im, long long *faulty_c, long long *faulty_c1_re,
                        long long *faulty_c1_im, long long *faulty_c2_re,
                        long long *faulty_c2_im, long long *faulty_py);
void nsd_obs_twin_reset(void);
int nsd_obs_twin_errors(void);

#ifdef __cplusplus
}
#endif

#endif
