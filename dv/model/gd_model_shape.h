#ifndef GD_MODEL_SHAPE_H
#define GD_MODEL_SHAPE_H

#include <stdint.h>

#define SHAPE_CARRIERS 4
#define SHAPE_TAPS 33

#define CAR_ENABLE 0x1u
#define CAR_PROTO 0x10u
#define CAR_CTRL_FIELDS 0x11u
#define CAR_FREQ_FIELDS 0xffffffu
#define SHAPE_EN 0x1u

/* PULSE_STALE reads 1 from the cycle after the write that starts a synthesis up to this many
   cycles after it, and a COMMIT set up in that span completes two cycles later */
#define GD_MODEL_SYNTH_MIN 272
#define GD_MODEL_SYNTH_MAX 272

/* cycles after a strobe from which CH_CANCEL1 and CH_CANCEL2 show the slot that it ended */
#define GD_MODEL_CANCEL1_DELAY 42
#define GD_MODEL_CANCEL2_DELAY 82

/* carrier settings of one copy, shadow or active */
typedef struct {
  uint32_t shape;
  uint32_t ctrl[SHAPE_CARRIERS];
  uint32_t freq[SHAPE_CARRIERS];
  uint32_t weight[SHAPE_CARRIERS];
} carriers_t;

void shape_reset_carriers(carriers_t *carriers);
void shape_synthesize(const carriers_t *carriers, const int32_t pulse[2][SHAPE_TAPS],
                      int32_t taps[2][SHAPE_TAPS][2]);
void shape_active_taps(const carriers_t *carriers, const int32_t pulse[2][SHAPE_TAPS],
                       int32_t taps[2][SHAPE_TAPS][2]);
int shape_sine(int index);

/* stale bit, commit hold and the shadow complex table */
void shape_reset(int64_t t);
void shape_write(int64_t t, const carriers_t *carriers, const int32_t pulse[2][SHAPE_TAPS],
                 int en_before);
int shape_stale(int64_t t, int *known);
void shape_commit_window(int64_t setup, int64_t *first, int64_t *last);
uint32_t shape_table_word(int64_t t, int stage, int tap, int *known);
void shape_settle(int64_t t);
void shape_commit_seen(int64_t t);

/* cancellation energy */
void shape_energy_reset(void);
void shape_energy_add(int chain, int stage, int64_t n, int32_t ci, int32_t cq);
void shape_energy_strobe(int64_t t, int64_t b);
uint32_t shape_energy_read(int chain, int stage, int64_t setup, int64_t t, int *known);

#endif
