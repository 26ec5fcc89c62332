/* =============================================================================
 * nsd_model_cycle.c
 * Per-cycle model calls gathered into single DPI calls
 * ============================================================================= */

#include "nsd_model_obs.h"
#include "nsd_plant.h"

/* Verilator compiles this file as C++, so the DPI entry points need C linkage */
#ifdef __cplusplus
extern "C" {
#endif
void nsd_plant_cycle(int elements, const int *dac, int obs_sel, int obs_skew, int *words);
void nsd_plant_twin_block(int *words);
void nsd_obs_cycle(int elements, const int *in, int *out, long long *sums);
void nsd_obs_twin_block(const int *in);
#ifdef __cplusplus
}
#endif

/* Every argument of a DPI call costs the simulator more than the models spend
 * on a cycle, so the testbench passes each cycle's inputs and outputs as
 * arrays. The calls below keep the order of the single calls they replace. */

/* ---------------------------------------------------------------------------
 * Plant
 * --------------------------------------------------------------------------- */
/* dac holds code_i, code_q and load of each element */
void nsd_plant_cycle(int elements, const int *dac, int obs_sel, int obs_skew, int *words) {
  for (int elem = 0; elem < elements; elem++)
    nsd_plant_dac(elem, dac[3 * elem], dac[3 * elem + 1], dac[3 * elem + 2]);
  nsd_plant_step(obs_sel, obs_skew, &words[0], &words[1], &words[2], &words[3]);
}

void nsd_plant_twin_block(int *words) {
  nsd_plant_twin_words(&words[0], &words[1], &words[2], &words[3], &words[4], &words[5],
                       &words[6], &words[7]);
}

/* ---------------------------------------------------------------------------
 * Observation model, one step and every output it predicts
 * --------------------------------------------------------------------------- */
enum {
  OBS_IN_LOOK,
  OBS_IN_RST_N,
  OBS_IN_ADC_VALID,
  OBS_IN_REF_I,
  OBS_IN_REF_Q,
  OBS_IN_OBS_I,
  OBS_IN_OBS_Q,
  OBS_IN_TX_EN,
  OBS_IN_WIN_EN,
  OBS_IN_ELEM,
  OBS_IN_BLANK_START,
  OBS_IN_DAC_LOAD,
  OBS_IN_SNAP_RELEASE
};

/* Output slots, in the order of the checker's unpacking */
enum {
  OBS_OUT_FE_PAIR,
  OBS_OUT_FE_FIRST,
  OBS_OUT_FE_LAST,
  OBS_OUT_FE_CLIP,
  OBS_OUT_FE_RAIL_HIT,
  OBS_OUT_FE_ABORT,
  OBS_OUT_FE_ABORT_CAUSE,
  OBS_OUT_FE_TAG,
  OBS_OUT_FE_X_RE,
  OBS_OUT_FE_X_IM,
  OBS_OUT_FE_Y_RE,
  OBS_OUT_FE_Y_IM,
  OBS_OUT_FE_X_POW,
  OBS_OUT_FE_Y_POW,
  OBS_OUT_FE_SERVICE,
  OBS_OUT_TAIL_VALID,
  OBS_OUT_TAIL_OK,
  OBS_OUT_TAIL_HALT,
  OBS_OUT_TAIL_TAG,
  OBS_OUT_V_VALID,
  OBS_OUT_V_ACCEPT,
  OBS_OUT_V_CAUSE,
  OBS_OUT_V_MASK,
  OBS_OUT_V_TAG,
  OBS_OUT_V_BLOCK_STEP,
  OBS_OUT_S_TAG,
  OBS_OUT_S_PWR_X,
  OBS_OUT_S_PWR_Y,
  OBS_OUT_S_PEAK_X,
  OBS_OUT_S_CLIP0,
  OBS_OUT_S_CLIP1,
  OBS_OUT_S_CLIP2,
  OBS_OUT_S_CLIP3,
  OBS_OUT_S_CLIP_PAIR,
  OBS_OUT_S_OCC_COUNT,
  OBS_OUT_S_GAIN_DEV,
  OBS_OUT_S_BLOCK_DEV,
  OBS_OUT_C_VALID,
  OBS_OUT_C_OVERRUN,
  OBS_OUT_C_TAG,
  OBS_OUT_C_PHI_SAT,
  OBS_OUT_C_PHI_LOW,
  OBS_OUT_B_FE,
  OBS_OUT_B_QUAL,
  OBS_OUT_B_CORR,
  OBS_OUT_ST_DC_REF_I,
  OBS_OUT_ST_DC_REF_Q,
  OBS_OUT_ST_DC_OBS_I,
  OBS_OUT_ST_DC_OBS_Q,
  OBS_OUT_ST_OPEN,
  OBS_OUT_ST_TAIL,
  OBS_OUT_ST_NEXT_SEQ,
  OBS_OUT_N_VALID,
  OBS_OUT_N_TAG,
  OBS_OUT_FE_PHI_MARGIN,
  OBS_OUT_PHI_STORE
};

void nsd_obs_cycle(int elements, const int *in, int *out, long long *sums) {
  nsd_obs_look(in[OBS_IN_LOOK]);
  nsd_obs_step(in[OBS_IN_RST_N], in[OBS_IN_ADC_VALID], in[OBS_IN_REF_I], in[OBS_IN_REF_Q],
               in[OBS_IN_OBS_I], in[OBS_IN_OBS_Q], in[OBS_IN_TX_EN], in[OBS_IN_WIN_EN],
               in[OBS_IN_ELEM], in[OBS_IN_BLANK_START], in[OBS_IN_DAC_LOAD],
               in[OBS_IN_SNAP_RELEASE]);

  (void)nsd_obs_fe(&out[OBS_OUT_FE_PAIR], &out[OBS_OUT_FE_FIRST], &out[OBS_OUT_FE_LAST],
                   &out[OBS_OUT_FE_CLIP], &out[OBS_OUT_FE_RAIL_HIT], &out[OBS_OUT_FE_ABORT],
                   &out[OBS_OUT_FE_ABORT_CAUSE], &out[OBS_OUT_FE_TAG], &out[OBS_OUT_FE_X_RE],
                   &out[OBS_OUT_FE_X_IM], &out[OBS_OUT_FE_Y_RE], &out[OBS_OUT_FE_Y_IM],
                   &out[OBS_OUT_FE_X_POW], &out[OBS_OUT_FE_Y_POW]);
  out[OBS_OUT_FE_SERVICE] = nsd_obs_service();
  out[OBS_OUT_FE_PHI_MARGIN] = nsd_obs_phi_margin();
  out[OBS_OUT_TAIL_VALID] =
      nsd_obs_tail(&out[OBS_OUT_TAIL_OK], &out[OBS_OUT_TAIL_HALT], &out[OBS_OUT_TAIL_TAG]);
  out[OBS_OUT_V_VALID] = nsd_obs_verdict(&out[OBS_OUT_V_ACCEPT], &out[OBS_OUT_V_CAUSE],
                                         &out[OBS_OUT_V_MASK], &out[OBS_OUT_V_TAG]);
  out[OBS_OUT_V_BLOCK_STEP] = nsd_obs_block_step();
  nsd_obs_stats(&out[OBS_OUT_S_TAG], &out[OBS_OUT_S_PWR_X], &out[OBS_OUT_S_PWR_Y],
                &out[OBS_OUT_S_PEAK_X], &out[OBS_OUT_S_CLIP0], &out[OBS_OUT_S_CLIP1],
                &out[OBS_OUT_S_CLIP2], &out[OBS_OUT_S_CLIP3], &out[OBS_OUT_S_CLIP_PAIR],
                &out[OBS_OUT_S_OCC_COUNT], &out[OBS_OUT_S_GAIN_DEV]);
  out[OBS_OUT_S_BLOCK_DEV] = nsd_obs_block_dev_max();
  out[OBS_OUT_C_VALID] = nsd_obs_close(&out[OBS_OUT_C_OVERRUN], &out[OBS_OUT_C_TAG]);
  out[OBS_OUT_C_PHI_SAT] = nsd_obs_phi_sat();
  out[OBS_OUT_C_PHI_LOW] = nsd_obs_phi_low();
  nsd_obs_busy(&out[OBS_OUT_B_FE], &out[OBS_OUT_B_QUAL], &out[OBS_OUT_B_CORR]);
  for (int elem = 0; elem < elements; elem++)
    out[OBS_OUT_PHI_STORE + elem] = nsd_obs_phi_store(elem);
  nsd_obs_status(&out[OBS_OUT_ST_DC_REF_I], &out[OBS_OUT_ST_DC_REF_Q], &out[OBS_OUT_ST_DC_OBS_I],
                 &out[OBS_OUT_ST_DC_OBS_Q], &out[OBS_OUT_ST_OPEN], &out[OBS_OUT_ST_TAIL],
                 &out[OBS_OUT_ST_NEXT_SEQ]);
  out[OBS_OUT_N_VALID] = nsd_obs_snap(&out[OBS_OUT_N_TAG], &sums[0], &sums[1], &sums[2], &sums[3],
                                      &sums[4], &sums[5], &sums[6], &sums[7], &sums[8]);
}

/* ---------------------------------------------------------------------------
 * Fault-free twin of the observation model
 * --------------------------------------------------------------------------- */
/* The inputs of nsd_obs_twin_cycle, in its argument order */
void nsd_obs_twin_block(const int *in) {
  nsd_obs_twin_cycle(in[0], in[1], in[2], in[3], in[4], in[5], in[6], in[7], in[8], in[9],
                     in[10], in[11], in[12], in[13], in[14], in[15], in[16]);
}
