/* =============================================================================
 * nsd_regs.h
 * Nisida-DPD register word addresses and fields
 * ============================================================================= */

#ifndef NSD_REGS_H
#define NSD_REGS_H

#define NSD_REG_ADDR_W 14u
#define NSD_REG_DATA_W 16u

/* Field helpers */
#define NSD_MASK(width)              ((1u << (width)) - 1u)
#define NSD_GET(value, lsb, width)   (((value) >> (lsb)) & NSD_MASK(width))
#define NSD_SET(value, lsb, width)   (((value) & NSD_MASK(width)) << (lsb))

/* -----------------------------------------------------------------------------
 * Identification and global control
 * ----------------------------------------------------------------------------- */
#define NSD_REG_ID           0x0000u
#define NSD_REG_VERSION      0x0001u
#define NSD_REG_BUILD        0x0002u
#define NSD_REG_SCRATCH      0x0003u
#define NSD_REG_CTRL         0x0010u
#define NSD_REG_LOAD_GUARD   0x0011u
#define NSD_REG_COMMAND      0x0012u
#define NSD_REG_ERROR        0x0013u
#define NSD_REG_IRQ_STATUS   0x0020u
#define NSD_REG_IRQ_ENABLE   0x0021u
#define NSD_REG_STARVE_LIMIT 0x0022u

#define NSD_ID_VALUE      0x4E53u
#define NSD_VERSION_VALUE 0x0101u

#define NSD_BUILD_ELEMENTS_LSB  0u
#define NSD_BUILD_ELEMENTS_W    3u
#define NSD_BUILD_LOG2N_LOW_LSB 8u
#define NSD_BUILD_LOG2N_LOW_W   5u

#define NSD_CTRL_ENABLE_LSB        0u
#define NSD_CTRL_ENABLE_W          4u
#define NSD_CTRL_FREEZE_BIT        4u
#define NSD_CTRL_BOUNDARY_LOAD_BIT 5u
#define NSD_CTRL_TLM_HOLD_BIT      6u

#define NSD_COMMAND_CNT_CLEAR_BIT 0u
#define NSD_COMMAND_SKEW_SEARCH_LSB 4u

#define NSD_ERROR_LOCKED_WRITE_BIT 0u

#define NSD_IRQ_ROLLBACK_BIT   0u
#define NSD_IRQ_IDENT_DONE_BIT 1u
#define NSD_IRQ_IDENT_FAIL_BIT 2u
#define NSD_IRQ_CONVERGE_BIT   3u
#define NSD_IRQ_ALARM_BIT      4u
#define NSD_IRQ_STARVE_BIT     5u
#define NSD_IRQ_W              6u

/* -----------------------------------------------------------------------------
 * Front end
 * ----------------------------------------------------------------------------- */
#define NSD_REG_DC_EN         0x0100u
#define NSD_REG_DC_SHIFT      0x0101u
#define NSD_REG_RAIL_MARGIN   0x0102u
#define NSD_REG_TX_DELAY      0x0103u
#define NSD_REG_GUARD_ON      0x0104u
#define NSD_REG_GUARD_OFF     0x0105u
#define NSD_REG_SETTLE_CYCLES 0x0106u
#define NSD_REG_WIN_LOG2      0x0107u

/* -----------------------------------------------------------------------------
 * Qualifier
 * ----------------------------------------------------------------------------- */
#define NSD_REG_PAPR_MIN   0x0200u
#define NSD_REG_PAPR_MAX   0x0201u
#define NSD_REG_CLIP_FRAC  0x0202u
#define NSD_REG_HIST_SHIFT 0x0203u
#define NSD_REG_OCC_BIN    0x0204u
#define NSD_REG_GAIN_TOL   0x0205u
#define NSD_REG_BLOCK_TOL  0x0206u
#define NSD_REG_GAP_RUN    0x0207u
#define NSD_REG_DC_LIMIT   0x0208u
#define NSD_REG_CREST_MIN  0x0209u
#define NSD_REG_LEVEL_TOL  0x020Au
#define NSD_REG_PWR_MIN    0x0210u
#define NSD_REG_PWR_MAX    0x0212u
#define NSD_REG_OCC_MIN    0x0214u
#define NSD_REG_GAP_FLOOR  0x0216u

/* -----------------------------------------------------------------------------
 * Solver
 * ----------------------------------------------------------------------------- */
#define NSD_REG_DET_TAU   0x0300u
#define NSD_REG_RESID_MAX 0x0301u
#define NSD_REG_JAC_TAU   0x0302u
#define NSD_REG_RESID_REF_LOG2      0x0303u
#define NSD_REG_RESID_REF_GAIN_LOG2 0x0304u
#define NSD_REG_POOR_FIT_RESEED     0x0305u

/* -----------------------------------------------------------------------------
 * Coefficient controller
 * ----------------------------------------------------------------------------- */
#define NSD_REG_CODE_MIN_I       0x0400u
#define NSD_REG_CODE_MAX_I       0x0401u
#define NSD_REG_CODE_MIN_Q       0x0402u
#define NSD_REG_CODE_MAX_Q       0x0403u
#define NSD_REG_STEP_MAX         0x0404u
#define NSD_REG_DELTA_LOG2       0x0405u
#define NSD_REG_IDENT_AVG_LOG2   0x0406u
#define NSD_REG_MU_ADAPT_LOG2    0x0407u
#define NSD_REG_MU_TRACK_LOG2    0x0408u
#define NSD_REG_MU_HALVE_UPDATES 0x0409u
#define NSD_REG_TRACK_HYST       0x040Au
#define NSD_REG_GOOD_THRESH      0x040Bu
#define NSD_REG_TRACK_COUNT      0x040Cu
#define NSD_REG_SAVE_COUNT       0x040Du
#define NSD_REG_IDENT_HOLDOFF    0x040Eu
#define NSD_REG_WD_GAIN_LOG2     0x040Fu
#define NSD_REG_WD_COUNT         0x0410u
#define NSD_REG_ADAPT_LIMIT      0x0411u
#define NSD_REG_TRIP_LIMIT       0x0412u
#define NSD_REG_CONV_FILT_LOG2   0x0413u
#define NSD_REG_WD_FLOOR_F       0x0414u
#define NSD_REG_WD_FLOOR         0x0420u

#define NSD_REG_START_BASE   0x0480u
#define NSD_REG_START_STRIDE 0x0010u
#define NSD_START_I_OFFSET   0u
#define NSD_START_Q_OFFSET   1u
#define NSD_REG_START_I(e)   (NSD_REG_START_BASE + (e) * NSD_REG_START_STRIDE + NSD_START_I_OFFSET)
#define NSD_REG_START_Q(e)   (NSD_REG_START_BASE + (e) * NSD_REG_START_STRIDE + NSD_START_Q_OFFSET)

/* -----------------------------------------------------------------------------
 * Sequencer and skew search
 * ----------------------------------------------------------------------------- */
#define NSD_REG_DWELL_RESULTS 0x0500u
#define NSD_REG_DWELL_WINDOWS 0x0501u

#define NSD_REG_SKEW_EN         0x0600u
#define NSD_REG_SKEW_AVG_LOG2   0x0601u
#define NSD_REG_SKEW_MARGIN     0x0602u
#define NSD_REG_SKEW_BUDGET     0x0603u
#define NSD_REG_SKEW_START_BASE 0x0610u
#define NSD_REG_SKEW_START(e)   (NSD_REG_SKEW_START_BASE + (e))

/* -----------------------------------------------------------------------------
 * Engine status
 * ----------------------------------------------------------------------------- */
#define NSD_REG_RUN_STATUS     0x1000u
#define NSD_REG_NEXT_SEQ       0x1001u
#define NSD_REG_OBS_SKEW       0x1002u
#define NSD_REG_ENABLE_REFUSED 0x1003u
#define NSD_REG_DC_EST_REF_I   0x1004u
#define NSD_REG_DC_EST_REF_Q   0x1005u
#define NSD_REG_DC_EST_OBS_I   0x1006u
#define NSD_REG_DC_EST_OBS_Q   0x1007u

#define NSD_RUN_STATE_LSB        0u
#define NSD_RUN_STATE_W          2u
#define NSD_RUN_OBS_ELEM_LSB     4u
#define NSD_RUN_OBS_ELEM_W       2u
#define NSD_RUN_OBS_SETTLED_BIT  6u
#define NSD_RUN_WINDOW_OPEN_BIT  8u
#define NSD_RUN_TAIL_PENDING_BIT 9u

/* -----------------------------------------------------------------------------
 * Per-element status
 * ----------------------------------------------------------------------------- */
#define NSD_REG_ELEM_BASE   0x1100u
#define NSD_REG_ELEM_STRIDE 0x0040u
#define NSD_REG_ELEM(e, offset) (NSD_REG_ELEM_BASE + (e) * NSD_REG_ELEM_STRIDE + (offset))

#define NSD_ELEM_STATE_OFFSET        0x00u
#define NSD_ELEM_DAC_I_OFFSET        0x01u
#define NSD_ELEM_DAC_Q_OFFSET        0x02u
#define NSD_ELEM_CODE_I_OFFSET       0x03u
#define NSD_ELEM_CODE_Q_OFFSET       0x04u
#define NSD_ELEM_GOOD_I_OFFSET       0x05u
#define NSD_ELEM_GOOD_Q_OFFSET       0x06u
#define NSD_ELEM_SKEW_CODE_OFFSET    0x07u
#define NSD_ELEM_RES_I_OFFSET        0x08u
#define NSD_ELEM_RES_Q_OFFSET        0x09u
#define NSD_ELEM_K_EXP_OFFSET        0x0Au
#define NSD_ELEM_RESID_REF_OFFSET    0x0Bu
#define NSD_ELEM_PHI_SHIFT_OFFSET    0x0Cu
#define NSD_ELEM_TRIP_CAUSE_OFFSET   0x0Du
#define NSD_ELEM_ERR_I_OFFSET        0x10u
#define NSD_ELEM_ERR_Q_OFFSET        0x12u
#define NSD_ELEM_GOOD_METRIC_OFFSET  0x14u
#define NSD_ELEM_J00_OFFSET          0x16u
#define NSD_ELEM_J01_OFFSET          0x18u
#define NSD_ELEM_J10_OFFSET          0x1Au
#define NSD_ELEM_J11_OFFSET          0x1Cu
#define NSD_ELEM_K00_OFFSET          0x1Eu
#define NSD_ELEM_K01_OFFSET          0x20u
#define NSD_ELEM_K10_OFFSET          0x22u
#define NSD_ELEM_K11_OFFSET          0x24u
#define NSD_ELEM_LOAD_COUNT_OFFSET   0x26u
#define NSD_ELEM_FILT_I_OFFSET       0x28u
#define NSD_ELEM_FILT_Q_OFFSET       0x2Au
#define NSD_ELEM_CENTRE_ERR_I_OFFSET 0x2Cu
#define NSD_ELEM_CENTRE_ERR_Q_OFFSET 0x2Eu
#define NSD_ELEM_WIDE_FIRST          0x10u
#define NSD_ELEM_WIDE_LAST           0x2Fu

#define NSD_STATE_MODE_LSB         0u
#define NSD_STATE_MODE_W           3u
#define NSD_STATE_ALARM_BIT        4u
#define NSD_STATE_LOAD_PENDING_BIT 5u
#define NSD_STATE_HELD_I_BIT       6u
#define NSD_STATE_HELD_Q_BIT       7u
#define NSD_STATE_IDENT_STEP_LSB   8u
#define NSD_STATE_IDENT_STEP_W     3u
#define NSD_STATE_MU_LOG2_LSB      12u
#define NSD_STATE_MU_LOG2_W        3u
#define NSD_STATE_REF_VALID_BIT    15u

/* Causes of the last watchdog trip */
#define NSD_TRIP_NONE   0u
#define NSD_TRIP_METRIC 1u
#define NSD_TRIP_LIMIT  2u
#define NSD_TRIP_GROWTH 3u
#define NSD_TRIP_BOUND  4u

/* Element modes */
#define NSD_MODE_DISABLED 0u
#define NSD_MODE_SKEW     1u
#define NSD_MODE_IDENTIFY 2u
#define NSD_MODE_ADAPT    3u
#define NSD_MODE_TRACK    4u
#define NSD_MODE_PARKED   5u

/* Run states */
#define NSD_RUN_HOLD  0u
#define NSD_RUN_DRAIN 1u
#define NSD_RUN_RUN   2u

/* -----------------------------------------------------------------------------
 * Last verdict and qualifier statistics
 * ----------------------------------------------------------------------------- */
#define NSD_REG_VERDICT      0x2000u
#define NSD_REG_VERDICT_SEQ  0x2001u
#define NSD_REG_CAUSE_MASK   0x2002u
#define NSD_REG_GAIN_DEV_MAX 0x2003u
#define NSD_REG_BLOCK_DEV_MAX 0x2004u
#define NSD_REG_CAUSE_MASK_HI 0x2005u
#define NSD_REG_PWR_X        0x2010u
#define NSD_REG_PWR_Y        0x2012u
#define NSD_REG_PEAK_X       0x2014u
#define NSD_REG_CLIP_PAIR    0x2016u
#define NSD_REG_OCC_COUNT    0x2018u
#define NSD_REG_CLIP_RAIL    0x2020u
#define NSD_REG_CLIP_RAIL_1  0x2022u
#define NSD_REG_CLIP_RAIL_2  0x2024u
#define NSD_REG_CLIP_RAIL_3  0x2026u
#define NSD_REG_CLIP_RAIL_N(r) (NSD_REG_CLIP_RAIL + 2u * (r))

#define NSD_VERDICT_ACCEPT_BIT 0u
#define NSD_VERDICT_BLOCK_STEP_BIT 1u
#define NSD_VERDICT_CAUSE_LSB  3u
#define NSD_VERDICT_CAUSE_W    5u
#define NSD_VERDICT_ELEM_LSB   8u
#define NSD_VERDICT_ELEM_W     2u
#define NSD_VERDICT_LOG2N_LSB  10u
#define NSD_VERDICT_LOG2N_W    5u
#define NSD_VERDICT_SEQ_PHI_SHIFT_LSB 8u
#define NSD_VERDICT_SEQ_PHI_SHIFT_W   4u

/* CAUSE_MASK holds causes 15:0 and CAUSE_MASK_HI the rest */
#define NSD_CAUSE_MASK_LOW_W 16u

/* Rails, in CLIP_RAIL order */
#define NSD_RAIL_REF_I 0u
#define NSD_RAIL_REF_Q 1u
#define NSD_RAIL_OBS_I 2u
#define NSD_RAIL_OBS_Q 3u

/* Outcome causes, in priority order */
#define NSD_CAUSE_NONE       0u
#define NSD_CAUSE_ABORT      1u
#define NSD_CAUSE_HALT       2u
#define NSD_CAUSE_TAIL       3u
#define NSD_CAUSE_OVERRUN    4u
#define NSD_CAUSE_GAP        5u
#define NSD_CAUSE_GAIN_STEP  6u
#define NSD_CAUSE_CLIP       7u
#define NSD_CAUSE_POWER_LOW  8u
#define NSD_CAUSE_POWER_HIGH 9u
#define NSD_CAUSE_PAPR_LOW   10u
#define NSD_CAUSE_PAPR_HIGH  11u
#define NSD_CAUSE_OCCUPANCY  12u
#define NSD_CAUSE_PHI_SAT    13u
#define NSD_CAUSE_PHI_SCALE  14u
#define NSD_CAUSE_GAP_RUN    15u
#define NSD_CAUSE_DC         16u
#define NSD_CAUSE_CREST      17u
#define NSD_CAUSE_BLOCK_LEVEL 18u
#define NSD_CAUSES           19u

/* Histogram copy, bin b as two words */
#define NSD_REG_HIST_BASE 0x2100u
#define NSD_REG_HIST_LAST 0x217Fu
#define NSD_REG_HIST(b)   (NSD_REG_HIST_BASE + 2u * (b))
#define NSD_HIST_BINS     64u

/* -----------------------------------------------------------------------------
 * Per-result telemetry
 * ----------------------------------------------------------------------------- */
#define NSD_REG_TLM_INFO   0x2200u
#define NSD_REG_TLM_SEQ    0x2201u
#define NSD_REG_TLM_RHO2   0x2202u
#define NSD_REG_TLM_RESID  0x2203u
#define NSD_REG_TLM_CODE_I 0x2204u
#define NSD_REG_TLM_CODE_Q 0x2205u
#define NSD_REG_TLM_R3_RE  0x2210u
#define NSD_REG_TLM_R3_IM  0x2212u
#define NSD_REG_TLM_ERR_I  0x2214u
#define NSD_REG_TLM_ERR_Q  0x2216u
#define NSD_REG_TLM_MISSED 0x2218u

#define NSD_TLM_STATUS_LSB 0u
#define NSD_TLM_STATUS_W   3u
#define NSD_TLM_SEEDING_BIT 3u
#define NSD_TLM_ELEM_LSB   4u
#define NSD_TLM_ELEM_W     2u
#define NSD_TLM_MODE_LSB   8u
#define NSD_TLM_MODE_W     3u
#define NSD_TLM_PHI_SHIFT_LSB 12u
#define NSD_TLM_PHI_SHIFT_W   4u

/* Solver status */
#define NSD_RES_OK       0u
#define NSD_RES_SINGULAR 1u
#define NSD_RES_RANGE    2u
#define NSD_RES_RESIDUAL 3u
#define NSD_RES_JAC_OK   4u
#define NSD_RES_JAC_ILL  5u
#define NSD_RES_BLOCK_STEP 6u

/* -----------------------------------------------------------------------------
 * Event counters, two words each
 * ----------------------------------------------------------------------------- */
#define NSD_REG_CNT_WINDOWS    0x3000u
#define NSD_REG_CNT_OUTCOMES   0x3002u
#define NSD_REG_CNT_ACCEPTS    0x3004u
#define NSD_REG_CNT_UPDATES    0x3006u
#define NSD_REG_CNT_STALE      0x3008u
#define NSD_REG_CNT_LOADS      0x300Au
#define NSD_REG_CNT_IDENT_DONE 0x300Cu
#define NSD_REG_CNT_IDENT_FAIL 0x300Eu
#define NSD_REG_CNT_ROLLBACKS  0x3010u
#define NSD_REG_CNT_CONVERGE   0x3012u
#define NSD_REG_CNT_ALARMS     0x3014u
#define NSD_REG_CNT_SWITCHES   0x3016u
#define NSD_REG_CNT_HOLDS      0x3018u
#define NSD_REG_CNT_RESEEDS    0x301Au
#define NSD_EVENT_COUNTERS     14u

/* Cause c at the first base below CAUSE2_FIRST and at the second from it */
#define NSD_REG_CNT_CAUSE_BASE  0x3040u
#define NSD_REG_CNT_CAUSE2_BASE 0x3070u
#define NSD_CAUSE2_FIRST        14u
#define NSD_REG_CNT_CAUSE(c)                                  \
  ((c) < NSD_CAUSE2_FIRST ? NSD_REG_CNT_CAUSE_BASE + 2u * (c) \
                          : NSD_REG_CNT_CAUSE2_BASE + 2u * ((c) - NSD_CAUSE2_FIRST))
#define NSD_REG_CNT_STATUS_BASE 0x3060u
#define NSD_REG_CNT_STATUS(s)   (NSD_REG_CNT_STATUS_BASE + 2u * (s))
#define NSD_STATUS_COUNTERS     7u
#define NSD_REG_CNT_LAST        0x3079u

/* -----------------------------------------------------------------------------
 * Reset values
 * ----------------------------------------------------------------------------- */
#define NSD_RESET_LOAD_GUARD       16u
#define NSD_RESET_STARVE_LIMIT     256u
#define NSD_RESET_DC_EN            1u
#define NSD_RESET_DC_SHIFT         12u
#define NSD_RESET_RAIL_MARGIN      2u
#define NSD_RESET_TX_DELAY         0u
#define NSD_RESET_GUARD_ON         16u
#define NSD_RESET_GUARD_OFF        16u
#define NSD_RESET_SETTLE_CYCLES    64u
#define NSD_RESET_WIN_LOG2         10u
#define NSD_RESET_PAPR_MIN         0x10u
#define NSD_RESET_PAPR_MAX         0x80u
#define NSD_RESET_CLIP_FRAC        0x0100u
#define NSD_RESET_HIST_SHIFT       11u
#define NSD_RESET_OCC_BIN          1u
#define NSD_RESET_GAIN_TOL         32u
#define NSD_RESET_PWR_MIN          256u
#define NSD_RESET_PWR_MAX          0x20000u
#define NSD_RESET_OCC_MIN          16u
#define NSD_RESET_GAP_FLOOR        64u
#define NSD_RESET_DET_TAU          0x0400u
#define NSD_RESET_RESID_MAX        0x0080u
#define NSD_RESET_JAC_TAU          0x1000u
#define NSD_RESET_CODE_MIN         0u
#define NSD_RESET_CODE_MAX         255u
#define NSD_RESET_STEP_MAX         15u
#define NSD_RESET_DELTA_LOG2       3u
#define NSD_RESET_IDENT_AVG_LOG2   3u
#define NSD_RESET_MU_ADAPT_LOG2    0u
#define NSD_RESET_MU_TRACK_LOG2    6u
#define NSD_RESET_MU_HALVE_UPDATES 4u
#define NSD_RESET_TRACK_HYST       0x400u
#define NSD_RESET_GOOD_THRESH      0x0900u
#define NSD_RESET_TRACK_COUNT      4u
#define NSD_RESET_SAVE_COUNT       8u
#define NSD_RESET_IDENT_HOLDOFF    16u
#define NSD_RESET_WD_GAIN_LOG2     2u
#define NSD_RESET_WD_COUNT         3u
#define NSD_RESET_ADAPT_LIMIT      255u
#define NSD_RESET_TRIP_LIMIT       3u
#define NSD_RESET_WD_FLOOR         0x00040000u
#define NSD_RESET_START_CODE       128u
#define NSD_RESET_DWELL_RESULTS    8u
#define NSD_RESET_DWELL_WINDOWS    32u
#define NSD_RESET_SKEW_EN          0u
#define NSD_RESET_SKEW_AVG_LOG2    2u
#define NSD_RESET_SKEW_MARGIN      0x0010u
#define NSD_RESET_SKEW_BUDGET      16u
#define NSD_RESET_SKEW_START       32u
#define NSD_RESET_BLOCK_TOL        8u
#define NSD_RESET_RESID_REF_LOG2   3u
#define NSD_RESET_RESID_REF_GAIN_LOG2 2u
#define NSD_RESET_POOR_FIT_RESEED  16u
#define NSD_RESET_CONV_FILT_LOG2   6u
#define NSD_RESET_WD_FLOOR_F       0x2000u
#define NSD_RESET_GAP_RUN          16u
#define NSD_RESET_DC_LIMIT         512u
#define NSD_RESET_CREST_MIN        16u
#define NSD_RESET_LEVEL_TOL        80u

#endif
