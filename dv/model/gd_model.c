#include "gd_model.h"
#include "gd_model_shape.h"
#include "gd_model_temp.h"

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#define HIST 512
#define HMASK (HIST - 1)
#define MAX_EPOCHS 32
#define MAX_CLAIMS 32
#define MAX_BOUNDS 32
#define MAX_REQUESTS 4
#define MAX_VIEWS 8
#define NUM_ALLOC 8
#define PULSE_TAPS 33
#define NUM_BRANCH 16
#define LUT_ENTRIES 64
#define NUM_COEF 40

#define CTRL_ENABLE 0x1u
#define CTRL_CFR_EN 0x2u
#define CTRL_DPD_EN 0x4u
#define CTRL_ADAPT_EN 0x8u
#define CTRL_TEMP_EN 0x10u
#define CTRL_FIELDS 0x1fu
#define GRID_FIELDS 0x000f0fffu
#define ENV_FIELDS 0x001f1f07u

#define ROLE_ACT 0
#define ROLE_SHD 1
#define ROLE_LG 2

#define SHADOW_EMPTY 0
#define SHADOW_BUILDING 1
#define SHADOW_READY 2

#define COMMIT_IDLE 0
#define COMMIT_WAITING 1
#define COMMIT_APPLIED 2

#define ERR_UNKNOWN (-1)

#define ACTUATOR_DELAY 95
#define BOUNDARY_DELAY 90
#define STATUS_SETTLE 16
#define MUTE_DELAY 4
#define LIMIT_DELAY 1
#define POWER_LIMIT_DELAY 2
#define FAULT_DELAY 6
#define FEED_LEAD 8
#define SLOT_COUNT_MAX 0x1ffffu
#define UNMUTE_DELAY 2
#define GUARD_CHECK_DELAY 3
#define GUARD_RAISE_DELAY 4
#define COMMAND_RAISE_DELAY 2
#define REQUEST_DELAY 2
#define INIT_START_DELAY 5
#define INVALIDATE_DELAY 3
#define STICKY_CLEAR_DELAY 6

typedef struct {
  int32_t i;
  int32_t q;
} iq_t;

typedef struct {
  uint32_t thr[2];
  uint32_t win;
  uint32_t clip;
  int32_t pulse[2][PULSE_TAPS];
  uint32_t ch_ctrl[GD_MODEL_MAX_CHAINS];
  uint32_t ch_env[GD_MODEL_MAX_CHAINS];
  uint32_t temp_grid;
  uint32_t temp_hyst;
  carriers_t car;
  int32_t ctap[2][PULSE_TAPS][2];
} settings_t;

typedef struct {
  int64_t b;
  int commit;
  settings_t s;
} epoch_t;

typedef struct {
  int used;
  int64_t n;
  int32_t ci;
  int32_t cq;
  int32_t h[PULSE_TAPS][2];
} claim_t;

typedef struct {
  int64_t b;
  int commit;
} bound_t;

typedef struct {
  int role[3];
  int valid[3];
  int judged;
  int shadow;
  int rb_pending;
  int rb_refused;
  int stale;
  int has_metric;
  int probation;
  int build_init;
  int shadow_init;
  int init_queued;
  int held;
  int64_t build_order;
  int64_t start_cycle;
  uint32_t gen;
  int32_t coef[3][NUM_COEF][2];
  int16_t lut[3][NUM_BRANCH][LUT_ENTRIES][4];
  int32_t build_coef[NUM_COEF][2];
  int set_temp[3];
  int step_set[3];
  int build_temp;
  int build_step;
  uint32_t swaps;
  uint32_t rollbacks;
} bank_t;

/* a rollback request on its way to the banks */
typedef struct {
  int64_t cycle;
  uint32_t gen;
  int gen_open;
  int guard;
} request_t;

/* the active bank that the actuator reads from sample from on */
typedef struct {
  int64_t from;
  int phys;
  int valid;
} view_t;

typedef struct {
  iq_t x[HIST];
  iq_t y[2][HIST];
  iq_t z[HIST];
  uint32_t u[HIST];
  iq_t out[HIST];
  claim_t claim[2][MAX_CLAIMS];
  uint32_t cnt_clip;
  uint32_t cnt_sat;
  uint32_t cnt_ovf;
  bank_t bank;

  /* guard */
  uint8_t clip_hit[HIST];
  uint8_t sat_hit[HIST];
  uint8_t muted_at[HIST];
  int muted;
  int mute_due;
  int64_t mute_cycle;
  int compare_due;
  int count_over;
  int64_t compare_cycle;
  int64_t strobe_cycle;
  int check_due;
  int64_t check_cycle;
  int fault_due;
  int64_t fault_cycle;
  int unmute_due;
  int64_t unmute_cycle;
  int mute_rb_wait;
  int rb_check_due;
  int64_t rb_check_cycle;
  request_t request[MAX_REQUESTS];
  int n_requests;
  int64_t sticky_cycle;
  int clear_due;
  int64_t sticky_clear_cycle;
  int64_t counted_from;
  int swap_uncounted;
  int rollback_uncounted;
  view_t view;
  view_t next_view[MAX_VIEWS];
  int n_views;
  uint64_t slot_power;
  uint32_t slot_clip;
  uint32_t slot_sat;
  uint32_t last_power;
  uint32_t last_clip;
  uint32_t last_sat;

  int renewed;
  int faulted;
  int64_t probation_change;

  /* last observation window of the chain, from the switch ports */
  int64_t window_rise;
  int64_t window_fall;

  /* software rollback held back for a test that settles its timing afterwards */
  int defer_rollback;
  int deferred;
  int snapshot_taken;
  bank_t snapshot;
} chain_t;

typedef struct {
  int n_chains;
  int n_obs;
  int64_t t;

  settings_t shadow;
  epoch_t epoch[MAX_EPOCHS];
  int n_epochs;
  bound_t bound[MAX_BOUNDS];
  int n_bounds;

  int commit_state;
  int64_t commit_cycle;
  int64_t apply_cycle;
  int64_t invalidate_cycle;
  int invalidate[GD_MODEL_MAX_CHAINS];
  uint32_t commit_reg;
  uint32_t active_gen;
  int64_t pending_change;
  int64_t active_change;
  int irq_commit;
  int irq_fault;
  int64_t irq_fault_rise;
  int64_t fault_change;
  int64_t power_change;
  int guard_checks;

  uint32_t obs_ctrl;
  uint32_t obs_settle;
  uint32_t obs_cdelay;
  uint32_t solve_ctrl;
  uint32_t solve_min_drive;
  uint32_t solve_coef_bound;
  uint32_t guard_margin;
  uint32_t guard_pwr_limit;
  uint32_t guard_sat_limit;
  uint32_t guard_clip_limit;
  uint32_t dma_addr;
  uint32_t dma_len;
  uint32_t irq_enable;

  int obs_running;
  int temp_checks;
  int switch_on[2];
  int switch_chain[2];
  int64_t switch_rise[2];
  int valid[HIST];
  iq_t input[GD_MODEL_MAX_CHAINS];
  int32_t staged_coef[NUM_COEF][2];
  int expected_out[GD_MODEL_MAX_CHAINS];
  int64_t build_count;
  int wait_least;
  int wait_most;
} model_t;

static model_t model;
static chain_t chains[GD_MODEL_MAX_CHAINS];

static uint32_t rsqrt_table[128];
static uint32_t power_table[8][LUT_ENTRIES + 1];
static int32_t power_delta[8][LUT_ENTRIES];
static int tables_ready;

static const int column_branch[NUM_COEF] = {
    0, 0, 0, 0, 0, 0, 0, 3, 3, 3, 3, 3, 6, 6, 6, 6, 6, 9, 9, 9,
    9, 9, 1, 1, 4, 4, 7, 7, 10, 10, 2, 5, 8, 11, 12, 12, 13, 14, 14, 15};
static const int column_order[NUM_COEF] = {
    1, 2, 3, 4, 5, 6, 7, 1, 2, 3, 4, 5, 1, 2, 3, 4, 5, 1, 2, 3,
    4, 5, 3, 5, 3, 5, 3, 5, 3, 5, 3, 3, 3, 3, 1, 3, 1, 1, 3, 1};

/* arithmetic helpers */

static int64_t asr(int64_t value, int shift) {
  if (value >= 0) return value >> shift;
  return -((-(value + 1)) >> shift) - 1;
}

static int32_t sat16(int64_t value) {
  if (value > 32767) return 32767;
  if (value < -32768) return -32768;
  return (int32_t)value;
}

static int32_t sext(uint32_t value, int bits) {
  uint32_t sign = 1u << (bits - 1);
  value &= (1u << bits) - 1u;
  return (int32_t)(value ^ sign) - (int32_t)sign;
}

static uint32_t power_of(iq_t s) {
  return (uint32_t)((int64_t)s.i * s.i + (int64_t)s.q * s.q);
}

static iq_t unpack(uint32_t word) {
  iq_t s;
  s.i = sext(word & 0xffffu, 16);
  s.q = sext(word >> 16, 16);
  return s;
}

static uint32_t pack(iq_t s) {
  return ((uint32_t)s.i & 0xffffu) | (((uint32_t)s.q & 0xffffu) << 16);
}

static int clz32(uint32_t value) {
  int count = 0;
  if (value == 0) return 32;
  while (!(value & 0x80000000u)) {
    value <<= 1;
    count++;
  }
  return count;
}

static uint32_t merge_strobes(uint32_t old_value, uint32_t wdata, int strb) {
  uint32_t result = old_value;
  int lane;
  for (lane = 0; lane < 4; lane++) {
    if (strb & (1 << lane)) {
      result &= ~(0xffu << (8 * lane));
      result |= wdata & (0xffu << (8 * lane));
    }
  }
  return result;
}

/* generated tables */

static void build_tables(void) {
  int idx, order, entry;
  if (tables_ready) return;
  for (idx = 0; idx < 128; idx++) {
    double r = 1048576.0 / sqrt(2.0 * idx + 1.0);
    rsqrt_table[idx] = (uint32_t)floor(r + 0.5);
  }
  /* odd orders are exact integers or exact halves, so they are computed without pow */
  for (order = 1; order <= 7; order++) {
    for (entry = 0; entry <= LUT_ENTRIES; entry++) {
      int half_exponent = order - 1;
      long double value;
      if ((half_exponent & 1) == 0) {
        int64_t num = 1;
        int e;
        for (e = 0; e < half_exponent / 2; e++) num *= entry;
        value = ldexpl((long double)num, 17 - 6 * (half_exponent / 2));
      } else {
        value = 131072.0L * powl((long double)entry / 64.0L, (long double)half_exponent / 2.0L);
      }
      if (order == 1) value = 131072.0L;
      power_table[order][entry] = (uint32_t)floorl(value + 0.5L);
    }
    for (entry = 0; entry < LUT_ENTRIES; entry++)
      power_delta[order][entry] =
          (int32_t)power_table[order][entry + 1] - (int32_t)power_table[order][entry];
  }
  tables_ready = 1;
}

static void rsqrt_of(uint32_t p, uint32_t *r, int *e) {
  int exponent = clz32(p) / 2;
  uint32_t mantissa = p << (2 * exponent);
  *r = rsqrt_table[mantissa >> 25];
  *e = exponent;
}

/* settings and boundaries */

static void reset_settings(settings_t *s) {
  int c;
  memset(s, 0, sizeof(*s));
  s->thr[0] = 0x7fff;
  s->thr[1] = 0x7fff;
  s->win = 0x5;
  s->clip = 0x7fff;
  s->temp_grid = 0x00070ec0;
  s->temp_hyst = 0x10;
  shape_reset_carriers(&s->car);
  for (c = 0; c < GD_MODEL_MAX_CHAINS; c++) {
    s->ch_ctrl[c] = 0x1;
    s->ch_env[c] = 0x001f0100;
  }
}

static const settings_t *settings_at(int64_t n) {
  int i;
  for (i = model.n_epochs - 1; i > 0; i--)
    if (model.epoch[i].b <= n) return &model.epoch[i].s;
  return &model.epoch[0].s;
}

static const settings_t *active_copy(void) { return &model.epoch[model.n_epochs - 1].s; }

static const settings_t *previous_active_copy(void) {
  return &model.epoch[model.n_epochs > 1 ? model.n_epochs - 2 : 0].s;
}

static int in_blackout(int64_t n) {
  int i;
  for (i = 0; i < model.n_epochs; i++) {
    int64_t d = n - model.epoch[i].b;
    if (model.epoch[i].commit && d >= -31 && d <= 31) return 1;
  }
  return 0;
}

static void add_epoch(int64_t b) {
  int i;
  if (model.n_epochs == MAX_EPOCHS) {
    for (i = 1; i < MAX_EPOCHS; i++) model.epoch[i - 1] = model.epoch[i];
    model.n_epochs--;
  }
  model.epoch[model.n_epochs].b = b;
  model.epoch[model.n_epochs].commit = 1;
  model.epoch[model.n_epochs].s = model.shadow;
  shape_active_taps(&model.shadow.car, model.shadow.pulse, model.epoch[model.n_epochs].s.ctap);
  model.n_epochs++;
}

static void prune_epochs(void) {
  int i;
  while (model.n_epochs > 1 && model.epoch[1].b <= model.t - 400) {
    for (i = 1; i < model.n_epochs; i++) model.epoch[i - 1] = model.epoch[i];
    model.n_epochs--;
  }
}

/* banks and the builder */

static void bank_reset(bank_t *bank) {
  memset(bank, 0, sizeof(*bank));
  bank->role[ROLE_ACT] = 0;
  bank->role[ROLE_SHD] = 1;
  bank->role[ROLE_LG] = 2;
  bank->set_temp[0] = bank->set_temp[1] = bank->set_temp[2] = TEMP_NONE;
  bank->build_temp = TEMP_NONE;
}

static void build_lut(const int32_t coef[NUM_COEF][2], int16_t lut[NUM_BRANCH][LUT_ENTRIES][4]) {
  int branch, entry, col;
  for (branch = 0; branch < NUM_BRANCH; branch++) {
    for (entry = 0; entry < LUT_ENTRIES; entry++) {
      int64_t level_i = 0, level_q = 0, slope_i = 0, slope_q = 0;
      int has_column = 0;
      for (col = 0; col < NUM_COEF; col++) {
        int order = column_order[col];
        if (column_branch[col] != branch) continue;
        has_column = 1;
        level_i += (int64_t)coef[col][0] * power_table[order][entry];
        level_q += (int64_t)coef[col][1] * power_table[order][entry];
        slope_i += (int64_t)coef[col][0] * power_delta[order][entry];
        slope_q += (int64_t)coef[col][1] * power_delta[order][entry];
      }
      if (!has_column) {
        lut[branch][entry][0] = lut[branch][entry][1] = 0;
        lut[branch][entry][2] = lut[branch][entry][3] = 0;
        continue;
      }
      lut[branch][entry][0] = (int16_t)sat16(asr(level_i + (1ll << 26), 27));
      lut[branch][entry][1] = (int16_t)sat16(asr(level_q + (1ll << 26), 27));
      lut[branch][entry][2] = (int16_t)sat16(asr(slope_i + (1ll << 26), 27));
      lut[branch][entry][3] = (int16_t)sat16(asr(slope_q + (1ll << 26), 27));
    }
  }
}

static int step_in_shadow(const bank_t *bank) {
  if (bank->shadow == SHADOW_BUILDING) return bank->build_step;
  if (bank->shadow == SHADOW_READY) return bank->step_set[bank->role[ROLE_SHD]];
  return 0;
}

/* builder order */

static int in_builder(const bank_t *bank) { return bank->shadow == SHADOW_BUILDING || bank->held; }

static void enter_builder(bank_t *bank) {
  if (!in_builder(bank)) bank->build_order = ++model.build_count;
}

/* The model learns of a build's end only when the test reports it, so a job counts as started
   once every job ahead of it in the builder's order has been reported built or has left. An
   init given to an idle builder starts in a fixed cycle. */
static int builder_started(int c) {
  const bank_t *bank = &chains[c].bank;
  int other;
  if (!in_builder(bank)) return 0;
  if (model.t < bank->start_cycle) return 0;
  for (other = 0; other < model.n_chains; other++) {
    const bank_t *ahead = &chains[other].bank;
    if (other != c && in_builder(ahead) && ahead->build_order < bank->build_order) return 0;
  }
  return 1;
}

static int builder_others(int c) {
  int other;
  for (other = 0; other < model.n_chains; other++)
    if (other != c && in_builder(&chains[other].bank)) return 1;
  return 0;
}

/* a held job whose turn comes while its chain's rollback is pending is dropped as superseded */
static void builder_next(void) {
  int c, dropped;
  do {
    dropped = 0;
    for (c = 0; c < model.n_chains; c++) {
      bank_t *bank = &chains[c].bank;
      if (bank->held && bank->rb_pending && builder_started(c)) {
        bank->held = 0;
        dropped = 1;
      }
    }
  } while (dropped);
}

/* a held job no longer waits behind a rollback and builds when its turn comes */
static void release_held(bank_t *bank) {
  if (!bank->held) return;
  bank->held = 0;
  bank->shadow = SHADOW_BUILDING;
  bank->valid[ROLE_SHD] = 0;
  if (bank->build_init) bank->init_queued = 1;
}

/* returns -1 when the job is dropped because a rollback of the chain is pending and the builder
   would start it at once, 1 when it waits behind that rollback in the builder's order */
static int request_build(int c, const int32_t coef[NUM_COEF][2]) {
  bank_t *bank = &chains[c].bank;
  if (bank->rb_pending) {
    temp_job_arrived(c);
    if (!bank->held && !builder_others(c)) return -1;
    enter_builder(bank);
    memcpy(bank->build_coef, coef, sizeof(bank->build_coef));
    bank->held = 1;
    bank->build_init = 0;
    bank->build_temp = TEMP_NONE;
    bank->build_step = 0;
    return 1;
  }
  if (step_in_shadow(bank)) temp_step_replaced(c);
  else temp_job_arrived(c);
  enter_builder(bank);
  memcpy(bank->build_coef, coef, sizeof(bank->build_coef));
  bank->shadow = SHADOW_BUILDING;
  bank->valid[ROLE_SHD] = 0;
  bank->build_init = 0;
  bank->build_temp = TEMP_NONE;
  bank->build_step = 0;
  return 0;
}

/* with the builder idle and no job waiting, the banks take the init's start five cycles after
   its write, or six when the fifth is the chain's boundary read */
static void request_init(int c) {
  int32_t identity[NUM_COEF][2];
  int idle = !builder_others(c) && !in_builder(&chains[c].bank);
  memset(identity, 0, sizeof(identity));
  identity[0][0] = 0x01000000;
  if (request_build(c, (const int32_t(*)[2])identity) < 0) return;
  if (idle && !chains[c].bank.held) chains[c].bank.start_cycle = model.t + INIT_START_DELAY;
  chains[c].bank.build_init = 1;
  if (!chains[c].bank.held) chains[c].bank.init_queued = 1;
}

/* returns 1 when the rollback is accepted */
static int request_rollback(int c, uint32_t gen) {
  bank_t *bank = &chains[c].bank;
  int queued;
  if (gen != bank->gen) {
    bank->stale = 1;
    return 0;
  }
  if (!bank->valid[ROLE_LG] || bank->rb_pending) {
    bank->rb_refused = 1;
    return 0;
  }

  /* a job that waits behind other chains' builds is not aborted, and is decided at its start */
  queued = bank->shadow == SHADOW_BUILDING && !bank->build_step && !builder_started(c);
  if (step_in_shadow(bank)) temp_step_aborted(c);
  else temp_job_arrived(c);
  bank->rb_pending = 1;
  bank->shadow = SHADOW_EMPTY;
  bank->valid[ROLE_SHD] = 0;
  bank->init_queued = 0;
  bank->held = queued;
  builder_next();
  return 1;
}

static void rotate_roles(bank_t *bank, int active, int shadow, int last_good) {
  int old[3];
  memcpy(old, bank->role, sizeof(old));
  bank->role[ROLE_ACT] = old[active];
  bank->role[ROLE_SHD] = old[shadow];
  bank->role[ROLE_LG] = old[last_good];
}

/* The banks are invalidated two cycles after the strobe that applies a CH_ENV commit, and
   CH_STATUS shows it from the cycle after. */
static void invalidate_banks(int c) {
  bank_t *bank = &chains[c].bank;

  /* an init or image that waits behind other chains' builds has no generation and stays
     queued, as does an init whose start the banks take in the cycle of the invalidation or
     later, while a build already under way or a ready result is emptied */
  int queued = bank->shadow == SHADOW_BUILDING && !bank->build_step &&
               (!builder_started(c) || bank->start_cycle >= model.t - 1);
  temp_invalidated(c, step_in_shadow(bank));
  bank->valid[0] = bank->valid[1] = bank->valid[2] = 0;
  bank->shadow = queued ? SHADOW_BUILDING : SHADOW_EMPTY;
  bank->rb_pending = 0;
  bank->has_metric = 0;
  bank->probation = 0;
  bank->gen = (bank->gen + 1) & 0xff;
  chains[c].mute_rb_wait = 0;
  release_held(bank);
}

static void bank_boundary(int c) {
  bank_t *bank = &chains[c].bank;
  if (model.t == bank->start_cycle) bank->start_cycle++;
  if (chains[c].deferred && !chains[c].snapshot_taken) {
    chains[c].snapshot = *bank;
    chains[c].snapshot_taken = 1;
  }
  if (bank->rb_pending) {
    int removed = bank->role[ROLE_ACT];
    if (bank->valid[ROLE_ACT] && bank->step_set[removed])
      temp_step_rolled_back(c, bank->set_temp[removed]);
    rotate_roles(bank, ROLE_LG, ROLE_SHD, ROLE_ACT);
    bank->valid[ROLE_ACT] = 1;
    bank->valid[ROLE_SHD] = 0;
    bank->valid[ROLE_LG] = 0;
    bank->judged = 1;
    bank->rb_pending = 0;
    bank->probation = 0;
    bank->shadow = SHADOW_EMPTY;
    bank->gen = (bank->gen + 1) & 0xff;
    if (bank->rollbacks < 0xffff) bank->rollbacks++;
    chains[c].mute_rb_wait = 0;
    release_held(bank);
  } else if (bank->shadow == SHADOW_READY) {
    if (bank->step_set[bank->role[ROLE_SHD]]) temp_step_swapped(c);
    if (bank->valid[ROLE_ACT] && bank->judged) {
      rotate_roles(bank, ROLE_SHD, ROLE_LG, ROLE_ACT);
      bank->valid[ROLE_LG] = 1;
    } else {
      int last_good_valid = bank->valid[ROLE_LG];
      rotate_roles(bank, ROLE_SHD, ROLE_ACT, ROLE_LG);
      bank->valid[ROLE_LG] = last_good_valid;
    }
    bank->valid[ROLE_ACT] = 1;
    bank->valid[ROLE_SHD] = 0;
    bank->judged = 0;
    if (bank->shadow_init) bank->has_metric = 0;
    bank->probation = bank->has_metric;
    bank->init_queued = 0;
    bank->shadow = SHADOW_EMPTY;
    bank->gen = (bank->gen + 1) & 0xff;
    if (bank->swaps < 0xffff) bank->swaps++;
  }
}

/* the actuator keeps reading the old active bank up to sample B - 1 */
static void view_now(int c) {
  chain_t *ch = &chains[c];
  ch->view.from = INT64_MIN;
  ch->view.phys = ch->bank.role[ROLE_ACT];
  ch->view.valid = ch->bank.valid[ROLE_ACT];
  ch->n_views = 0;
}

static const view_t *view_at(int c, int64_t n) {
  chain_t *ch = &chains[c];
  int i;
  while (ch->n_views > 0 && ch->next_view[0].from <= n) {
    ch->view = ch->next_view[0];
    for (i = 1; i < ch->n_views; i++) ch->next_view[i - 1] = ch->next_view[i];
    ch->n_views--;
  }
  return &ch->view;
}

/* The boundary read of B is made in B + 89. The bank state shows it from B + 90 and CH_UPDATES
   from B + 91, while the samples up to B - 1 still leave through the old active bank. */
static void timed_boundary(int c, int64_t b) {
  chain_t *ch = &chains[c];
  bank_t *bank = &ch->bank;
  uint32_t swaps = bank->swaps, rollbacks = bank->rollbacks;
  int probation = bank->probation;
  view_t *next;
  bank_boundary(c);
  ch->swap_uncounted = bank->swaps != swaps;
  ch->rollback_uncounted = bank->rollbacks != rollbacks;
  ch->counted_from = model.t + 1;
  if (bank->probation != probation) ch->probation_change = model.t;
  if (ch->n_views == MAX_VIEWS) {
    fprintf(stderr, "gd_model: too many boundaries ahead of the actuator\n");
    return;
  }
  next = &ch->next_view[ch->n_views++];
  next->from = b;
  next->phys = bank->role[ROLE_ACT];
  next->valid = bank->valid[ROLE_ACT];
}

/* cfr */

static iq_t stage_input(int c, int stage, int64_t n) {
  if (stage == 0) return chains[c].x[n & HMASK];
  return chains[c].y[0][n & HMASK];
}

static int window_length(const settings_t *s, int stage) {
  int code = (s->win >> (2 * stage)) & 3;
  return code == 0 ? 1 : code == 1 ? 3 : 5;
}

static void stage_peak(int c, int stage, int64_t n) {
  chain_t *ch = &chains[c];
  const settings_t *s = settings_at(n);
  uint64_t thr = s->thr[stage] & 0xffffu;
  uint32_t p, r;
  int w, e, busy, slot, oldest;
  int64_t k, g;
  iq_t x;

  if (!(s->ch_ctrl[c] & CTRL_CFR_EN)) return;
  x = stage_input(c, stage, n);
  p = power_of(x);
  if (!((uint64_t)p > thr * thr)) return;
  w = window_length(s, stage);
  if (w >= 3) {
    if (!(p > power_of(stage_input(c, stage, n - 1)))) return;
    if (!(p >= power_of(stage_input(c, stage, n + 1)))) return;
  }
  if (w == 5) {
    if (!(p > power_of(stage_input(c, stage, n - 2)))) return;
    if (!(p >= power_of(stage_input(c, stage, n + 2)))) return;
  }
  if (in_blackout(n)) return;

  busy = 0;
  for (slot = 0; slot < MAX_CLAIMS; slot++)
    if (ch->claim[stage][slot].used && ch->claim[stage][slot].n >= n - 63) busy++;
  if (busy >= NUM_ALLOC) {
    if (ch->cnt_ovf != 0xffffffffu) ch->cnt_ovf++;
    return;
  }

  rsqrt_of(p, &r, &e);
  k = (int64_t)((thr * r) >> (17 - e));
  g = 32768 - (k < 32768 ? k : 32768);
  oldest = 0;
  for (slot = 0; slot < MAX_CLAIMS; slot++) {
    if (!ch->claim[stage][slot].used) {
      oldest = slot;
      break;
    }
    if (ch->claim[stage][slot].n < ch->claim[stage][oldest].n) oldest = slot;
  }
  ch->claim[stage][oldest].used = 1;
  ch->claim[stage][oldest].n = n;
  ch->claim[stage][oldest].ci = (int32_t)asr((int64_t)x.i * g, 15);
  ch->claim[stage][oldest].cq = (int32_t)asr((int64_t)x.q * g, 15);
  memcpy(ch->claim[stage][oldest].h, s->ctap[stage], sizeof(s->ctap[stage]));
  shape_energy_add(c, stage, n, ch->claim[stage][oldest].ci, ch->claim[stage][oldest].cq);
}

static void stage_output(int c, int stage, int64_t m) {
  chain_t *ch = &chains[c];
  int64_t acc_i = 0, acc_q = 0;
  int slot;
  iq_t x = stage_input(c, stage, m);
  iq_t y;
  for (slot = 0; slot < MAX_CLAIMS; slot++) {
    const claim_t *a = &ch->claim[stage][slot];
    int64_t j, tap_re, tap_im;
    if (!a->used) continue;
    j = m - a->n;
    if (j < -32 || j > 31) continue;

    /* taps before the peak are the conjugates of the stored ones */
    tap_re = a->h[j < 0 ? -j : j][0];
    tap_im = j < 0 ? -a->h[-j][1] : a->h[j][1];
    acc_i += (int64_t)a->ci * tap_re - (int64_t)a->cq * tap_im;
    acc_q += (int64_t)a->ci * tap_im + (int64_t)a->cq * tap_re;
  }
  y.i = sat16(x.i - asr(acc_i + 16384, 15));
  y.q = sat16(x.q - asr(acc_q + 16384, 15));
  ch->y[stage][m & HMASK] = y;
}

static void clipper(int c, int64_t m) {
  chain_t *ch = &chains[c];
  const settings_t *s = settings_at(m);
  iq_t z;
  uint32_t u;
  ch->clip_hit[m & HMASK] = 0;
  if (!(s->ch_ctrl[c] & CTRL_CFR_EN)) {
    uint32_t p;
    z = ch->x[m & HMASK];
    p = power_of(z);
    u = p > 0x7fffffffu ? 0x7fffffffu : p;
  } else {
    iq_t y = ch->y[1][m & HMASK];
    uint32_t p = power_of(y);
    uint64_t level = s->clip & 0xffffu;
    uint64_t level_sq = level * level;
    if ((uint64_t)p > level_sq) {
      uint32_t r;
      int e;
      int64_t k, scale;
      rsqrt_of(p, &r, &e);
      k = (int64_t)((level * r) >> (17 - e));
      scale = k < 32767 ? k : 32767;
      z.i = (int32_t)asr((int64_t)y.i * scale, 15);
      z.q = (int32_t)asr((int64_t)y.q * scale, 15);
      if (ch->cnt_clip != 0xffffffffu) ch->cnt_clip++;
      ch->clip_hit[m & HMASK] = 1;
      u = level_sq > 0x7fffffffu ? 0x7fffffffu : (uint32_t)level_sq;
    } else {
      z = y;
      u = p > 0x7fffffffu ? 0x7fffffffu : p;
    }
  }
  ch->z[m & HMASK] = z;
  ch->u[m & HMASK] = u;
}

/* actuator and output gating */

static int neighbor_of(int c, uint32_t env, int field_shift) {
  int offset = sext((env >> field_shift) & 0x1fu, 5);
  int n = model.n_chains;
  return ((c + offset) % n + n) % n;
}

/* the feeds are gated where the samples cross between chains, eight samples ahead of
   the output gating, so a mute reaches them eight samples later than its own output */
static iq_t neighbor_sample(int neighbor, int64_t n) {
  iq_t zero = {0, 0};
  if (!(settings_at(n)->ch_ctrl[neighbor] & CTRL_ENABLE)) return zero;
  if (chains[neighbor].muted_at[(n - FEED_LEAD) & HMASK]) return zero;
  return chains[neighbor].z[n & HMASK];
}

static void lut_address(uint32_t u, int shift, int *idx, int *frac) {
  uint64_t v = (uint64_t)u << shift;
  if (v > 0x7fffffffu) v = 0x7fffffffu;
  *idx = (int)((v >> 25) & 0x3f);
  *frac = (int)((v >> 15) & 0x3ff);
}

static void actuator(int c, int64_t n) {
  chain_t *ch = &chains[c];
  bank_t *bank = &ch->bank;
  const settings_t *s = settings_at(n);
  const view_t *view = view_at(c, n);
  iq_t x = ch->z[n & HMASK];
  iq_t y;

  ch->sat_hit[n & HMASK] = 0;
  if (!(s->ch_ctrl[c] & CTRL_DPD_EN) || !view->valid) {
    y = x;
  } else {
    uint32_t env = s->ch_env[c];
    int shift = (int)(env & 7u);
    int neighbor_a = neighbor_of(c, env, 8);
    int neighbor_b = neighbor_of(c, env, 16);
    int phys = view->phys;
    int64_t sum_i = 0, sum_q = 0, rounded_i, rounded_q;
    int b;
    for (b = 0; b < NUM_BRANCH; b++) {
      iq_t d;
      int64_t address_index;
      int idx, frac;
      int64_t gain_i, gain_q;
      const int16_t *word;
      if (b < 12) {
        int q = b / 3, lag = b % 3;
        d = ch->z[(n - q) & HMASK];
        address_index = n - q - lag;
      } else if (b == 12) {
        d = neighbor_sample(neighbor_a, n);
        address_index = n;
      } else if (b == 13) {
        d = neighbor_sample(neighbor_a, n - 1);
        address_index = n - 1;
      } else if (b == 14) {
        d = neighbor_sample(neighbor_b, n);
        address_index = n;
      } else {
        d = neighbor_sample(neighbor_b, n - 1);
        address_index = n - 1;
      }
      lut_address(ch->u[address_index & HMASK], shift, &idx, &frac);
      word = bank->lut[phys][b][idx];
      gain_i = word[0] + asr((int64_t)word[2] * frac, 10);
      gain_q = word[1] + asr((int64_t)word[3] * frac, 10);
      sum_i += (int64_t)d.i * gain_i - (int64_t)d.q * gain_q;
      sum_q += (int64_t)d.i * gain_q + (int64_t)d.q * gain_i;
    }
    rounded_i = asr(sum_i + 8192, 14);
    rounded_q = asr(sum_q + 8192, 14);
    y.i = sat16(rounded_i);
    y.q = sat16(rounded_q);
    if (y.i != rounded_i || y.q != rounded_q) {
      if (ch->cnt_sat != 0xffffffffu) ch->cnt_sat++;
      ch->sat_hit[n & HMASK] = 1;
    }
  }
  /* the slot counts take the actuator output ahead of the gating, every sample by the
     cycle in which it leaves */
  ch->slot_power += (uint32_t)(((int64_t)y.i * y.i + (int64_t)y.q * y.q) >> 16);
  if (ch->slot_power > 0xffffffffu) ch->slot_power = 0xffffffffu;
  if (ch->clip_hit[n & HMASK] && ch->slot_clip < SLOT_COUNT_MAX) ch->slot_clip++;
  if (ch->sat_hit[n & HMASK] && ch->slot_sat < SLOT_COUNT_MAX) ch->slot_sat++;

  if (!(s->ch_ctrl[c] & CTRL_ENABLE) || !model.valid[n & HMASK] || ch->muted_at[n & HMASK])
    y.i = y.q = 0;
  ch->out[n & HMASK] = y;
}

/* guard */

static void guard_strobe(void) {
  int c;
  for (c = 0; c < model.n_chains; c++) {
    chain_t *ch = &chains[c];
    ch->last_power = (uint32_t)ch->slot_power;
    ch->last_clip = ch->slot_clip;
    ch->last_sat = ch->slot_sat;
    ch->slot_power = 0;
    ch->slot_clip = 0;
    ch->slot_sat = 0;
    ch->compare_due = 1;
    ch->compare_cycle = model.t + LIMIT_DELAY;
    ch->strobe_cycle = model.t;
  }
  model.power_change = model.t + 1;
}

/* The clip and saturation limits that decide a strobe are those written up to the cycle after
   it, and the power limit those written a cycle later, so each count is compared once the
   register writes of its cycle are in. */
static void guard_compare(void) {
  int c;
  for (c = 0; c < model.n_chains; c++) {
    chain_t *ch = &chains[c];
    if (!ch->compare_due || model.t < ch->compare_cycle) continue;
    if (ch->compare_due == 1) {
      ch->count_over = ch->last_clip > (model.guard_clip_limit & 0xffffu) ||
                       ch->last_sat > (model.guard_sat_limit & 0xffffu);
      ch->compare_due = 2;
      ch->compare_cycle = ch->strobe_cycle + POWER_LIMIT_DELAY;
      if (model.t < ch->compare_cycle) continue;
    }
    ch->compare_due = 0;
    if (!ch->count_over && !(ch->last_power > model.guard_pwr_limit)) continue;
    ch->check_due = 1;
    ch->check_cycle = ch->strobe_cycle + GUARD_CHECK_DELAY;
    ch->rb_check_due = 1;
    ch->rb_check_cycle = ch->strobe_cycle + GUARD_CHECK_DELAY;
  }
}

/* A request reaches the banks one cycle after it is raised and is answered there, behind a
   boundary read of that cycle, so its effect shows two cycles after it is raised. */
static request_t *add_request(int c, int64_t cycle) {
  chain_t *ch = &chains[c];
  request_t *request;
  int i;
  for (i = 0; i < ch->n_requests; i++)
    if (ch->request[i].cycle == cycle) return &ch->request[i];
  if (ch->n_requests == MAX_REQUESTS) {
    fprintf(stderr, "gd_model: too many rollback requests in flight\n");
    return NULL;
  }
  request = &ch->request[ch->n_requests++];
  memset(request, 0, sizeof(*request));
  request->cycle = cycle;
  return request;
}

static int guard_request_open(int c) {
  const chain_t *ch = &chains[c];
  int i;
  for (i = 0; i < ch->n_requests; i++)
    if (ch->request[i].guard) return 1;
  return 0;
}

/* The probation check of an over-limit strobe is made three cycles after it, behind the
   boundary read of the cycle before, so a swap that shows in the check cycle puts its own set
   up for the rollback. */
static void guard_rollback_checks(void) {
  int c;
  for (c = 0; c < model.n_chains; c++) {
    chain_t *ch = &chains[c];
    bank_t *bank = &ch->bank;
    request_t *request;
    if (!ch->rb_check_due || model.t < ch->rb_check_cycle) continue;
    ch->rb_check_due = 0;
    if (!bank->probation) continue;

    /* the request ends probation whatever its answer, so a later strobe asks for no second
       rollback */
    bank->probation = 0;
    ch->probation_change = model.t;

    /* a software rollback raised in the same cycle makes one request with this one */
    request = add_request(c, model.t + GUARD_RAISE_DELAY - GUARD_CHECK_DELAY + REQUEST_DELAY);
    if (request == NULL) continue;
    request->gen = bank->gen;
    request->gen_open = 0;
    request->guard = 1;
  }
}

/* a software rollback carries the generation of the cycle in which its write completes */
static void close_request_gens(void) {
  int c, i;
  for (c = 0; c < model.n_chains; c++)
    for (i = 0; i < chains[c].n_requests; i++)
      if (chains[c].request[i].gen_open) {
        chains[c].request[i].gen = chains[c].bank.gen;
        chains[c].request[i].gen_open = 0;
      }
}

static void clear_fault(int c, int sticky_later);

static void answer_requests(void) {
  int c, i;
  for (c = 0; c < model.n_chains; c++) {
    chain_t *ch = &chains[c];
    bank_t *bank = &ch->bank;
    /* the sticky bits clear ahead of an answer of the same cycle, whose bits show a cycle
       later */
    if (ch->sticky_clear_cycle == model.t) {
      bank->rb_refused = 0;
      bank->stale = 0;
      ch->renewed = 0;
    }

    while (ch->n_requests > 0 && ch->request[0].cycle <= model.t) {
      request_t request = ch->request[0];
      int accepted;
      for (i = 1; i < ch->n_requests; i++) ch->request[i - 1] = ch->request[i];
      ch->n_requests--;
      accepted = request_rollback(c, request.gen);
      ch->sticky_cycle = model.t;

      /* a refusal behind another pending rollback keeps the mute up to that rollback's
         boundary */
      if (request.guard && (accepted || bank->rb_pending)) ch->mute_rb_wait = 1;
    }

    /* a clear written while a software rollback waits for its answer leaves the sticky bits
       until six cycles after the write, by when the answer has set them */
    if (ch->clear_due) {
      ch->clear_due = 0;
      clear_fault(c, ch->n_requests > 0);
    }
  }
}

/* A CLEAR_FAULT from two cycles after a strobe that requests a rollback on probation counts
   as written after the request, and is ignored until the banks answer it or the rollback
   takes effect. */
static void clear_fault(int c, int sticky_later) {
  chain_t *ch = &chains[c];
  if (ch->mute_rb_wait || guard_request_open(c)) return;
  if (ch->rb_check_due && ch->bank.probation && model.t + 1 >= ch->rb_check_cycle) return;
  if (sticky_later) {
    ch->sticky_clear_cycle = model.t + STICKY_CLEAR_DELAY;
  } else {
    ch->bank.rb_refused = 0;
    ch->bank.stale = 0;
    ch->renewed = 0;
  }
  if (ch->faulted) model.fault_change = model.t + UNMUTE_DELAY + 1;
  ch->faulted = 0;
  if (ch->muted) {
    ch->unmute_due = 1;
    ch->unmute_cycle = model.t + UNMUTE_DELAY;
  }
}

/* register file */

static void model_reset(void) {
  int c;
  int64_t t = model.t;
  int n_chains = model.n_chains, n_obs = model.n_obs, obs_running = model.obs_running;
  int guard_checks = model.guard_checks, temp_checks = model.temp_checks;
  memset(&model, 0, sizeof(model));
  memset(chains, 0, sizeof(chains));
  model.t = t;
  model.n_chains = n_chains;
  model.n_obs = n_obs;
  model.obs_running = obs_running;
  model.guard_checks = guard_checks;
  model.temp_checks = temp_checks;
  model.fault_change = t;
  model.power_change = t;
  reset_settings(&model.shadow);
  shape_active_taps(&model.shadow.car, model.shadow.pulse, model.shadow.ctap);
  shape_reset(t);
  shape_energy_reset();
  model.epoch[0].b = INT64_MIN;
  model.epoch[0].commit = 0;
  model.epoch[0].s = model.shadow;
  model.n_epochs = 1;
  model.commit_state = COMMIT_IDLE;
  model.pending_change = t;
  model.active_change = t;
  model.obs_ctrl = 0x00041000;
  model.obs_settle = 1024;
  model.solve_ctrl = 0x02181001;
  model.solve_min_drive = 0x00100000;
  model.solve_coef_bound = 0x08000000;
  model.guard_margin = 0x60;
  model.guard_pwr_limit = 0xffffffffu;
  model.guard_sat_limit = 0xffff;
  model.guard_clip_limit = 0xffff;
  for (c = 0; c < GD_MODEL_MAX_CHAINS; c++) {
    bank_reset(&chains[c].bank);
    chains[c].sticky_cycle = -1;
    chains[c].sticky_clear_cycle = -1;
    view_now(c);
  }
  temp_reset();
}

static int pending_now(void) { return model.commit_state != COMMIT_IDLE; }

/* combine two possible answers into one expectation */
static int expect_of(int answer_now, int answer_before, int changed) {
  if (!changed || answer_now == answer_before) return answer_now;
  return ERR_UNKNOWN;
}

static int env_write_refused(int c, uint32_t value, const settings_t *active) {
  int n = model.n_chains;
  int offset_a = sext((value >> 8) & 0x1fu, 5);
  int offset_b = sext((value >> 16) & 0x1fu, 5);
  int chain_a = ((c + offset_a) % n + n) % n;
  int chain_b = ((c + offset_b) % n + n) % n;
  if (model.shadow.ch_ctrl[c] & CTRL_DPD_EN) return 1;
  if (active->ch_ctrl[c] & CTRL_DPD_EN) return 1;
  if (offset_a < -8 || offset_a > 8 || offset_a == 0) return 1;
  if (offset_b < -8 || offset_b > 8 || offset_b == 0) return 1;
  if (chain_a == chain_b || chain_a == c || chain_b == c) return 1;
  return 0;
}

static uint32_t *global_rw(uint32_t addr, uint32_t *field_mask) {
  switch (addr) {
    case 0x020: *field_mask = 0x000f1f01u; return &model.obs_ctrl;
    case 0x024: *field_mask = 0x0000ffffu; return &model.obs_settle;
    case 0x028: *field_mask = 0x000000ffu; return &model.obs_cdelay;
    case 0x030: *field_mask = 0x071f1f03u; return &model.solve_ctrl;
    case 0x034: *field_mask = 0xffffffffu; return &model.solve_min_drive;
    case 0x038: *field_mask = 0xffffffffu; return &model.solve_coef_bound;
    case 0x040: *field_mask = 0x00001fffu; return &model.guard_margin;
    case 0x044: *field_mask = 0xffffffffu; return &model.guard_pwr_limit;
    case 0x048: *field_mask = 0x0000ffffu; return &model.guard_sat_limit;
    case 0x04c: *field_mask = 0x0000ffffu; return &model.guard_clip_limit;
    case 0x060: *field_mask = 0xfffffff0u; return &model.dma_addr;
    case 0x064: *field_mask = 0x00fffff0u; return &model.dma_len;
    case 0x074: *field_mask = 0x000001ffu; return &model.irq_enable;
    default: return NULL;
  }
}

static uint32_t *shadow_global(uint32_t addr, uint32_t *field_mask) {
  if (addr == 0x010) { *field_mask = 0xffffu; return &model.shadow.thr[0]; }
  if (addr == 0x014) { *field_mask = 0xffffu; return &model.shadow.thr[1]; }
  if (addr == 0x018) { *field_mask = 0xfu; return &model.shadow.win; }
  if (addr == 0x01c) { *field_mask = 0xffffu; return &model.shadow.clip; }
  if (addr == 0x050) { *field_mask = GRID_FIELDS; return &model.shadow.temp_grid; }
  if (addr == 0x054) { *field_mask = 0xfffu; return &model.shadow.temp_hyst; }
  return NULL;
}

static uint32_t *carrier_reg(uint32_t addr, uint32_t *field_mask) {
  int k = (int)((addr - 0x0a0) >> 4);
  if (addr == 0x058) {
    *field_mask = SHAPE_EN;
    return &model.shadow.car.shape;
  }
  if (addr < 0x0a0 || k >= SHAPE_CARRIERS) return NULL;
  switch (addr & 0xfu) {
    case 0x0: *field_mask = CAR_CTRL_FIELDS; return &model.shadow.car.ctrl[k];
    case 0x4: *field_mask = CAR_FREQ_FIELDS; return &model.shadow.car.freq[k];
    case 0x8: *field_mask = 0xffffffffu; return &model.shadow.car.weight[k];
    default: return NULL;
  }
}

static int32_t *pulse_entry(uint32_t addr) {
  if (addr >= 0x400 && addr <= 0x480) return &model.shadow.pulse[0][(addr - 0x400) >> 2];
  if (addr >= 0x500 && addr <= 0x580) return &model.shadow.pulse[1][(addr - 0x500) >> 2];
  return NULL;
}

static void register_write(int64_t setup, uint32_t addr, uint32_t wdata, int strb, int err_seen,
                      int *err_expected) {
  int pending = pending_now();
  int pending_changed = model.pending_change > setup;
  int active_changed = model.active_change > setup;
  int shadow_refusal = expect_of(pending, !pending, pending_changed);
  uint32_t field_mask = 0;
  uint32_t *reg;
  int32_t *pulse;
  int refused;

  *err_expected = 0;

  if (addr < 0x1000) {
    if ((reg = carrier_reg(addr, &field_mask)) != NULL) {
      uint32_t value = merge_strobes(*reg, wdata, strb) & field_mask;
      int en_before = (model.shadow.car.shape & SHAPE_EN) != 0;
      *err_expected = shadow_refusal;
      refused = *err_expected == ERR_UNKNOWN ? err_seen : *err_expected;
      if (!refused) {
        *reg = value;
        shape_write(model.t, &model.shadow.car, model.shadow.pulse, en_before);
      }
      return;
    }
    if ((reg = shadow_global(addr, &field_mask)) != NULL) {
      uint32_t value = merge_strobes(*reg, wdata, strb) & field_mask;
      int bad = addr == 0x018 && (((value & 3u) == 3u) || (((value >> 2) & 3u) == 3u));
      if (addr == 0x050 && ((value >> 16) & 0xfu) > 8) bad = 1;
      *err_expected = bad ? 1 : shadow_refusal;
      refused = *err_expected == ERR_UNKNOWN ? err_seen : *err_expected;
      if (!refused) *reg = value;
      return;
    }
    if ((pulse = pulse_entry(addr)) != NULL) {
      uint32_t value = merge_strobes((uint32_t)*pulse & 0xffffu, wdata, strb);
      *err_expected = shadow_refusal;
      refused = *err_expected == ERR_UNKNOWN ? err_seen : *err_expected;
      if (!refused) {
        *pulse = sext(value & 0xffffu, 16);
        shape_write(model.t, &model.shadow.car, model.shadow.pulse,
                    (model.shadow.car.shape & SHAPE_EN) != 0);
      }
      return;
    }
    if (addr == 0x008) {
      uint32_t value = merge_strobes(model.commit_reg, wdata, strb) & 0xffffu;
      int64_t first, last;
      shape_commit_window(setup, &first, &last);
      model.wait_least = (int)(first - setup - 1);
      model.wait_most = (int)(last - setup - 1);
      *err_expected = shadow_refusal;
      refused = *err_expected == ERR_UNKNOWN ? err_seen : *err_expected;
      shape_commit_seen(model.t);
      if (!refused) {
        model.commit_reg = value;
        model.commit_state = COMMIT_WAITING;
        model.commit_cycle = model.t;
        model.pending_change = model.t + 1;
      }
      return;
    }
    if ((reg = global_rw(addr, &field_mask)) != NULL) {
      uint32_t value = merge_strobes(*reg, wdata, strb);
      if (addr == 0x030 && (value & 3u) == 0) {
        *err_expected = 1;
        return;
      }
      *reg = value;
      return;
    }
    if (addr == 0x068) {
      uint32_t kind = merge_strobes(0, wdata, strb) & 7u;
      *err_expected = kind == 0 || kind >= 6 ? 1 : ERR_UNKNOWN;
      return;
    }
    if (addr == 0x070) {
      uint32_t value = merge_strobes(0, wdata, strb);
      if (value & 0x10u) model.irq_commit = 0;
      if (value & 0x1u) model.irq_fault = 0;
      if (value & 0x100u) temp_irq_clear();
      return;
    }
    *err_expected = 1;
    return;
  } else {
    int c = (int)((addr - 0x1000) >> 6);
    uint32_t offset = addr & 0x3fu;
    chain_t *ch;
    if (c >= model.n_chains) {
      *err_expected = 1;
      return;
    }
    ch = &chains[c];
    switch (offset) {
      case 0x00: {
        uint32_t value = merge_strobes(model.shadow.ch_ctrl[c], wdata, strb) & CTRL_FIELDS;
        *err_expected = shadow_refusal;
        refused = *err_expected == ERR_UNKNOWN ? err_seen : *err_expected;
        if (!refused) model.shadow.ch_ctrl[c] = value;
        return;
      }
      case 0x04: {
        uint32_t value = merge_strobes(model.shadow.ch_env[c], wdata, strb) & ENV_FIELDS;
        int now = pending || env_write_refused(c, value, active_copy());
        int before = (pending_changed ? !pending : pending) ||
                     env_write_refused(c, value, active_changed ? previous_active_copy() : active_copy());
        *err_expected = expect_of(now, before, pending_changed || active_changed);
        refused = *err_expected == ERR_UNKNOWN ? err_seen : *err_expected;
        if (!refused) model.shadow.ch_env[c] = value;
        return;
      }
      case 0x08: {
        uint32_t value = merge_strobes(0, wdata, strb);
        int save_refused = (value & 0x10u) ? temp_save_refusal(c) : 0;
        *err_expected = (value & 1u) ? ERR_UNKNOWN : 0;
        if (save_refused == 1) *err_expected = 1;
        else if (save_refused) *err_expected = ERR_UNKNOWN;
        refused = *err_expected == ERR_UNKNOWN ? err_seen : *err_expected;
        if (refused) return;
        if (value & 1u) request_init(c);
        if ((value & 2u) && ch->defer_rollback) ch->deferred = 1;
        else if (value & 2u) {
          request_t *request = add_request(c, model.t + COMMAND_RAISE_DELAY + REQUEST_DELAY);
          if (request != NULL && !request->guard) request->gen_open = 1;
        }
        if (value & 8u) ch->clear_due = 1;
        if (value & 0x10u) temp_save(c, (int)((value >> 8) & 7u));
        if (value & 0x20u) temp_clear_hold(c);
        return;
      }
      case 0x14: ch->cnt_clip = 0; return;
      case 0x18: ch->cnt_sat = 0; return;
      case 0x1c: ch->cnt_ovf = 0; return;
      case 0x24:
        ch->bank.swaps = 0;
        ch->bank.rollbacks = 0;
        ch->swap_uncounted = 0;
        ch->rollback_uncounted = 0;
        return;
      case 0x28: return;
      default: *err_expected = 1; return;
    }
  }
}

static void register_read(int64_t setup, uint32_t addr, int *err_expected, uint32_t *rdata,
                     uint32_t *rmask) {
  int fault_changed = model.fault_change > setup;
  int power_changed = model.power_change > setup;
  int pending_changed = model.pending_change > setup;
  int active_changed = model.active_change > setup;
  uint32_t field_mask = 0;
  uint32_t *reg;
  int32_t *pulse;

  *err_expected = 0;
  *rdata = 0;
  *rmask = 0;

  if (addr < 0x1000) {
    if ((reg = carrier_reg(addr, &field_mask)) != NULL) {
      *rdata = *reg & field_mask;
      *rmask = field_mask;
      return;
    }
    if ((addr & 0xfeffu) >= 0x600 && (addr & 0xfeffu) <= 0x680) {
      int known_setup, known;
      *rdata = shape_table_word(setup, (addr >> 8) & 1, (int)((addr & 0xffu) >> 2), &known_setup);
      *rdata = shape_table_word(model.t, (addr >> 8) & 1, (int)((addr & 0xffu) >> 2), &known);
      *rmask = known && known_setup ? 0xffffffffu : 0;
      return;
    }
    if ((reg = shadow_global(addr, &field_mask)) != NULL || (reg = global_rw(addr, &field_mask)) != NULL) {
      *rdata = *reg & field_mask;
      *rmask = field_mask;
      if (addr == 0x060) *rmask = 0xffffffffu;
      return;
    }
    if ((pulse = pulse_entry(addr)) != NULL) {
      *rdata = (uint32_t)*pulse & 0xffffu;
      *rmask = 0xffffu;
      return;
    }
    switch (addr) {
      case 0x000: *rdata = 0x47440001u; *rmask = 0xffffffffu; return;
      case 0x004:
        *rdata = (uint32_t)model.n_chains | ((uint32_t)model.n_obs << 8);
        *rmask = 0x3ffu;
        return;
      case 0x008: *rdata = model.commit_reg; *rmask = 0xffffu; return;
      case 0x00c: {
        int stale_known_setup, stale_known;
        int stale_setup = shape_stale(setup, &stale_known_setup);
        int stale = shape_stale(model.t, &stale_known);
        *rdata = model.active_gen | ((uint32_t)pending_now() << 16) | ((uint32_t)stale << 17);
        *rmask = (active_changed ? 0 : 0xffffu) | (pending_changed ? 0 : 0x10000u);
        if (stale_known && stale_known_setup && stale == stale_setup) *rmask |= 0x20000u;
        return;
      }
      case 0x068: *rdata = 0; *rmask = 0xffffffffu; return;
      case 0x06c: return;
      case 0x070: {
        int hold_known;
        /* the fault bit as it stood in the setup cycle */
        *rdata = ((uint32_t)model.irq_commit << 4) |
                 (uint32_t)(model.irq_fault && model.irq_fault_rise <= setup);
        *rdata |= (uint32_t)temp_irq_hold(&hold_known) << 8;
        *rmask = pending_changed ? 0 : 0x10u;
        if (hold_known) *rmask |= 0x100u;
        if ((model.guard_checks & GD_MODEL_GUARD_FAULTS) && !model.obs_running && !fault_changed)
          *rmask |= 0x1u;
        return;
      }
      case 0x078: return;
      case 0x080:
      case 0x084: {
        int first = addr == 0x080 ? 0 : 32, c;
        if (!(model.guard_checks & GD_MODEL_GUARD_FAULTS) || model.obs_running || fault_changed) return;
        for (c = first; c < first + 32; c++) {
          if (c < model.n_chains && (chains[c].muted || chains[c].faulted)) *rdata |= 1u << (c - first);
        }
        *rmask = 0xffffffffu;
        return;
      }
      default: *err_expected = 1; *rmask = 0xffffffffu; return;
    }
  } else {
    int c = (int)((addr - 0x1000) >> 6);
    uint32_t offset = addr & 0x3fu;
    if (c >= model.n_chains) {
      *err_expected = 1;
      *rmask = 0xffffffffu;
      return;
    }
    switch (offset) {
      case 0x00: *rdata = model.shadow.ch_ctrl[c]; *rmask = CTRL_FIELDS; return;
      case 0x04: *rdata = model.shadow.ch_env[c]; *rmask = ENV_FIELDS; return;
      case 0x08: *rdata = 0; *rmask = 0xffffffffu; return;
      case 0x34:
      case 0x38: {
        int known;
        *rdata = shape_energy_read(c, offset == 0x34 ? 0 : 1, setup, model.t, &known);
        *rmask = known ? 0xffffffffu : 0;
        return;
      }
      case 0x20:
        *rdata = chains[c].last_power;
        if ((model.guard_checks & GD_MODEL_GUARD_POWER) && !power_changed) *rmask = 0xffffffffu;
        return;
      case 0x2c:
      case 0x30: {
        int known;
        if (!model.temp_checks) return;
        *rdata = (uint32_t)(offset == 0x2c ? gd_model_ch_temp(c, &known) : gd_model_ch_tstat(c, &known));
        *rmask = (uint32_t)known;

        /* while the loop runs its updates reach the model late, and a due chain may have
           started a step that the test has yet to report */
        if (offset == 0x2c && model.obs_running) *rmask &= ~0xfff000u;
        if (offset == 0x30 && gd_model_step_due(c)) *rmask &= 0x1u;
        return;
      }
      case 0x0c: {
        int known;
        if (!(model.guard_checks & GD_MODEL_GUARD_FAULTS)) return;
        *rdata = (uint32_t)gd_model_ch_status(c, &known);
        *rmask = (uint32_t)known & 0x8u;
        return;
      }
      case 0x10: case 0x14: case 0x18: case 0x1c:
      case 0x24: case 0x28:
        return;
      default: *err_expected = 1; *rmask = 0xffffffffu; return;
    }
  }
}

/* strobe and commit */

static void strobe(void) {
  int c, grid_changed;
  uint32_t ctrl_before[GD_MODEL_MAX_CHAINS];
  int64_t b = model.t + GD_MODEL_BND_ADVANCE;
  bound_t *bound;
  int apply = model.commit_state == COMMIT_WAITING && model.commit_cycle < model.t;

  guard_strobe();
  shape_energy_strobe(model.t, b);
  if (model.n_bounds == MAX_BOUNDS) {
    fprintf(stderr, "gd_model: too many boundaries in flight\n");
    return;
  }
  bound = &model.bound[model.n_bounds++];
  memset(bound, 0, sizeof(*bound));
  bound->b = b;
  bound->commit = apply;
  if (!apply) return;

  for (c = 0; c < model.n_chains; c++)
    model.invalidate[c] = ((model.shadow.ch_env[c] ^ active_copy()->ch_env[c]) & ENV_FIELDS) != 0;
  model.invalidate_cycle = model.t + INVALIDATE_DELAY;
  grid_changed = ((model.shadow.temp_grid ^ active_copy()->temp_grid) & GRID_FIELDS) != 0;
  for (c = 0; c < model.n_chains; c++) ctrl_before[c] = active_copy()->ch_ctrl[c];
  add_epoch(b);
  temp_grid_applied(grid_changed);
  for (c = 0; c < model.n_chains; c++) temp_ctrl_applied(c, ctrl_before[c], active_copy()->ch_ctrl[c]);
  model.active_gen = model.commit_reg & 0xffffu;
  model.commit_state = COMMIT_APPLIED;
  model.apply_cycle = model.t;
  model.active_change = model.t + 1;
}

static void boundaries_at(int64_t n) {
  int i, c;
  while (model.n_bounds > 0 && model.bound[0].b <= n) {
    if (model.bound[0].b == n) {
      for (c = 0; c < model.n_chains; c++)
        timed_boundary(c, model.bound[0].b);
      builder_next();
    }
    for (i = 1; i < model.n_bounds; i++) model.bound[i - 1] = model.bound[i];
    model.n_bounds--;
  }
}

/* public interface */

void gd_model_init(int num_chains, int num_obs) {
  build_tables();
  memset(&model, 0, sizeof(model));
  model.n_chains = num_chains;
  model.n_obs = num_obs;
  model_reset();
}

void gd_model_set_input(int chain, int data) { model.input[chain] = unpack((uint32_t)data); }

int gd_model_cycle(int rst, int strobe_in, int valid, int apb_done, int apb_setup_cycle,
                   int apb_write, int apb_addr, int apb_wdata, int apb_strb, int apb_err_seen,
                   int *apb_err_expected, int *apb_rdata_expected, int *apb_rdata_mask) {
  int64_t t = model.t;
  int expected_valid = model.valid[(t - GD_MODEL_LATENCY) & HMASK];
  int64_t setup;
  int c;

  for (c = 0; c < model.n_chains; c++)
    model.expected_out[c] = (int)pack(chains[c].out[(t - GD_MODEL_LATENCY) & HMASK]);
  *apb_err_expected = ERR_UNKNOWN;
  *apb_rdata_expected = 0;
  *apb_rdata_mask = 0;
  model.wait_least = 0;
  model.wait_most = 0;

  if (rst) {
    int held_out[GD_MODEL_MAX_CHAINS];
    memcpy(held_out, model.expected_out, sizeof(held_out));
    model_reset();
    temp_cycle(1);
    memcpy(model.expected_out, held_out, sizeof(held_out));
    model.t++;
    return 0;
  }

  if (model.commit_state == COMMIT_APPLIED && t == model.apply_cycle + GD_MODEL_COMMIT_HOLD) {
    model.commit_state = COMMIT_IDLE;
    model.pending_change = t;
    model.irq_commit = 1;
  }

  temp_cycle(0);

  /* mute raised four cycles after its strobe and dropped two cycles after CLEAR_FAULT,
     each from the sample that leaves next */
  for (c = 0; c < model.n_chains; c++) {
    chain_t *ch = &chains[c];
    if (ch->unmute_due && t >= ch->unmute_cycle) {
      ch->unmute_due = 0;
      ch->muted = 0;
      model.fault_change = t + 1;
    }

    /* the check sees a mute dropped in its own cycle, but not one dropped a cycle later */
    if (ch->check_due && t >= ch->check_cycle) {
      ch->check_due = 0;
      if (!ch->muted && !ch->mute_due) {
        ch->mute_due = 1;
        ch->mute_cycle = ch->strobe_cycle + MUTE_DELAY;
        ch->fault_due = 1;
        ch->fault_cycle = ch->strobe_cycle + FAULT_DELAY;
      }
    }
    if (ch->mute_due && t >= ch->mute_cycle) {
      ch->mute_due = 0;
      ch->muted = 1;
      temp_muted(c);
      model.fault_change = t + 1;
    }
    if (ch->fault_due && t >= ch->fault_cycle) {
      ch->fault_due = 0;
      if (!model.irq_fault) model.irq_fault_rise = t;
      model.irq_fault = 1;
    }
    ch->muted_at[(t - ACTUATOR_DELAY) & HMASK] = (uint8_t)ch->muted;
  }

  /* the setup cycle travels as 32 bits, so it is placed next to the current cycle */
  setup = t - (int64_t)(uint32_t)((uint32_t)t - (uint32_t)apb_setup_cycle);
  if (apb_done) {
    uint32_t addr = (uint32_t)apb_addr & 0xfffcu;
    if (apb_write) {
      register_write(setup, addr, (uint32_t)apb_wdata, apb_strb, apb_err_seen, apb_err_expected);
    } else {
      uint32_t rdata, rmask;
      register_read(setup, addr, apb_err_expected, &rdata, &rmask);
      *apb_rdata_expected = (int)rdata;
      *apb_rdata_mask = (int)rmask;
    }
  }

  guard_compare();
  if (strobe_in) strobe();
  prune_epochs();

  for (c = 0; c < model.n_chains; c++) {
    iq_t zero = {0, 0};
    chains[c].x[t & HMASK] = valid ? model.input[c] : zero;
  }
  model.valid[t & HMASK] = valid ? 1 : 0;

  for (c = 0; c < model.n_chains; c++) stage_peak(c, 0, t - 2);
  for (c = 0; c < model.n_chains; c++) stage_output(c, 0, t - 34);
  for (c = 0; c < model.n_chains; c++) stage_peak(c, 1, t - 36);
  for (c = 0; c < model.n_chains; c++) {
    stage_output(c, 1, t - 68);
    clipper(c, t - 68);
  }

  if (t == model.invalidate_cycle) {
    for (c = 0; c < model.n_chains; c++)
      if (model.invalidate[c]) invalidate_banks(c);
    builder_next();
  }
  boundaries_at(t - BOUNDARY_DELAY);
  close_request_gens();
  guard_rollback_checks();
  answer_requests();
  for (c = 0; c < model.n_chains; c++) actuator(c, t - ACTUATOR_DELAY);

  model.t++;
  return expected_valid;
}

int gd_model_output(int chain) { return model.expected_out[chain]; }

int gd_model_apb_wait(int *most) {
  *most = model.wait_most;
  return model.wait_least;
}

int gd_model_cpulse(int stage, int tap) {
  int32_t taps[2][PULSE_TAPS][2];
  shape_synthesize(&model.shadow.car, model.shadow.pulse, taps);
  return (int)(((uint32_t)taps[stage][tap][0] & 0xffffu) | ((uint32_t)taps[stage][tap][1] << 16));
}

int gd_model_active_cpulse(int stage, int tap) {
  const settings_t *s = active_copy();
  return (int)(((uint32_t)s->ctap[stage][tap][0] & 0xffffu) | ((uint32_t)s->ctap[stage][tap][1] << 16));
}

int gd_model_cancel(int chain, int stage) {
  int known;
  return (int)shape_energy_read(chain, stage, model.t, model.t, &known);
}

int gd_model_cycle_count(void) { return (int)model.t; }

int gd_model_build_ready(int chain) {
  bank_t *bank = &chains[chain].bank;
  int phys = bank->role[ROLE_SHD];
  if (bank->shadow != SHADOW_BUILDING) return -1;
  memcpy(bank->coef[phys], bank->build_coef, sizeof(bank->build_coef));
  build_lut((const int32_t(*)[2])bank->build_coef, bank->lut[phys]);
  bank->set_temp[phys] = bank->build_temp;
  bank->step_set[phys] = bank->build_step;
  if (bank->build_step) temp_step_built(chain);
  bank->shadow = SHADOW_READY;
  bank->valid[ROLE_SHD] = 1;
  bank->shadow_init = bank->build_init;
  builder_next();
  return 0;
}

void gd_model_coef(int index, int coef_i, int coef_q) {
  model.staged_coef[index][0] = coef_i;
  model.staged_coef[index][1] = coef_q;
}

/* returns -1 when the image is dropped behind a pending rollback, 1 when it waits behind one */
int gd_model_image(int chain) {
  int queued = request_build(chain, (const int32_t(*)[2])model.staged_coef);
  if (queued < 0) return -1;
  chains[chain].bank.build_temp = temp_now(chain);
  return queued;
}

void gd_model_staged_coef(int index, int *coef_i, int *coef_q) {
  *coef_i = model.staged_coef[index][0];
  *coef_q = model.staged_coef[index][1];
}

void gd_model_set_judged(int chain) {
  bank_t *bank = &chains[chain].bank;
  bank->judged = 1;
  bank->has_metric = 1;
  bank->probation = 0;
}

/* a rollback requested by the observation loop (failed verdict, or an overrange fault or
   renewal on probation), handed over once CH_STATUS shows it with the strobe held */
int gd_model_guard_rollback(int chain) {
  int accepted = request_rollback(chain, chains[chain].bank.gen);
  if (accepted) chains[chain].bank.probation = 0;
  return accepted;
}

void gd_model_renewed(int chain) { chains[chain].renewed = 1; }

/* an overrange fault reported after the fact also raises IRQ_STATUS.FAULT */
void gd_model_faulted(int chain) {
  if (chains[chain].faulted) return;
  chains[chain].faulted = 1;
  if (!model.irq_fault) model.irq_fault_rise = model.t;
  model.irq_fault = 1;
  model.fault_change = model.t + 1;
}

void gd_model_guard_checks(int flags) { model.guard_checks = flags; }

int gd_model_guard_count(int chain, int which) {
  const chain_t *ch = &chains[chain];
  switch (which) {
    case GD_MODEL_SLOT_POWER: return (int)ch->last_power;
    case GD_MODEL_SLOT_CLIP: return (int)ch->last_clip;
    case GD_MODEL_SLOT_SAT: return (int)ch->last_sat;
    default: return 0;
  }
}

int gd_model_muted(int chain) { return chains[chain].muted; }

/* error metric code */

__extension__ typedef unsigned __int128 wide_t;

static int floor_log2(wide_t v) {
  int bit = -1;
  while (v != 0) {
    v >>= 1;
    bit++;
  }
  return bit;
}

/* the top 24 bits of v, with the bit below them at 2^23 */
static uint64_t mantissa24(wide_t v, int msb) {
  return (uint64_t)(msb >= 23 ? v >> (msb - 23) : v << (23 - msb));
}

int gd_model_error_code(long long sxx, long long syy, long long syx_re, long long syx_im) {
  wide_t p, q, d, product;
  uint64_t re, im, mp, md, r, n, g;
  int lp, ld, e, x;
  if (sxx <= 0 || syy <= 0 || (syx_re == 0 && syx_im == 0)) return 0xffff;
  p = (wide_t)(uint64_t)syy * (uint64_t)sxx;
  re = (uint64_t)(syx_re < 0 ? -syx_re : syx_re);
  im = (uint64_t)(syx_im < 0 ? -syx_im : syx_im);
  q = (wide_t)re * re + (wide_t)im * im;
  if (q > p) return -1;
  d = p - q;
  if (d == 0) return 0x0000;

  lp = floor_log2(p);
  ld = floor_log2(d);
  mp = mantissa24(p, lp);
  md = mantissa24(d, ld);
  r = ((uint64_t)1 << 47) / mp;
  product = (wide_t)md * r;
  if (product >= ((wide_t)1 << 47)) {
    e = ld - lp;
    n = (uint64_t)(product >> 36);
    g = (uint64_t)(product >> 35) & 1u;
  } else {
    e = ld - lp - 1;
    n = (uint64_t)(product >> 35);
    g = (uint64_t)(product >> 34) & 1u;
  }
  n += g;
  if (n == 4096) {
    n = 2048;
    e++;
  }
  x = e + 32;
  if (x > 31) return 0xffff;
  if (x < 0) return 0x0000;
  return (x << 11) | (int)(n & 0x7ffu);
}

/* verdict on probation: value(new) * 64 > value(max(stored, floor code)) * MARGIN, exactly */
int gd_model_verdict_fails(int e_stored, int e) {
  uint64_t margin = model.guard_margin & 0xffu;
  uint32_t floor_code = ((model.guard_margin >> 8) & 0x1fu) << 11;
  uint32_t reference = (uint32_t)e_stored & 0xffffu;
  uint32_t code = (uint32_t)e & 0xffffu;
  uint64_t left, right;
  int shift;
  if (reference < floor_code) reference = floor_code;
  left = (2048u + (code & 0x7ffu)) * 64u;
  right = (2048u + (reference & 0x7ffu)) * margin;
  shift = (int)(code >> 11) - (int)(reference >> 11);
  if (shift >= 0)
    left <<= shift;
  else
    right <<= -shift;
  return left > right;
}

void gd_model_defer_rollback(int chain, int on) {
  chains[chain].defer_rollback = on;
  chains[chain].deferred = 0;
  chains[chain].snapshot_taken = 0;
}

int gd_model_rollback_deferred(int chain) { return chains[chain].deferred; }

/* settles a held-back software rollback once the test knows on which side of the
   boundary read it arrived */
int gd_model_resolve_rollback(int chain, int outcome) {
  chain_t *ch = &chains[chain];
  int result = 0;
  if (!ch->deferred) return -1;
  switch (outcome) {
    case GD_MODEL_RB_BEFORE:
      if (!ch->snapshot_taken) {
        result = -1;
        break;
      }
      ch->bank = ch->snapshot;
      if (!request_rollback(chain, ch->bank.gen)) result = -1;
      bank_boundary(chain);
      view_now(chain);
      builder_next();
      break;
    case GD_MODEL_RB_STALE: ch->bank.stale = 1; break;
    case GD_MODEL_RB_AFTER:
      if (!request_rollback(chain, ch->bank.gen)) result = -1;
      break;
    default: result = -1; break;
  }
  ch->deferred = 0;
  ch->snapshot_taken = 0;
  return result;
}

void gd_model_obs_running(int running) { model.obs_running = running; }

void gd_model_temp_checks(int on) { model.temp_checks = on; }

/* switch select and enable of every input in the current cycle */
void gd_model_obs_switch(int select, int enable) {
  int i;
  for (i = 0; i < model.n_obs && i < 2; i++) {
    int on = (enable >> i) & 1;
    int chain = (select >> (6 * i)) & 0x3f;
    if (on && !model.switch_on[i]) {
      model.switch_chain[i] = chain;
      model.switch_rise[i] = model.t;
    }
    if (!on && model.switch_on[i] && model.switch_chain[i] < model.n_chains) {
      chains[model.switch_chain[i]].window_rise = model.switch_rise[i];
      chains[model.switch_chain[i]].window_fall = model.t;
    }
    model.switch_on[i] = on;
  }
}

/* a boundary of the chain applied now, for a swap or rollback of the loop that the test saw
   after the fact */
void gd_model_boundary_now(int chain) {
  bank_boundary(chain);
  view_now(chain);
  builder_next();
}

/* the staged coefficients are those of the chain's active set, as an export has shown them */
void gd_model_settle_active(int chain) {
  bank_t *bank = &chains[chain].bank;
  int phys = bank->role[ROLE_ACT];
  memcpy(bank->coef[phys], model.staged_coef, sizeof(model.staged_coef));
  build_lut((const int32_t(*)[2])bank->coef[phys], bank->lut[phys]);
}

/* An adaptive update of the chain is ready in its shadow. It was solved from the chain's last
   observation window, whose capture started once settle had elapsed and at the latest a full
   capture before the switch opened. Its coefficients are not modeled, so the output is not
   compared while it is in use. */
int gd_model_update_ready(int chain) {
  chain_t *ch = &chains[chain];
  bank_t *bank = &ch->bank;
  int phys = bank->role[ROLE_SHD];
  int64_t earliest = ch->window_rise + (int64_t)(model.obs_settle & 0xffffu);
  int64_t latest = ch->window_fall - 4096 - (int64_t)(model.obs_cdelay & 0xffu);
  if (ch->window_fall <= ch->window_rise || bank->rb_pending) return -1;
  if (latest < earliest) latest = earliest;
  if (step_in_shadow(bank)) temp_step_replaced(chain);

  /* the solve went ahead, so the verdict on the capture judged the active bank */
  bank->judged = 1;
  bank->has_metric = 1;
  bank->probation = 0;
  bank->set_temp[phys] = temp_over(chain, earliest, latest);
  bank->step_set[phys] = 0;
  bank->shadow = SHADOW_READY;
  bank->valid[ROLE_SHD] = 1;
  bank->shadow_init = 0;
  bank->build_init = 0;
  return bank->set_temp[phys] == TEMP_UNKNOWN ? 1 : 0;
}

/* the temperature in force a number of cycles after the rise of the chain's last switch window,
   TEMP_UNKNOWN when the reading history no longer reaches back that far */
int gd_model_window_temp(int chain, int offset) {
  int64_t cycle = chains[chain].window_rise + offset;
  return temp_over(chain, cycle, cycle);
}

int gd_model_ch_status(int chain, int *mask) {
  const bank_t *bank = &chains[chain].bank;
  uint32_t value = 0, known = 0;
  value |= (uint32_t)chains[chain].muted << 1;
  value |= (uint32_t)chains[chain].faulted << 2;
  if (model.t >= model.fault_change + STATUS_SETTLE) known |= 0x2u;
  if (!model.obs_running) known |= 0x4u;
  value |= (uint32_t)bank->probation << 3;
  if (!model.obs_running && !bank->init_queued &&
      model.t >= chains[chain].probation_change + STATUS_SETTLE)
    known |= 0x8u;
  value |= (uint32_t)bank->rb_pending << 5;
  known |= 0x20u;
  if (!model.obs_running) known |= 0x10u;
  if (bank->shadow != SHADOW_BUILDING) {
    value |= (uint32_t)bank->shadow << 6;
    known |= 0xc0u;
  }
  value |= (uint32_t)bank->valid[ROLE_ACT] << 8;
  value |= (uint32_t)bank->valid[ROLE_LG] << 10;
  known |= 0x500u;
  if (bank->shadow == SHADOW_EMPTY) known |= 0x200u;
  value |= (uint32_t)bank->judged << 11;
  if (!model.obs_running) known |= 0x800u;
  value |= (uint32_t)bank->role[ROLE_ACT] << 12;
  value |= (uint32_t)bank->role[ROLE_SHD] << 14;
  value |= (uint32_t)bank->role[ROLE_LG] << 16;
  known |= 0x3f000u;
  value |= (uint32_t)bank->rb_refused << 18;
  value |= (uint32_t)bank->stale << 19;
  if (model.t - 1 != chains[chain].sticky_cycle) known |= 0xc0000u;
  value |= (uint32_t)chains[chain].renewed << 23;
  if (!model.obs_running) known |= 0x800000u;
  value |= bank->gen << 24;
  known |= 0xff000000u;
  *mask = (int)known;
  return (int)value;
}

int gd_model_counter(int chain, int which) {
  const chain_t *ch = &chains[chain];
  switch (which) {
    case GD_MODEL_CNT_CLIP: return (int)ch->cnt_clip;
    case GD_MODEL_CNT_SAT: return (int)ch->cnt_sat;
    case GD_MODEL_CNT_OVF: return (int)ch->cnt_ovf;
    case GD_MODEL_CNT_UPDATES: {
      uint32_t swaps = ch->bank.swaps, rollbacks = ch->bank.rollbacks;
      if (model.t - 1 < ch->counted_from) {
        swaps -= (uint32_t)ch->swap_uncounted;
        rollbacks -= (uint32_t)ch->rollback_uncounted;
      }
      return (int)((rollbacks << 16) | swaps);
    }
    default: return 0;
  }
}

int gd_model_pending(void) { return pending_now(); }

int gd_model_active_gen(void) { return (int)model.active_gen; }

int gd_model_lut_word(int chain, int role, int branch, int entry, int half) {
  const bank_t *bank = &chains[chain].bank;
  const int16_t *word = bank->lut[bank->role[role]][branch][entry];
  if (half == 0) return (int)(((uint32_t)(uint16_t)word[1] << 16) | (uint16_t)word[0]);
  return (int)(((uint32_t)(uint16_t)word[3] << 16) | (uint16_t)word[2]);
}

int gd_model_rsqrt(int idx) {
  build_tables();
  return (int)rsqrt_table[idx & 127];
}

int gd_model_power(int order, int entry) {
  build_tables();
  return (int)power_table[order][entry];
}

int gd_model_set_temp(int chain, int role) {
  const bank_t *bank = &chains[chain].bank;
  return bank->set_temp[bank->role[role]];
}

int gd_model_set_coef(int chain, int role, int index, int half) {
  const bank_t *bank = &chains[chain].bank;
  return bank->coef[bank->role[role]][index][half & 1];
}

/* the temperature of the active set, settled by a test once CH_TEMP has shown which of two
   readings a step took */
void gd_model_settle_set_temp(int chain, int temp) {
  bank_t *bank = &chains[chain].bank;
  bank->set_temp[bank->role[ROLE_ACT]] = temp;
}

/* state lent to the temperature part */

int64_t core_time(void) { return model.t; }

int core_chains(void) { return model.n_chains; }

uint32_t core_active_ctrl(int chain) { return active_copy()->ch_ctrl[chain]; }

uint32_t core_active_grid(void) { return active_copy()->temp_grid; }

uint32_t core_active_hyst(void) { return active_copy()->temp_hyst; }

uint32_t core_coef_bound(void) { return model.solve_coef_bound; }

int core_active_valid(int chain) { return chains[chain].bank.valid[ROLE_ACT]; }

int core_active_judged(int chain) { return chains[chain].bank.judged; }

int core_active_temp(int chain) {
  const bank_t *bank = &chains[chain].bank;
  return bank->set_temp[bank->role[ROLE_ACT]];
}

void core_active_coef(int chain, int32_t coef[TEMP_COEFS][2]) {
  const bank_t *bank = &chains[chain].bank;
  memcpy(coef, bank->coef[bank->role[ROLE_ACT]], sizeof(bank->coef[0]));
}

int core_blocked(int chain) { return chains[chain].muted || chains[chain].faulted; }

int core_shadow_busy(int chain) {
  const bank_t *bank = &chains[chain].bank;
  return bank->shadow != SHADOW_EMPTY || bank->rb_pending || bank->held;
}

void core_step_build(int chain, const int32_t coef[TEMP_COEFS][2], int temp) {
  bank_t *bank = &chains[chain].bank;
  enter_builder(bank);
  memcpy(bank->build_coef, coef, sizeof(bank->build_coef));
  bank->shadow = SHADOW_BUILDING;
  bank->valid[ROLE_SHD] = 0;
  bank->build_init = 0;
  bank->build_temp = temp;
  bank->build_step = 1;
}
