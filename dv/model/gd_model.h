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

/* set-up and per-cycle step */
void gd_model_init(int num_chains, int num_obs);
void gd_model_set_input(int chain, int data);
int gd_model_cycle(int rst, int strobe, int valid, int apb_done, int apb_setup_cycle,
                   int apb_write, int apb_addr, int apb_wdata, int apb_strb, int apb_err_seen,
                   int *apb_err_expected, int *apb_rdata_expected, int *apb_rdata_mask);
int gd_model_output(int chain);
int gd_model_cycle_count(void);

/* events the model cannot see at the ports */
int gd_model_build_ready(int chain);
void gd_model_coef(int index, int coef_i, int coef_q);
int gd_model_image(int chain);
void gd_model_set_judged(int chain);
void gd_model_obs_running(int running);

/* state queries */
int gd_model_ch_status(int chain, int *mask);
int gd_model_counter(int chain, int which);
int gd_model_pending(void);
int gd_model_active_gen(void);
int gd_model_lut_word(int chain, int role, int branch, int entry, int half);
int gd_model_rsqrt(int idx);
int gd_model_power(int order, int entry);

#ifdef __cplusplus
}
#endif

#endif
