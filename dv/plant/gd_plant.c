#include "gd_plant.h"

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#define RING 512
#define RING_MASK (RING - 1)
#define FULL_SCALE 32768.0
#define TWO_PI 6.283185307179586

typedef struct {
  double re;
  double im;
} cplx_t;

/* nominal PA by order and tap, full scale 1.0 in and out, fitted to a Rapp curve (saturation 0.9,
   smoothness 1) with 20 degrees of AM/PM at saturation */
static const double base_re[GD_PLANT_ORDERS][GD_PLANT_TAPS] = {
    {0.988, -0.080, 0.020}, {0.040, 0.000, 0.000}, {-0.491, 0.060, -0.020},
    {0.000, 0.000, 0.000},  {0.148, -0.030, 0.000}, {0.010, 0.000, 0.000},
    {0.017, 0.000, 0.000}};
static const double base_im[GD_PLANT_ORDERS][GD_PLANT_TAPS] = {
    {0.000, 0.030, -0.010}, {0.020, 0.010, 0.000}, {0.316, -0.040, 0.000},
    {-0.030, 0.000, 0.000}, {-0.336, 0.000, 0.000}, {0.000, 0.000, 0.000},
    {0.138, 0.000, 0.000}};

static const double coef_spread = 0.05;
static const double couple_magnitude = 0.03;
static const double couple_angle = 0.7;
static const double couple_spread = 0.1;
static const double drift_gain = 0.0116;
static const double drift_phase = 0.035;
static const double drift_period_min = 1.5e6;
static const double drift_period_max = 3.0e6;
/* PA drift per degree C from the reference temperature */
static const double temperature_reference = 25.0;
static const double temperature_gain_linear = -0.0015;
static const double temperature_phase_linear = 0.2 * TWO_PI / 360.0;
static const double temperature_gain_higher = 0.005;
static const double temperature_curve_higher = 2.0e-5;
static const double temperature_phase_higher = 0.4 * TWO_PI / 360.0;
static const double temperature_spread = 0.2;
static const double rx_gain_magnitude = 0.9;
static const double rx_gain_angle = 0.5;
static const double rx_noise_dbfs = -70.0;
/* The switch transient starts above full scale, so a capture that began inside the settle time
   would see overrange samples and abort. */
static const double transient_amplitude = 1.2;
static const double transient_tau = 64.0;
static const double transient_freq = 0.01;
static const int transient_length = 1000;

typedef struct {
  double gain_period;
  double gain_phase;
  double phase_period;
  double phase_phase;
} drift_t;

typedef struct {
  double gain;
  double curve;
  double phase;
} heat_t;

typedef struct {
  int sel;
  int en;
  int64_t moved;
  cplx_t path[RING];
  int word;
} receiver_t;

static struct {
  int ready;
  int chains;
  int obs;
  int latency;
  int loop_delay;
  char outdir[1024];
  uint64_t rng;
  cplx_t coef[GD_PLANT_MAX_CHAINS][GD_PLANT_ORDERS][GD_PLANT_TAPS];
  cplx_t hot[GD_PLANT_MAX_CHAINS][GD_PLANT_ORDERS][GD_PLANT_TAPS];
  heat_t heat[GD_PLANT_MAX_CHAINS][GD_PLANT_ORDERS];
  int temperature[GD_PLANT_MAX_CHAINS];
  uint64_t heat_rng;
  FILE *temperature_log;
  cplx_t couple_lower[GD_PLANT_MAX_CHAINS];
  cplx_t couple_upper[GD_PLANT_MAX_CHAINS];
  drift_t drift[GD_PLANT_MAX_CHAINS];
  cplx_t rx_gain;
  double noise_sigma;
  int32_t input[GD_PLANT_MAX_CHAINS][RING];
  int32_t dac[GD_PLANT_MAX_CHAINS];
  int index[RING];
  int dump_index;
  cplx_t pa_in[GD_PLANT_MAX_CHAINS][GD_PLANT_TAPS];
  cplx_t pa_out[GD_PLANT_MAX_CHAINS];
  receiver_t rx[GD_PLANT_MAX_OBS];
  int64_t cycle;
  FILE *dump;
  int dump_left;
} plant;

static cplx_t cmul(cplx_t a, cplx_t b) {
  cplx_t r;
  r.re = a.re * b.re - a.im * b.im;
  r.im = a.re * b.im + a.im * b.re;
  return r;
}

static cplx_t cadd(cplx_t a, cplx_t b) {
  cplx_t r;
  r.re = a.re + b.re;
  r.im = a.im + b.im;
  return r;
}

static cplx_t cscale(cplx_t a, double s) {
  cplx_t r;
  r.re = a.re * s;
  r.im = a.im * s;
  return r;
}

static cplx_t polar(double magnitude, double angle) {
  cplx_t r;
  r.re = magnitude * cos(angle);
  r.im = magnitude * sin(angle);
  return r;
}

static cplx_t unpack(int word) {
  cplx_t r;
  r.re = (double)(int16_t)(uint16_t)((uint32_t)word & 0xffffu) / FULL_SCALE;
  r.im = (double)(int16_t)(uint16_t)((uint32_t)word >> 16) / FULL_SCALE;
  return r;
}

static int quantize(double value) {
  double q = floor(value * FULL_SCALE + 0.5);
  if (q > 32767.0) q = 32767.0;
  if (q < -32768.0) q = -32768.0;
  return (int)q;
}

static uint64_t next_random(void) {
  uint64_t z = (plant.rng += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

static double uniform(void) { return ((double)(next_random() >> 11) + 0.5) / 9007199254740992.0; }

static double gaussian(void) { return sqrt(-2.0 * log(uniform())) * cos(TWO_PI * uniform()); }

/* The temperature drift is drawn from a stream of its own, so the drawn PA, the receiver and the
   noise stay those of a run without temperature. */
static double heat_gaussian(void) {
  double first, second;
  uint64_t z = (plant.heat_rng += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  first = ((double)((z ^ (z >> 31)) >> 11) + 0.5) / 9007199254740992.0;
  z = (plant.heat_rng += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  second = ((double)((z ^ (z >> 31)) >> 11) + 0.5) / 9007199254740992.0;
  return sqrt(-2.0 * log(first)) * cos(TWO_PI * second);
}

static cplx_t spread(cplx_t value, double amount) {
  cplx_t factor;
  factor.re = 1.0 + amount * gaussian();
  factor.im = amount * gaussian();
  return cmul(value, factor);
}

static cplx_t drift_at(int c, int64_t t) {
  const drift_t *d = &plant.drift[c];
  double gain = 1.0 + drift_gain * sin(TWO_PI * (double)t / d->gain_period + d->gain_phase);
  double phase = drift_phase * sin(TWO_PI * (double)t / d->phase_period + d->phase_phase);
  return polar(gain, phase);
}

static void write_params(void) {
  char path[1100];
  FILE *f;
  snprintf(path, sizeof path, "%s/plant.txt", plant.outdir);
  f = fopen(path, "w");
  if (f == NULL) return;
  fprintf(f, "chains %d\nobs %d\nlatency %d\nloop_delay %d\n", plant.chains, plant.obs,
          plant.latency, plant.loop_delay);
  fprintf(f, "drift_depth %.17g %.17g\n", drift_gain, drift_phase);
  fprintf(f, "rx_gain %.17g %.17g\nnoise_sigma %.17g\n", plant.rx_gain.re, plant.rx_gain.im,
          plant.noise_sigma);
  fprintf(f, "transient %.17g %.17g %.17g %d\n", transient_amplitude, transient_tau,
          transient_freq, transient_length);
  fprintf(f, "temperature_reference %.17g\n", temperature_reference);
  for (int c = 0; c < plant.chains; c++) {
    const drift_t *d = &plant.drift[c];
    fprintf(f, "drift %d %.17g %.17g %.17g %.17g\n", c, d->gain_period, d->gain_phase,
            d->phase_period, d->phase_phase);
    fprintf(f, "couple %d %.17g %.17g %.17g %.17g\n", c, plant.couple_lower[c].re,
            plant.couple_lower[c].im, plant.couple_upper[c].re, plant.couple_upper[c].im);
    for (int k = 0; k < GD_PLANT_ORDERS; k++)
      for (int m = 0; m < GD_PLANT_TAPS; m++)
        fprintf(f, "coef %d %d %d %.17g %.17g\n", c, k + 1, m, plant.coef[c][k][m].re,
                plant.coef[c][k][m].im);
    for (int k = 0; k < GD_PLANT_ORDERS; k++)
      fprintf(f, "heat %d %d %.17g %.17g %.17g\n", c, k + 1, plant.heat[c][k].gain,
              plant.heat[c][k].curve, plant.heat[c][k].phase);
  }
  fclose(f);
}

int gd_plant_init(int num_chains, int num_obs, int seed, int latency, int loop_delay,
                  const char *outdir) {
  memset(&plant, 0, sizeof plant);
  if (num_chains < 1 || num_chains > GD_PLANT_MAX_CHAINS || num_obs < 1 ||
      num_obs > GD_PLANT_MAX_OBS || latency < 0 || latency >= RING || loop_delay < 1 ||
      loop_delay >= RING)
    return -1;
  plant.chains = num_chains;
  plant.obs = num_obs;
  plant.latency = latency;
  plant.loop_delay = loop_delay;
  snprintf(plant.outdir, sizeof plant.outdir, "%s", outdir);
  plant.rng = 0x5eed0000ull ^ (uint64_t)(uint32_t)seed;

  for (int c = 0; c < num_chains; c++) {
    cplx_t nominal_couple = polar(couple_magnitude, couple_angle);
    drift_t *d = &plant.drift[c];
    for (int k = 0; k < GD_PLANT_ORDERS; k++)
      for (int m = 0; m < GD_PLANT_TAPS; m++) {
        cplx_t nominal;
        nominal.re = base_re[k][m];
        nominal.im = base_im[k][m];
        plant.coef[c][k][m] = spread(nominal, coef_spread);
      }
    plant.couple_lower[c] = c > 0 ? spread(nominal_couple, couple_spread) : cscale(nominal_couple, 0.0);
    plant.couple_upper[c] =
        c < num_chains - 1 ? spread(nominal_couple, couple_spread) : cscale(nominal_couple, 0.0);
    d->gain_period = drift_period_min + (drift_period_max - drift_period_min) * uniform();
    d->gain_phase = TWO_PI * uniform();
    d->phase_period = drift_period_min + (drift_period_max - drift_period_min) * uniform();
    d->phase_phase = TWO_PI * uniform();
  }
  plant.heat_rng = 0x7e3d0000ull ^ (uint64_t)(uint32_t)seed;
  for (int c = 0; c < num_chains; c++) {
    plant.temperature[c] = GD_PLANT_NO_TEMPERATURE;
    for (int k = 0; k < GD_PLANT_ORDERS; k++) {
      heat_t *h = &plant.heat[c][k];
      h->gain = (k == 0 ? temperature_gain_linear : temperature_gain_higher) *
                (1.0 + temperature_spread * heat_gaussian());
      h->curve = (k == 0 ? 0.0 : temperature_curve_higher) *
                 (1.0 + temperature_spread * heat_gaussian());
      h->phase = (k == 0 ? temperature_phase_linear : temperature_phase_higher) *
                 (1.0 + temperature_spread * heat_gaussian());
    }
  }
  memcpy(plant.hot, plant.coef, sizeof plant.hot);
  plant.rx_gain = polar(rx_gain_magnitude, rx_gain_angle);
  plant.noise_sigma = pow(10.0, rx_noise_dbfs / 20.0) / sqrt(2.0);
  for (int i = 0; i < num_obs; i++) plant.rx[i].moved = -(int64_t)transient_length;
  plant.ready = 1;
  write_params();
  return 0;
}

void gd_plant_set_input(int chain, int data) {
  if (plant.ready && chain >= 0 && chain < plant.chains)
    plant.input[chain][plant.cycle & RING_MASK] = data;
}

void gd_plant_set_index(int index) {
  if (plant.ready) plant.index[plant.cycle & RING_MASK] = index;
}

void gd_plant_set_dac(int chain, int data) {
  if (plant.ready && chain >= 0 && chain < plant.chains) plant.dac[chain] = data;
}

static void amplifiers(void) {
  for (int c = 0; c < plant.chains; c++) {
    cplx_t v = unpack(plant.dac[c]);
    if (c > 0) v = cadd(v, cmul(plant.couple_lower[c], unpack(plant.dac[c - 1])));
    if (c < plant.chains - 1) v = cadd(v, cmul(plant.couple_upper[c], unpack(plant.dac[c + 1])));
    v = cmul(v, drift_at(c, plant.cycle));
    for (int m = GD_PLANT_TAPS - 1; m > 0; m--) plant.pa_in[c][m] = plant.pa_in[c][m - 1];
    plant.pa_in[c][0] = v;
  }
  for (int c = 0; c < plant.chains; c++) {
    cplx_t y = {0.0, 0.0};
    for (int m = 0; m < GD_PLANT_TAPS; m++) {
      cplx_t v = plant.pa_in[c][m];
      double r = sqrt(v.re * v.re + v.im * v.im);
      double power = 1.0;
      for (int k = 0; k < GD_PLANT_ORDERS; k++) {
        y = cadd(y, cscale(cmul(plant.hot[c][k][m], v), power));
        power *= r;
      }
    }
    plant.pa_out[c] = y;
  }
}

static void receivers(int obs_sel, int obs_en) {
  for (int i = 0; i < plant.obs; i++) {
    receiver_t *rx = &plant.rx[i];
    int sel = (obs_sel >> (6 * i)) & 0x3f;
    int en = (obs_en >> i) & 1;
    cplx_t path = {0.0, 0.0};
    cplx_t out;
    int64_t since;

    /* switch, with a ringing transient from each move or enable */
    if (sel != rx->sel || (en && !rx->en)) rx->moved = plant.cycle;
    rx->sel = sel;
    rx->en = en;
    if (en && sel < plant.chains) path = plant.pa_out[sel];
    since = plant.cycle - rx->moved;
    if (since < transient_length)
      path = cadd(path, polar(transient_amplitude * exp(-(double)since / transient_tau),
                              TWO_PI * transient_freq * (double)since));
    rx->path[plant.cycle & RING_MASK] = path;

    /* the sample for the next rising edge left the switch loop_delay - 1 cycles ago */
    out = cmul(plant.rx_gain, rx->path[(plant.cycle + 1 - plant.loop_delay) & RING_MASK]);
    out.re += plant.noise_sigma * gaussian();
    out.im += plant.noise_sigma * gaussian();
    rx->word = (int)(((uint32_t)(uint16_t)quantize(out.im) << 16) | (uint16_t)quantize(out.re));
  }
}

static void dump_line(void) {
  int64_t t = plant.cycle;
  int index = plant.index[(t - plant.latency) & RING_MASK];
  if (plant.dump_index >= 0) {
    if (index != plant.dump_index) return;
    plant.dump_index = -1;
  }
  fprintf(plant.dump, "%lld %d", (long long)t, index);
  for (int c = 0; c < plant.chains; c++) {
    int32_t x = plant.input[c][(t - plant.latency) & RING_MASK];
    int32_t u = plant.dac[c];
    fprintf(plant.dump, " %d %d %d %d %.17g %.17g", (int16_t)(x & 0xffff), (int16_t)(x >> 16),
            (int16_t)(u & 0xffff), (int16_t)(u >> 16), plant.pa_out[c].re, plant.pa_out[c].im);
  }
  fputc('\n', plant.dump);
  if (--plant.dump_left == 0) {
    fclose(plant.dump);
    plant.dump = NULL;
  }
}

void gd_plant_step(int obs_sel, int obs_en) {
  if (!plant.ready) return;
  amplifiers();
  receivers(obs_sel, obs_en);
  if (plant.dump != NULL) dump_line();
  plant.cycle++;
}

void gd_plant_set_temperature(int chain, int value) {
  double delta;
  if (!plant.ready || chain < 0 || chain >= plant.chains || value == plant.temperature[chain])
    return;
  plant.temperature[chain] = value;
  delta = (double)value / 8.0 - temperature_reference;

  /* no temperature or the reference keeps the drawn PA exactly */
  if (value == GD_PLANT_NO_TEMPERATURE || delta == 0.0) {
    memcpy(plant.hot[chain], plant.coef[chain], sizeof plant.hot[chain]);
  } else {
    for (int k = 0; k < GD_PLANT_ORDERS; k++) {
      const heat_t *h = &plant.heat[chain][k];
      cplx_t factor = polar(1.0 + h->gain * delta + h->curve * delta * delta, h->phase * delta);
      for (int m = 0; m < GD_PLANT_TAPS; m++)
        plant.hot[chain][k][m] = cmul(plant.coef[chain][k][m], factor);
    }
  }

  if (plant.temperature_log == NULL) {
    char path[1100];
    snprintf(path, sizeof path, "%s/plant_temperature.txt", plant.outdir);
    plant.temperature_log = fopen(path, "w");
  }
  if (plant.temperature_log != NULL) {
    fprintf(plant.temperature_log, "%lld %d %d\n", (long long)plant.cycle, chain, value);
    fflush(plant.temperature_log);
  }
}

void gd_plant_set_rx_scale(double scale) {
  if (plant.ready) plant.rx_gain = polar(rx_gain_magnitude * scale, rx_gain_angle);
}

int gd_plant_obs(int input) {
  if (!plant.ready || input < 0 || input >= plant.obs) return 0;
  return plant.rx[input].word;
}

int gd_plant_dump(const char *name, int length, int first_index) {
  char path[1100];
  if (!plant.ready || plant.dump != NULL || length < 1) return -1;
  snprintf(path, sizeof path, "%s/%s.txt", plant.outdir, name);
  plant.dump = fopen(path, "w");
  if (plant.dump == NULL) return -1;
  plant.dump_left = length;
  plant.dump_index = first_index;
  return 0;
}

int gd_plant_dump_busy(void) { return plant.dump != NULL; }

int gd_plant_cycle(void) { return (int)plant.cycle; }

int gd_plant_finish(void) {
  int open = plant.dump != NULL;
  if (plant.temperature_log != NULL) fclose(plant.temperature_log);
  plant.temperature_log = NULL;
  if (open) fclose(plant.dump);
  plant.dump = NULL;
  return open ? -1 : 0;
}
