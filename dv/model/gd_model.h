#ifndef GD_MODEL_H
#define GD_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

#define GD_MODEL_MAX_CHAINS 64
#define GD_MODEL_LATENCY 96
#define GD_MODEL_BND_ADVANCE 32
#define GD_MODEL_COMMIT_HOLD 136

/* counter selectors for gd_model_counter */
#define GD_MODEL_CNT_CLIP 0
#define GD_MODEL_CNT_SAT 1
#define GD_MODEL_CNT_OVF 2
#define GD_MODEL_CNT_UPDATES 3

/* slot count selectors for gd_model_guard_count */
#define GD_MODEL_SLOT_POWER 0
#define GD_MODEL_SLOT_CLIP 1
#define GD_MODEL_SLOT_SAT 2

/* flags of gd_model_guard_checks: the test keeps the slot edges quiet or the limits far
   from the counts, so the fault bits and CH_POWER are exact; with the faults flag every
   CH_STATUS read also compares PROBATION */
#define GD_MODEL_GUARD_FAULTS 0x1
#define GD_MODEL_GUARD_POWER 0x2

/* outcomes of a held-back software rollback */
#define GD_MODEL_RB_BEFORE 0
#define GD_MODEL_RB_STALE 1
#define GD_MODEL_RB_AFTER 2

/* set-up and per-cycle step */
void gd_model_init(int num_chains, int num_obs);
void gd_model_set_input(int chain, int data);
int gd_model_cycle(int rst, int strobe, int valid, int apb_done, int apb_setup_cycle,
                   int apb_write, int apb_addr, int apb_wdata, int apb_strb, int apb_err_seen,
                   int *apb_err_expected, int *apb_rdata_expected, int *apb_rdata_mask);
int gd_model_output(int chain);
int gd_model_apb_wait(int *most);
int gd_model_cycle_count(void);

/* events the model cannot see at the ports */
int gd_model_build_ready(int chain);
void gd_model_coef(int index, int coef_i, int coef_q);
int gd_model_image(int chain);
void gd_model_set_judged(int chain);
int gd_model_guard_rollback(int chain);
void gd_model_renewed(int chain);
void gd_model_faulted(int chain);
void gd_model_obs_running(int running);
void gd_model_obs_switch(int select, int enable);
int gd_model_update_ready(int chain);
int gd_model_window_temp(int chain, int offset);
void gd_model_temp_checks(int on);
void gd_model_boundary_now(int chain);
void gd_model_settle_active(int chain);
void gd_model_guard_checks(int flags);
void gd_model_defer_rollback(int chain, int on);
int gd_model_rollback_deferred(int chain);
int gd_model_resolve_rollback(int chain, int outcome);

/* state queries */
int gd_model_ch_status(int chain, int *mask);
int gd_model_counter(int chain, int which);
int gd_model_pending(void);
int gd_model_active_gen(void);
int gd_model_guard_count(int chain, int which);
int gd_model_muted(int chain);
int gd_model_verdict_fails(int e_stored, int e);
int gd_model_error_code(long long sxx, long long syy, long long syx_re, long long syx_im);
int gd_model_lut_word(int chain, int role, int branch, int entry, int half);
int gd_model_rsqrt(int idx);
int gd_model_power(int order, int entry);
int gd_model_cpulse(int stage, int tap);
int gd_model_active_cpulse(int stage, int tap);
int gd_model_cancel(int chain, int stage);

/* temperature interpolation */
void gd_model_temp_input(int valid, int chain, int value);
int gd_model_step_start(int chain);
int gd_model_step_due(int chain);
void gd_model_step_result(int chain, int result);
void gd_model_table_pending(int chain, int point, int on);
void gd_model_table_load(int chain, int point);
void gd_model_staged_coef(int index, int *coef_i, int *coef_q);
int gd_model_table_word(int chain, int point, int index, int half);
int gd_model_point_valid(int chain, int *mask);
int gd_model_table_set(int chain, int temp, int index, int *coef_i, int *coef_q);
int gd_model_ch_temp(int chain, int *mask);
int gd_model_ch_tstat(int chain, int *mask);
int gd_model_set_temp(int chain, int role);
int gd_model_set_coef(int chain, int role, int index, int half);
void gd_model_settle_set_temp(int chain, int temp);

#ifdef __cplusplus
}
#endif

#endif
