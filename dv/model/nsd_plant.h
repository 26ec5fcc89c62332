/* =============================================================================
 * nsd_plant.h
 * Behavioral plant of the testbench, DPI entry points
 * ============================================================================= */

#ifndef NSD_PLANT_H
#define NSD_PLANT_H

#ifdef __cplusplus
extern "C" {
#endif

/* ---------------------------------------------------------------------------
 * Set-up
 * --------------------------------------------------------------------------- */
int    nsd_plant_init(const char *x_path, int elements, int seed);
int    nsd_plant_set(const char *name, double value);
int    nsd_plant_set_elem(int elem, const char *name, double value);
double nsd_plant_get(int elem, const char *name);
int    nsd_plant_fault(const char *kind, int index, long long start,
                       long long length, double value);
void   nsd_plant_clear_faults(void);
int    nsd_plant_errors(void);

/* ---------------------------------------------------------------------------
 * Per cycle
 * --------------------------------------------------------------------------- */
void nsd_plant_dac(int elem, int code_i, int code_q, int load);
void nsd_plant_step(int obs_sel, int obs_skew, int *ref_i, int *ref_q,
                    int *obs_i, int *obs_q);

/* ---------------------------------------------------------------------------
 * Fault-free twin
 * --------------------------------------------------------------------------- */
int  nsd_plant_fault_twin(const char *kind, int index, long long start, long long length,
                          double value, long long twin_length);
void nsd_plant_twin_words(int *ref_i, int *ref_q, int *obs_i, int *obs_q, int *twin_ref_i,
                          int *twin_ref_q, int *twin_obs_i, int *twin_obs_q);
void nsd_plant_cancel_from(long long start);

#ifdef __cplusplus
}
#endif

#endif
