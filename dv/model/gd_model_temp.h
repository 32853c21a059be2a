#ifndef GD_MODEL_TEMP_H
#define GD_MODEL_TEMP_H

#include <stdint.h>

#define TEMP_NONE (-100000)
#define TEMP_UNKNOWN (-200000)
#define TEMP_RAW_NONE 0x800
#define TEMP_POINTS 8
#define TEMP_COEFS 40

#define STEP_RESULT_NONE 0
#define STEP_RESULT_BUILT 1
#define STEP_RESULT_BOUND 2
#define STEP_RESULT_STALE 3
#define STEP_RESULT_DROPPED 4
#define STEP_RESULT_ABORTED 5

/* core model state seen by the temperature part */
int64_t core_time(void);
int core_chains(void);
uint32_t core_active_ctrl(int chain);
uint32_t core_active_grid(void);
uint32_t core_active_hyst(void);
uint32_t core_coef_bound(void);
int core_active_valid(int chain);
int core_active_judged(int chain);
int core_active_temp(int chain);
void core_active_coef(int chain, int32_t coef[TEMP_COEFS][2]);
int core_blocked(int chain);
int core_shadow_busy(int chain);
void core_step_build(int chain, const int32_t coef[TEMP_COEFS][2], int temp);

/* events of the core model */
void temp_reset(void);
void temp_cycle(int rst);
void temp_grid_applied(int changed);
void temp_ctrl_applied(int chain, uint32_t before, uint32_t after);
void temp_invalidated(int chain, int step_building);
void temp_step_aborted(int chain);
void temp_step_replaced(int chain);
void temp_step_built(int chain);
void temp_step_swapped(int chain);
void temp_step_rolled_back(int chain, int temp);
void temp_job_arrived(int chain);
void temp_muted(int chain);
int temp_now(int chain);
int temp_over(int chain, int64_t first, int64_t last);
int temp_save_refusal(int chain);
void temp_save(int chain, int point);
void temp_clear_hold(int chain);
int temp_irq_hold(int *known);
void temp_irq_clear(void);

#endif
