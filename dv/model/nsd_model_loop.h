/* ============================================================================
 * nsd_model_loop.h
 * Transaction model of solver, controller and sequencer
 * ============================================================================ */

#ifndef NSD_MODEL_LOOP_H
#define NSD_MODEL_LOOP_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ----------------------------------------------------------------------------
 * Result status, element mode and identification step codes
 * ---------------------------------------------------------------------------- */
enum {
  NSD_RES_OK         = 0,
  NSD_RES_SINGULAR   = 1,
  NSD_RES_RANGE      = 2,
  NSD_RES_RESIDUAL   = 3,
  NSD_RES_JAC_OK     = 4,
  NSD_RES_JAC_ILL    = 5,
  NSD_RES_BLOCK_STEP = 6
};

enum {
  NSD_MODE_DISABLED = 0,
  NSD_MODE_SKEW     = 1,
  NSD_MODE_IDENTIFY = 2,
  NSD_MODE_ADAPT    = 3,
  NSD_MODE_TRACK    = 4,
  NSD_MODE_PARKED   = 5
};

enum {
  NSD_RUN_HOLD  = 0,
  NSD_RUN_DRAIN = 1,
  NSD_RUN_RUN   = 2
};

enum {
  NSD_STEP_IDLE    = 0,
  NSD_STEP_PLUS_I  = 1,
  NSD_STEP_MINUS_I = 2,
  NSD_STEP_PLUS_Q  = 3,
  NSD_STEP_MINUS_Q = 4,
  NSD_STEP_JOB     = 5,
  NSD_STEP_CENTRE  = 6,
  NSD_STEP_HOLDOFF = 7
};

/* Controller event bits returned by the intake and tick calls */
enum {
  NSD_EV_UPDATE     = 1 << 0,
  NSD_EV_STALE      = 1 << 1,
  NSD_EV_IDENT_DONE = 1 << 2,
  NSD_EV_IDENT_FAIL = 1 << 3,
  NSD_EV_CONVERGE   = 1 << 4,
  NSD_EV_ALARM      = 1 << 5,
  NSD_EV_LOAD       = 1 << 6,
  NSD_EV_SUMS       = 1 << 7,
  NSD_EV_JOB_REQ    = 1 << 8,
  NSD_EV_ROLLBACK   = 1 << 9,
  NSD_EV_PARK       = 1 << 10,
  NSD_EV_SAVE       = 1 << 11,
  NSD_EV_RESTART    = 1 << 12
};

/* ----------------------------------------------------------------------------
 * Solver
 * ---------------------------------------------------------------------------- */
int nsd_loop_solve(long long a, long long b_re, long long b_im, long long c,
                   long long c1_re, long long c1_im, long long c2_re, long long c2_im,
                   long long py, int det_tau, int resid_max,
                   int *r3_re, int *r3_im, int *rho2, int *resid);

int nsd_loop_solve_ext(long long a, long long b_re, long long b_im, long long c,
                       long long c1_re, long long c1_im, long long c2_re, long long c2_im,
                       long long py, int phi_shift, int block_step, int det_tau,
                       int resid_max, int ref_valid, int ref_limit, int *r3_re, int *r3_im,
                       int *rho2, int *resid);

int nsd_loop_jacobian(int j00, int j01, int j10, int j11, int jac_tau,
                      int *k00, int *k01, int *k10, int *k11, int *k_exp);

double nsd_loop_r3_double(long long a, long long b_re, long long b_im, long long c,
                          long long c1_re, long long c1_im, long long c2_re,
                          long long c2_im, int part);

/* ----------------------------------------------------------------------------
 * Poor-fit reference and window results in order
 * ---------------------------------------------------------------------------- */
void nsd_loop_ref_reset(int elements);
void nsd_loop_ref_clear(int elem);
void nsd_loop_window_start(int elem);
int nsd_loop_window_result(int elem, int phi_shift, int block_step, long long a,
                           long long b_re, long long b_im, long long c, long long c1_re,
                           long long c1_im, long long c2_re, long long c2_im,
                           long long py, int *r3_re, int *r3_im, int *rho2, int *resid,
                           int *seeding, int *reseed);
long long nsd_loop_ref_get(int elem, const char *field);

/* ----------------------------------------------------------------------------
 * Window sums for solver stimulus
 * ---------------------------------------------------------------------------- */
void nsd_loop_window(int seed, int log2n, int kind, double amplitude,
                     double r3_re, double r3_im, double snr_db,
                     double step_db, int step_pairs,
                     long long *a, long long *b_re, long long *b_im, long long *c,
                     long long *c1_re, long long *c1_im, long long *c2_re,
                     long long *c2_im, long long *py);

/* ----------------------------------------------------------------------------
 * Controller
 * ---------------------------------------------------------------------------- */
void nsd_loop_cfg_set(const char *name, long long value);
long long nsd_loop_cfg_get(const char *name);

void nsd_loop_ctrl_reset(int elements);
void nsd_loop_ctrl_enable(int elem);
void nsd_loop_ctrl_ident_start(int elem);
void nsd_loop_ctrl_abandon(int elem);
int nsd_loop_ctrl_result(int jacobian, int status, int elem, int seq,
                         int r3_re, int r3_im, int k00, int k01, int k10,
                         int k11, int k_exp, int mode, int obs_elem,
                         int obs_settled, int fe_next_seq);
int nsd_loop_ctrl_take(int jacobian, int status, int seeding, int elem, int seq,
                       int log2n, int r3_re, int r3_im, int k00, int k01, int k10,
                       int k11, int k_exp, int mode, int obs_elem, int obs_settled,
                       int fe_next_seq);
int nsd_loop_ctrl_grant(int elem, int fe_next_seq);
int nsd_loop_ctrl_tick(int fe_next_seq);
int nsd_loop_ctrl_clears(void);
int nsd_loop_ctrl_job_request(int *elem, int *j00, int *j01, int *j10,
                              int *j11);
void nsd_loop_ctrl_job_accept(void);
long long nsd_loop_ctrl_get(int elem, const char *field);

/* ----------------------------------------------------------------------------
 * Sequencer, one call per clock edge with the inputs of the cycle before it
 * ---------------------------------------------------------------------------- */
void nsd_loop_seq_reset(int elements);
void nsd_loop_seq_step(int tx_en, int load_strobe, int idle, int switch_pending,
                       int observed, int ident_done, int ident_fail, int converge,
                       int rollback, int park, int skew_done, int load_pending,
                       int restore_pending);
int nsd_loop_seq_get(int elem, const char *field);

/* Per-cycle outputs of the sequencer and controller, as the getters give them */
enum {
  NSD_LOOP_PEEK_MODE,
  NSD_LOOP_PEEK_ENABLE,
  NSD_LOOP_PEEK_IDENT_START,
  NSD_LOOP_PEEK_ABANDON,
  NSD_LOOP_PEEK_SKEW_START,
  NSD_LOOP_PEEK_GRANT,
  NSD_LOOP_PEEK_REFUSED,
  NSD_LOOP_PEEK_DAC_I,
  NSD_LOOP_PEEK_DAC_Q,
  NSD_LOOP_PEEK_LOAD_PENDING,
  NSD_LOOP_PEEK_REF_VALID,
  NSD_LOOP_PEEK_FIELDS
};
void nsd_loop_peek(int elements, long long *out, long long *refs, int *run);

/* ----------------------------------------------------------------------------
 * Fault-free twins of accepted faulty windows
 * ---------------------------------------------------------------------------- */
int nsd_loop_twin_expect(int elem, int seq, long long a, long long b_re, long long b_im,
                         long long c, long long c1_re, long long c1_im, long long c2_re,
                         long long c2_im, long long py, int twin_accept, int twin_block_step,
                         long long twin_a, long long twin_b_re, long long twin_b_im,
                         long long twin_c, long long twin_c1_re, long long twin_c1_im,
                         long long twin_c2_re, long long twin_c2_im, long long twin_py);
int nsd_loop_twin_outcome(int *elem, int *seq, int *status, int *r3_re, int *r3_im,
                          int *twin_status, int *twin_r3_re, int *twin_r3_im,
                          int *code_before_i, int *code_before_q, int *code_i, int *code_q,
                          int *twin_code_i, int *twin_code_q);
int nsd_loop_twin_drop(int seq);
void nsd_loop_twin_reset(void);
int nsd_loop_twin_errors(void);

#ifdef __cplusplus
}
#endif

#endif
