#include "gd_model.h"
#include "gd_model_temp.h"

#include <string.h>

#define CTRL_ADAPT_EN 0x8u
#define CTRL_TEMP_EN 0x10u
#define READING_DELAY 2
#define TEMP_SETTLE 16
#define SAVE_SURE_BUSY 40
#define SAVE_LONGEST 4000
#define STEP_COMPUTE_LONGEST 530
#define HISTORY 64

typedef struct {
  int temp;
  int64_t temp_change;
  int history_value[HISTORY];
  int64_t history_cycle[HISTORY];
  int history_count;
  int32_t point[TEMP_POINTS][TEMP_COEFS][2];
  int valid[TEMP_POINTS];
  int valid_unknown[TEMP_POINTS];
  int64_t valid_change[TEMP_POINTS];
  int load_pending[TEMP_POINTS];
  int cleared_in_load[TEMP_POINTS];

  int step_started;
  int64_t step_start;
  int64_t step_settle;
  int result;
  int result_known;
  int hold;
  int held;
  int hold_temp;
  int64_t hold_change;
} temp_chain_t;

typedef struct {
  int valid;
  int chain;
  int value;
  int64_t apply;
} reading_t;

static temp_chain_t tch[GD_MODEL_MAX_CHAINS];
static reading_t offered;
static reading_t queued[READING_DELAY + 1];
static int n_queued;
static int irq_hold;
static int64_t irq_change;
static int save_chain = -1;
static int save_point;
static int64_t save_cycle = -1000000;

static const int32_t reciprocal[8] = {0, 65536, 32768, 21845, 16384, 13107, 10923, 9362};

static int sext12(uint32_t value) {
  value &= 0xfffu;
  return (int)(value ^ 0x800u) - 0x800;
}

static int64_t asr64(int64_t value, int shift) {
  if (value >= 0) return value >> shift;
  return -((-(value + 1)) >> shift) - 1;
}

static int32_t sat32(int64_t value) {
  if (value > 2147483647ll) return 2147483647;
  if (value < -2147483648ll) return (int32_t)(-2147483647 - 1);
  return (int32_t)value;
}

static int hysteresis(void) {
  int hyst = (int)(core_active_hyst() & 0xfffu);
  return hyst == 0 ? 1 : hyst;
}

static int distance(int a, int b) { return a > b ? a - b : b - a; }

static int grid_point(int k) {
  uint32_t grid = core_active_grid();
  return sext12(grid) + (k << ((grid >> 16) & 0xfu));
}

static void point_changed(int c, int k) { tch[c].valid_change[k] = core_time(); }

static void clear_point(int c, int k) {
  temp_chain_t *ch = &tch[c];
  if (ch->load_pending[k]) ch->cleared_in_load[k] = 1;
  if (save_chain == c && save_point == k && core_time() - save_cycle < SAVE_LONGEST)
    ch->valid_unknown[k] = 1;
  else
    ch->valid_unknown[k] = 0;
  ch->valid[k] = 0;
  point_changed(c, k);
}

static void clear_chain(int c) {
  int k;
  for (k = 0; k < TEMP_POINTS; k++) clear_point(c, k);
}

/* table set for a temperature; 0 when no point is valid */
static int table_set(int c, int temp, int32_t out[TEMP_COEFS][2]) {
  const temp_chain_t *ch = &tch[c];
  int step = (int)((core_active_grid() >> 16) & 0xfu);
  int lo = -1, hi = -1, k, j, half;
  for (k = 0; k < TEMP_POINTS; k++) {
    if (!ch->valid[k]) continue;
    if (grid_point(k) <= temp) lo = k;
    if (grid_point(k) >= temp && hi < 0) hi = k;
  }
  if (lo < 0 && hi < 0) return 0;
  if (lo < 0 || hi < 0 || lo == hi) {
    memcpy(out, ch->point[lo < 0 ? hi : lo], sizeof(ch->point[0]));
    return 1;
  }
  {
    int n = hi - lo;
    int64_t d = (int64_t)temp - grid_point(lo);
    int64_t f = (d * reciprocal[n]) >> step;
    if (f > 65536) f = 65536;
    for (j = 0; j < TEMP_COEFS; j++)
      for (half = 0; half < 2; half++) {
        int64_t low = ch->point[lo][j][half];
        int64_t diff = (int64_t)ch->point[hi][j][half] - low;
        out[j][half] = sat32(low + asr64(f * diff + 32768, 16));
      }
  }
  return 1;
}

static int any_valid(int c) {
  int k;
  for (k = 0; k < TEMP_POINTS; k++)
    if (tch[c].valid[k]) return 1;
  return 0;
}

static int eligible(int c) {
  const temp_chain_t *ch = &tch[c];
  uint32_t ctrl = core_active_ctrl(c);
  int set_temp;
  if (!(ctrl & CTRL_TEMP_EN) || (ctrl & CTRL_ADAPT_EN)) return 0;
  if (ch->temp == TEMP_NONE || !any_valid(c) || ch->hold || core_blocked(c)) return 0;
  set_temp = core_active_temp(c);
  if (!core_active_valid(c) || set_temp == TEMP_NONE) return 1;
  if (set_temp == TEMP_UNKNOWN) return 0;
  return distance(ch->temp, set_temp) >= hysteresis();
}

static void start_hold(int c, int temp) {
  temp_chain_t *ch = &tch[c];
  ch->hold = 1;
  ch->held = 1;
  ch->hold_temp = temp;
  ch->hold_change = core_time();
  irq_hold = 1;
  irq_change = core_time();
}

/* a queued step may be dropped at any later start of the builder, so its result is unknown */
static void maybe_dropped(int c) {
  if (!tch[c].step_started) tch[c].result_known = 0;
}

/* core events */

void temp_reset(void) {
  int c, k;
  memset(tch, 0, sizeof(tch));
  for (c = 0; c < GD_MODEL_MAX_CHAINS; c++) {
    tch[c].temp = TEMP_NONE;
    tch[c].result_known = 1;
    tch[c].temp_change = core_time();
    tch[c].hold_change = core_time();
    for (k = 0; k < TEMP_POINTS; k++) tch[c].valid_change[k] = core_time();
  }
  memset(&offered, 0, sizeof(offered));
  n_queued = 0;
  irq_hold = 0;
  irq_change = core_time();
  save_chain = -1;
  save_cycle = -1000000;
}

void temp_cycle(int rst) {
  int64_t t = core_time();
  int c, i;
  if (rst) {
    offered.valid = 0;
    return;
  }
  if (offered.valid && offered.chain < core_chains() && (offered.value & 0xfff) != TEMP_RAW_NONE &&
      n_queued <= READING_DELAY) {
    queued[n_queued] = offered;
    queued[n_queued].apply = t + READING_DELAY;
    n_queued++;
  }
  offered.valid = 0;
  while (n_queued > 0 && queued[0].apply <= t) {
    temp_chain_t *ch = &tch[queued[0].chain];
    int value = sext12((uint32_t)queued[0].value);
    if (ch->temp != value) {
      ch->temp = value;
      ch->temp_change = t;
      ch->history_value[ch->history_count % HISTORY] = value;
      ch->history_cycle[ch->history_count % HISTORY] = t;
      ch->history_count++;
    }
    for (i = 1; i < n_queued; i++) queued[i - 1] = queued[i];
    n_queued--;
  }
  for (c = 0; c < core_chains(); c++) {
    temp_chain_t *ch = &tch[c];
    if (ch->hold && ch->temp != TEMP_NONE && distance(ch->temp, ch->hold_temp) >= hysteresis()) {
      ch->hold = 0;
      ch->hold_change = t;
    }
  }
}

void temp_grid_applied(int changed) {
  int c;
  if (!changed) return;
  for (c = 0; c < core_chains(); c++) {
    clear_chain(c);
    maybe_dropped(c);
  }
}

void temp_ctrl_applied(int c, uint32_t before, uint32_t after) {
  if (((before ^ after) & (CTRL_TEMP_EN | CTRL_ADAPT_EN)) != 0) maybe_dropped(c);
}

void temp_invalidated(int c, int step_building) {
  clear_chain(c);
  if (step_building) {
    tch[c].step_started = 0;
    tch[c].result = STEP_RESULT_STALE;
    tch[c].result_known = 1;
  } else {
    maybe_dropped(c);
  }
}

/* a step aborted while it may still compute shows STEP_STARTED and its old result until its set is
   written */
void temp_step_aborted(int c) {
  if (tch[c].step_started) tch[c].step_settle = tch[c].step_start + STEP_COMPUTE_LONGEST;
  tch[c].step_started = 0;
  tch[c].result = STEP_RESULT_ABORTED;
  tch[c].result_known = 1;
}

/* an init or image queued behind a started step replaces its result once both are built */
void temp_step_replaced(int c) {
  tch[c].step_started = 0;
  tch[c].result_known = 0;
}

void temp_step_built(int c) {
  tch[c].result = STEP_RESULT_BUILT;
  tch[c].result_known = 1;
}

void temp_step_swapped(int c) { tch[c].step_started = 0; }

void temp_step_rolled_back(int c, int temp) { start_hold(c, temp); }

void temp_job_arrived(int c) { maybe_dropped(c); }

void temp_muted(int c) { maybe_dropped(c); }

int temp_now(int c) { return tch[c].temp; }

/* the temperature held in every cycle from first to last, TEMP_UNKNOWN when it changed in
   between or the history no longer reaches back that far */
int temp_over(int c, int64_t first, int64_t last) {
  const temp_chain_t *ch = &tch[c];
  int i, value = TEMP_NONE;
  int oldest = ch->history_count > HISTORY ? ch->history_count - HISTORY : 0;
  if (ch->history_count > HISTORY && ch->history_cycle[oldest % HISTORY] > first) return TEMP_UNKNOWN;
  for (i = oldest; i < ch->history_count; i++) {
    int64_t cycle = ch->history_cycle[i % HISTORY];
    if (cycle > first && cycle <= last) return TEMP_UNKNOWN;
    if (cycle <= first) value = ch->history_value[i % HISTORY];
  }
  return value;
}

/* 1 refused, 0 accepted, -1 either */
int temp_save_refusal(int c) {
  int64_t since = core_time() - save_cycle;
  if (!core_active_valid(c) || !core_active_judged(c)) return 1;
  if (since < SAVE_SURE_BUSY) return 1;
  if (since < SAVE_LONGEST) return -1;
  return 0;
}

void temp_save(int c, int k) {
  core_active_coef(c, tch[c].point[k]);
  tch[c].valid[k] = 1;
  tch[c].valid_unknown[k] = 0;
  point_changed(c, k);
  save_chain = c;
  save_point = k;
  save_cycle = core_time();
}

void temp_clear_hold(int c) {
  temp_chain_t *ch = &tch[c];
  if (ch->hold || ch->held) ch->hold_change = core_time();
  ch->hold = 0;
  ch->held = 0;
}

int temp_irq_hold(int *known) {
  *known = core_time() >= irq_change + TEMP_SETTLE;
  return irq_hold;
}

void temp_irq_clear(void) { irq_hold = 0; }

/* public interface */

void gd_model_temp_input(int valid, int chain, int value) {
  offered.valid = valid;
  offered.chain = chain & 0x3f;
  offered.value = value & 0xfff;
}

/* the design started a step of the chain: 1 when it builds, 2 when it fails the bound
   check, -1 when the chain is not eligible, -2 when its shadow is taken */
int gd_model_step_start(int chain) {
  temp_chain_t *ch = &tch[chain];
  int32_t table_now[TEMP_COEFS][2], table_then[TEMP_COEFS][2], active[TEMP_COEFS][2];
  int32_t result[TEMP_COEFS][2];
  int64_t bound = core_coef_bound();
  int set_temp = core_active_temp(chain);
  int delta = core_active_valid(chain) && set_temp != TEMP_NONE;
  int j, half, fails = 0;
  if (!eligible(chain)) return -1;
  if (core_shadow_busy(chain)) return -2;
  table_set(chain, ch->temp, table_now);
  if (delta) {
    table_set(chain, set_temp, table_then);
    core_active_coef(chain, active);
  }
  for (j = 0; j < TEMP_COEFS; j++)
    for (half = 0; half < 2; half++) {
      int64_t value = table_now[j][half];
      if (delta) value = sat32((int64_t)active[j][half] + table_now[j][half] - table_then[j][half]);
      result[j][half] = (int32_t)value;
      if ((value < 0 ? -value : value) > bound) fails = 1;
    }
  if (fails) {
    ch->result = STEP_RESULT_BOUND;
    ch->result_known = 1;
    start_hold(chain, ch->temp);
    return 2;
  }
  core_step_build(chain, (const int32_t(*)[2])result, ch->temp);
  ch->step_started = 1;
  ch->step_start = core_time();
  return 1;
}

int gd_model_step_due(int chain) { return eligible(chain) && !tch[chain].step_started; }

void gd_model_step_result(int chain, int result) {
  tch[chain].result = result;
  tch[chain].result_known = 1;
}

void gd_model_table_pending(int chain, int point, int on) {
  tch[chain].load_pending[point] = on;
  tch[chain].cleared_in_load[point] = 0;
  point_changed(chain, point);
}

/* a table load that ended with every beat OKAY, from the staged coefficients */
void gd_model_table_load(int chain, int point) {
  temp_chain_t *ch = &tch[chain];
  int j;
  for (j = 0; j < TEMP_COEFS; j++) gd_model_staged_coef(j, &ch->point[point][j][0], &ch->point[point][j][1]);
  ch->valid[point] = !ch->cleared_in_load[point];
  ch->valid_unknown[point] = ch->cleared_in_load[point];
  ch->load_pending[point] = 0;
  ch->cleared_in_load[point] = 0;
  point_changed(chain, point);
}

int gd_model_table_word(int chain, int point, int index, int half) {
  return tch[chain].point[point][index][half & 1];
}

int gd_model_point_valid(int chain, int *mask) {
  int k, value = 0, known = 0;
  for (k = 0; k < TEMP_POINTS; k++) {
    const temp_chain_t *ch = &tch[chain];
    value |= ch->valid[k] << k;
    if (!ch->load_pending[k] && !ch->valid_unknown[k] &&
        core_time() >= ch->valid_change[k] + TEMP_SETTLE &&
        !(save_chain == chain && save_point == k && core_time() - save_cycle < SAVE_LONGEST))
      known |= 1 << k;
  }
  *mask = known;
  return value;
}

int gd_model_table_set(int chain, int temp, int index, int *coef_i, int *coef_q) {
  int32_t set[TEMP_COEFS][2];
  if (!table_set(chain, temp, set)) return 0;
  *coef_i = set[index][0];
  *coef_q = set[index][1];
  return 1;
}

int gd_model_ch_temp(int chain, int *mask) {
  const temp_chain_t *ch = &tch[chain];
  int set_temp = core_active_valid(chain) ? core_active_temp(chain) : TEMP_NONE;
  uint32_t value = 0, known = 0;
  int valid_mask;
  value |= (uint32_t)(ch->temp == TEMP_NONE ? TEMP_RAW_NONE : ch->temp & 0xfff);
  if (core_time() >= ch->temp_change + TEMP_SETTLE) known |= 0xfffu;
  value |= (uint32_t)(set_temp == TEMP_NONE ? TEMP_RAW_NONE : set_temp & 0xfff) << 12;
  if (set_temp != TEMP_UNKNOWN) known |= 0xfffu << 12;
  value |= (uint32_t)gd_model_point_valid(chain, &valid_mask) << 24;
  known |= (uint32_t)valid_mask << 24;
  *mask = (int)known;
  return (int)value;
}

int gd_model_ch_tstat(int chain, int *mask) {
  const temp_chain_t *ch = &tch[chain];
  uint32_t value = 0, known = 0;
  int settled = core_time() >= ch->temp_change + TEMP_SETTLE &&
                core_time() >= ch->hold_change + TEMP_SETTLE;
  if (ch->step_started) {
    value |= 0x4u;
    known |= 0x3u;
  } else if (!eligible(chain) && settled && core_active_temp(chain) != TEMP_UNKNOWN) {
    known |= 0x1u;
  }
  if (core_time() >= ch->step_settle) known |= 0x4u;
  value |= (uint32_t)ch->hold << 3;
  value |= (uint32_t)ch->held << 4;
  if (settled) known |= 0x18u;
  value |= (uint32_t)ch->result << 5;
  if (ch->result_known && core_time() >= ch->step_settle) known |= 0xe0u;
  value |= (uint32_t)(ch->hold_temp & 0xfff) << 8;
  known |= 0xfff00u;
  *mask = (int)known;
  return (int)value;
}
