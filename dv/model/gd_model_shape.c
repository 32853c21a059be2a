#include "gd_model_shape.h"
#include "gd_model.h"

#include <math.h>
#include <string.h>

#define SINE_POINTS 1024
#define QUARTER 256
#define SLOTS 16
#define TWO_PI 6.283185307179586476925

static int32_t quarter_sine[QUARTER + 1];
static int sine_ready;

static int64_t shape_asr(int64_t value, int shift) {
  if (value >= 0) return value >> shift;
  return -((-(value + 1)) >> shift) - 1;
}

static int32_t shape_sat16(int64_t value) {
  if (value > 32767) return 32767;
  if (value < -32768) return -32768;
  return (int32_t)value;
}

static void build_sine(void) {
  int i;
  if (sine_ready) return;
  for (i = 0; i <= QUARTER; i++)
    quarter_sine[i] = (int32_t)floor(32768.0 * sin(TWO_PI * i / SINE_POINTS) + 0.5);
  sine_ready = 1;
}

int shape_sine(int index) {
  int quadrant = (index >> 8) & 3;
  int r = index & 0xff;
  build_sine();
  switch (quadrant) {
    case 0: return quarter_sine[r];
    case 1: return quarter_sine[QUARTER - r];
    case 2: return -quarter_sine[r];
    default: return -quarter_sine[QUARTER - r];
  }
}

static int shape_cosine(int index) { return shape_sine((index + QUARTER) & (SINE_POINTS - 1)); }

void shape_reset_carriers(carriers_t *carriers) {
  int k;
  memset(carriers, 0, sizeof(*carriers));
  for (k = 0; k < SHAPE_CARRIERS; k++) carriers->weight[k] = 0x80008000u;
}

/* synthesis */

void shape_synthesize(const carriers_t *carriers, const int32_t pulse[2][SHAPE_TAPS],
                      int32_t taps[2][SHAPE_TAPS][2]) {
  int stage, j, k;
  for (stage = 0; stage < 2; stage++) {
    for (j = 0; j < SHAPE_TAPS; j++) {
      int64_t acc_re = 0, acc_im = 0;
      for (k = 0; k < SHAPE_CARRIERS; k++) {
        uint32_t phi = carriers->freq[k] & CAR_FREQ_FIELDS;
        int proto = (carriers->ctrl[k] & CAR_PROTO) ? 1 : 0;
        int64_t weight = (carriers->weight[k] >> (16 * stage)) & 0xffffu;
        uint32_t phase = (phi * (uint32_t)j) & CAR_FREQ_FIELDS;
        int index = (int)(((phase + (1u << 13)) >> 14) & (SINE_POINTS - 1));
        int64_t w;
        if (!(carriers->ctrl[k] & CAR_ENABLE)) continue;
        w = shape_asr(weight * pulse[proto][j], 15);
        acc_re += w * shape_cosine(index);
        acc_im += w * shape_sine(index);
      }
      taps[stage][j][0] = shape_sat16(shape_asr(acc_re + (1 << 14), 15));
      taps[stage][j][1] = shape_sat16(shape_asr(acc_im + (1 << 14), 15));
    }
  }
}

/* what a commit loads into the active complex tables */
void shape_active_taps(const carriers_t *carriers, const int32_t pulse[2][SHAPE_TAPS],
                       int32_t taps[2][SHAPE_TAPS][2]) {
  int stage, j;
  if (carriers->shape & SHAPE_EN) {
    shape_synthesize(carriers, pulse, taps);
    return;
  }
  for (stage = 0; stage < 2; stage++)
    for (j = 0; j < SHAPE_TAPS; j++) {
      taps[stage][j][0] = pulse[stage][j];
      taps[stage][j][1] = 0;
    }
}

/* stale bit and the shadow complex table */

static struct {
  int running;
  int64_t trigger;
  int64_t cleared;
  int table_known;
  int32_t table[2][SHAPE_TAPS][2];
  int32_t next[2][SHAPE_TAPS][2];
} synth;

void shape_reset(int64_t t) {
  memset(&synth, 0, sizeof(synth));
  synth.table_known = 1;
  synth.cleared = t;
  synth.trigger = t - GD_MODEL_SYNTH_MAX - 2;
}

/* the table is taken as written when the latest synthesis can have finished */
void shape_settle(int64_t t) {
  if (synth.running && t > synth.trigger + GD_MODEL_SYNTH_MAX) {
    synth.running = 0;
    memcpy(synth.table, synth.next, sizeof(synth.table));
    synth.table_known = 1;
  }
}

/* an accepted write to a carrier setting, a pulse table or CFR_SHAPE in cycle t */
void shape_write(int64_t t, const carriers_t *carriers, const int32_t pulse[2][SHAPE_TAPS],
                 int en_before) {
  shape_settle(t);
  if (carriers->shape & SHAPE_EN) {
    synth.running = 1;
    synth.trigger = t;
    synth.table_known = 0;
    shape_synthesize(carriers, pulse, synth.next);
  } else if (en_before) {
    /* an abandoned synthesis leaves the table part written */
    if (synth.running) synth.table_known = 0;
    synth.running = 0;
    synth.cleared = t;
  }
}

/* a COMMIT that completes shows that the latest synthesis is done */
void shape_commit_seen(int64_t t) {
  if (synth.running && t > synth.trigger) {
    synth.running = 0;
    memcpy(synth.table, synth.next, sizeof(synth.table));
    synth.table_known = 1;
  }
}

/* PULSE_STALE as a read completing in cycle t sees it */
int shape_stale(int64_t t, int *known) {
  shape_settle(t);
  *known = 1;
  if (!synth.running) return 0;
  if (t <= synth.trigger) return 0;
  if (t <= synth.trigger + GD_MODEL_SYNTH_MIN) return 1;
  *known = 0;
  return 1;
}

/* cycles in which a COMMIT set up in cycle setup may complete */
void shape_commit_window(int64_t setup, int64_t *first, int64_t *last) {
  shape_settle(setup);
  *first = *last = setup + 1;
  if (!synth.running || setup <= synth.trigger) return;
  if (synth.trigger + GD_MODEL_SYNTH_MIN + 2 > *first) *first = synth.trigger + GD_MODEL_SYNTH_MIN + 2;
  if (synth.trigger + GD_MODEL_SYNTH_MAX + 2 > *last) *last = synth.trigger + GD_MODEL_SYNTH_MAX + 2;
}

uint32_t shape_table_word(int64_t t, int stage, int tap, int *known) {
  shape_settle(t);
  *known = synth.table_known && !synth.running;
  return ((uint32_t)synth.table[stage][tap][0] & 0xffffu) |
         (((uint32_t)synth.table[stage][tap][1] & 0xffffu) << 16);
}

/* cancellation energy per slot, a slot being the peaks from one boundary to the next */

static struct {
  int64_t count;
  int64_t b[SLOTS];
  int64_t strobe[SLOTS];
  uint32_t sum[GD_MODEL_MAX_CHAINS][2][SLOTS];
} energy;

void shape_energy_reset(void) { memset(&energy, 0, sizeof(energy)); }

void shape_energy_add(int chain, int stage, int64_t n, int32_t ci, int32_t cq) {
  int64_t slot = energy.count;
  uint32_t *sum;
  uint64_t value = ((uint64_t)((int64_t)ci * ci + (int64_t)cq * cq)) >> 16;
  while (slot > 0 && slot > energy.count - SLOTS && energy.b[(slot - 1) % SLOTS] > n) slot--;
  sum = &energy.sum[chain][stage][slot % SLOTS];
  *sum = (uint64_t)*sum + value > 0xffffffffu ? 0xffffffffu : (uint32_t)(*sum + value);
}

void shape_energy_strobe(int64_t t, int64_t b) {
  int c;
  int64_t next = energy.count + 1;
  energy.b[energy.count % SLOTS] = b;
  energy.strobe[energy.count % SLOTS] = t;
  for (c = 0; c < GD_MODEL_MAX_CHAINS; c++) {
    energy.sum[c][0][next % SLOTS] = 0;
    energy.sum[c][1][next % SLOTS] = 0;
  }
  energy.count = next;
}

static int64_t last_completed(int stage, int64_t t) {
  int64_t k, delay = stage == 0 ? GD_MODEL_CANCEL1_DELAY : GD_MODEL_CANCEL2_DELAY;
  for (k = energy.count - 1; k >= 0 && k > energy.count - SLOTS; k--)
    if (energy.strobe[k % SLOTS] + delay <= t) return k;
  return -1;
}

/* CH_CANCEL of a read set up in cycle setup that completes in cycle t */
uint32_t shape_energy_read(int chain, int stage, int64_t setup, int64_t t, int *known) {
  int64_t k = last_completed(stage, t);
  *known = last_completed(stage, setup) == k;
  if (k < 0) return 0;
  return energy.sum[chain][stage][k % SLOTS];
}
