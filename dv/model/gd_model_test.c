#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gd_model.h"

#ifdef __cplusplus
extern "C" int gd_model_self_test(void);
#else
int gd_model_self_test(void);
#endif

#define CHAINS 4

static int failures;
static int checks;
static int inputs[CHAINS];
static int outputs[CHAINS];
static int last_err;
static int scheduled_strobe = -1;
static int input_valid = 1;

static void check(int condition, const char *what, long long seen, long long expected) {
  checks++;
  if (condition) return;
  failures++;
  printf("FAIL %s: seen %lld expected %lld\n", what, seen, expected);
}

static int pack(int i, int q) { return (int)(((unsigned)q << 16) | ((unsigned)i & 0xffffu)); }
static int low(int word) { return (short)(word & 0xffff); }
static int high(int word) { return (short)((unsigned)word >> 16); }

static void step_full(int rst, int strobe, int apb, int write, int addr, int data, int strb) {
  int c, expected_err, rdata, rmask, t = gd_model_cycle_count();
  for (c = 0; c < CHAINS; c++) gd_model_set_input(c, inputs[c]);
  if (t == scheduled_strobe) strobe = 1;
  gd_model_cycle(rst, strobe, input_valid, apb, t - 1, write, addr, data, strb, 0, &expected_err, &rdata,
                 &rmask);
  last_err = expected_err;
  for (c = 0; c < CHAINS; c++) outputs[c] = gd_model_output(c);
}

static void step(int strobe) { step_full(0, strobe, 0, 0, 0, 0, 0); }

static void write_reg(int addr, int data) {
  step_full(0, 0, 1, 1, addr, data, 0xf);
  step(0);
}

static int read_reg(int addr, int *mask) {
  int c, expected_err, rdata, t = gd_model_cycle_count();
  for (c = 0; c < CHAINS; c++) gd_model_set_input(c, inputs[c]);
  gd_model_cycle(0, 0, input_valid, 1, t - 1, 0, addr, 0, 0xf, 0, &expected_err, &rdata, mask);
  return rdata;
}

static void clear_inputs(void) { memset(inputs, 0, sizeof(inputs)); }

static void run(int cycles) {
  while (cycles-- > 0) step(0);
}

/* a CH_CMD write and the four cycles up to the banks' answer and the sticky bits */
static void command_answered(int chain, int value) {
  write_reg(0x1008 + 0x40 * chain, value);
  run(4);
}

static void start(void) {
  gd_model_init(CHAINS, 1);
  clear_inputs();
  step_full(1, 0, 0, 0, 0, 0, 0);
  step(0);
}

/* returns the cycle of the applying strobe */
static int commit_now(int gen) {
  int strobe_cycle;
  write_reg(0x008, gen);
  run(3);
  strobe_cycle = gd_model_cycle_count();
  step(1);
  run(140);
  return strobe_cycle;
}

/* lets a single sample through at the cycle given and returns the outputs 96 cycles later */
static void send_at(int cycle, const int *samples, int *seen_before, int *seen_at, int *seen_after) {
  int c;
  while (gd_model_cycle_count() < cycle) step(0);
  for (c = 0; c < CHAINS; c++) inputs[c] = samples[c];
  step(0);
  clear_inputs();
  while (gd_model_cycle_count() < cycle + 96) step(0);
  for (c = 0; c < CHAINS; c++) seen_before[c] = outputs[c];
  step(0);
  for (c = 0; c < CHAINS; c++) seen_at[c] = outputs[c];
  step(0);
  for (c = 0; c < CHAINS; c++) seen_after[c] = outputs[c];
}

static void test_tables(void) {
  int order, entry;
  check(gd_model_rsqrt(32) == 130060, "rsqrt 32", gd_model_rsqrt(32), 130060);
  check(gd_model_rsqrt(72) == 87079, "rsqrt 72", gd_model_rsqrt(72), 87079);
  check(gd_model_rsqrt(127) == 65664, "rsqrt 127", gd_model_rsqrt(127), 65664);
  check(gd_model_power(1, 0) == 131072, "power 1 0", gd_model_power(1, 0), 131072);
  check(gd_model_power(3, 1) == 2048, "power 3 1", gd_model_power(3, 1), 2048);
  check(gd_model_power(7, 3) == 14, "power 7 3", gd_model_power(7, 3), 14);
  check(gd_model_power(2, 16) == 65536, "power 2 16", gd_model_power(2, 16), 65536);
  check(gd_model_power(2, 1) == 16384, "power 2 1", gd_model_power(2, 1), 16384);
  check(gd_model_power(4, 2) == 724, "power 4 2", gd_model_power(4, 2), 724);
  check(gd_model_power(7, 64) == 131072, "power 7 64", gd_model_power(7, 64), 131072);

  /* the irrational entries must sit far from a rounding tie */
  for (order = 2; order <= 6; order += 2) {
    for (entry = 0; entry <= 64; entry++) {
      double value = 131072.0 * pow(entry / 64.0, (order - 1) / 2.0);
      double distance = fabs(value - floor(value) - 0.5);
      check(distance > 1e-6, "power tie", order * 100 + entry, 0);
    }
  }
}

static void test_bypass_latency(void) {
  int samples[CHAINS] = {pack(1234, -5678), pack(-32768, 32767), pack(7, -7), pack(100, 200)};
  int before[CHAINS], at[CHAINS], after[CHAINS], c;
  start();
  send_at(300, samples, before, at, after);
  /* reset seen in the cycle a sample leaves: that cycle still shows it, the next shows zero */
  for (c = 0; c < CHAINS; c++) inputs[c] = samples[c];
  step(0);
  clear_inputs();
  run(95);
  step_full(1, 0, 0, 0, 0, 0, 0);
  check(outputs[2] == samples[2], "output in the first reset cycle", outputs[2], samples[2]);
  step(0);
  check(outputs[2] == 0, "output after the reset cycle", outputs[2], 0);
  for (c = 0; c < CHAINS; c++) {
    check(before[c] == 0, "bypass before", before[c], 0);
    check(at[c] == samples[c], "bypass at 96", at[c], samples[c]);
    check(after[c] == 0, "bypass after", after[c], 0);
  }
}

static void test_cfr_single_peak(void) {
  int samples[CHAINS] = {pack(0x6000, 0), 0, 0, 0};
  int before[CHAINS], at[CHAINS], after[CHAINS], strobe_cycle;
  start();
  write_reg(0x010, 0x4000);
  write_reg(0x400, 0x4000);
  write_reg(0x404, 0x2000);
  write_reg(0x1000, 0x3);
  strobe_cycle = commit_now(1);
  send_at(strobe_cycle + 300, samples, before, at, after);
  check(low(at[0]) == 20451 && high(at[0]) == 0, "peak sample", low(at[0]), 20451);
  check(low(before[0]) == -2062, "peak tap before", low(before[0]), -2062);
  check(low(after[0]) == -2062, "peak tap after", low(after[0]), -2062);
  check(at[1] == 0, "peak other chain", at[1], 0);
  check(gd_model_counter(0, GD_MODEL_CNT_OVF) == 0, "no overflow", gd_model_counter(0, 2), 0);
}

static void test_clipper(void) {
  int samples[CHAINS] = {pack(20000, -12000), pack(20000, -12000), 0, 0};
  int before[CHAINS], at[CHAINS], after[CHAINS], strobe_cycle;
  start();
  write_reg(0x01c, 0x4000);
  write_reg(0x1000, 0x3);
  strobe_cycle = commit_now(1);
  send_at(strobe_cycle + 200, samples, before, at, after);
  check(low(at[0]) == 14086 && high(at[0]) == -8453, "clip value", low(at[0]), 14086);
  check(at[1] == samples[1], "clip bypassed chain", at[1], samples[1]);
  check(gd_model_counter(0, GD_MODEL_CNT_CLIP) == 1, "clip count", gd_model_counter(0, 0), 1);
  check(gd_model_counter(1, GD_MODEL_CNT_CLIP) == 0, "clip count bypass", gd_model_counter(1, 0), 0);
}

static void test_blackout(void) {
  static const int offsets[] = {-40, -32, -31, 0, 31, 32, 40};
  static const int cancelled[] = {1, 1, 0, 0, 0, 1, 1};
  int k;
  for (k = 0; k < 7; k++) {
    int samples[CHAINS] = {pack(0x6000, 0), 0, 0, 0};
    int before[CHAINS], at[CHAINS], after[CHAINS], c;
    start();
    write_reg(0x010, 0x4000);
    write_reg(0x400, 0x4000);
    for (c = 0; c < CHAINS; c++) write_reg(0x1000 + 0x40 * c, 0x3);
    commit_now(1);
    write_reg(0x008, 2);
    scheduled_strobe = gd_model_cycle_count() + 100;
    send_at(scheduled_strobe + 32 + offsets[k], samples, before, at, after);
    scheduled_strobe = -1;
    check((low(at[0]) != 0x6000) == cancelled[k], "blackout", offsets[k], cancelled[k]);
  }
}

static void test_allocators(void) {
  int k, c;
  start();
  write_reg(0x010, 0x1000);
  write_reg(0x400, 0x0100);
  for (c = 0; c < CHAINS; c++) write_reg(0x1000 + 0x40 * c, 0x3);
  commit_now(1);
  run(100);
  for (k = 0; k < 9; k++) {
    inputs[0] = pack(0x2000, 0);
    step(0);
    clear_inputs();
    step(0);
  }
  run(200);
  check(gd_model_counter(0, GD_MODEL_CNT_OVF) == 1, "ninth peak overflows", gd_model_counter(0, 2), 1);
}

static void test_commit_timing(void) {
  int t;
  start();
  write_reg(0x010, 0x1234);
  /* COMMIT completes in the strobe cycle, so it waits */
  step(0);
  t = gd_model_cycle_count();
  step_full(0, 1, 1, 1, 0x008, 7, 0xf);
  check(gd_model_active_gen() == 0, "commit in strobe cycle waits", gd_model_active_gen(), 0);
  check(gd_model_pending() == 1, "pending after write", gd_model_pending(), 1);
  run(50);
  t = gd_model_cycle_count();
  step(1);
  check(gd_model_active_gen() == 7, "applied at next strobe", gd_model_active_gen(), 7);
  while (gd_model_cycle_count() < t + 136) step(0);
  check(gd_model_pending() == 1, "pending through cycle 135", gd_model_pending(), 1);
  step(0);
  check(gd_model_pending() == 0, "pending clear at cycle 136", gd_model_pending(), 0);
  step_full(0, 0, 1, 1, 0x010, 0x1111, 0xf);
  check(last_err == 0, "shadow write after pending", last_err, 0);
}

static void test_refusals(void) {
  start();
  step_full(0, 0, 1, 1, 0x018, 0x3, 0xf);
  check(last_err == 1, "CFR_WIN 3 refused", last_err, 1);
  step_full(0, 0, 1, 1, 0x030, 0x01141000, 0xf);
  check(last_err == 1, "MU 0 refused", last_err, 1);
  step_full(0, 0, 1, 1, 0x1004, 0x00020100, 0xf);
  check(last_err == 0, "CH_ENV +1 +2", last_err, 0);
  step_full(0, 0, 1, 1, 0x1004, 0x00050100, 0xf);
  check(last_err == 1, "CH_ENV same chain", last_err, 1);
  step_full(0, 0, 1, 1, 0x1004, 0x00040100, 0xf);
  check(last_err == 1, "CH_ENV own chain", last_err, 1);
  step_full(0, 0, 1, 1, 0x1004, 0x00090100, 0xf);
  check(last_err == 1, "CH_ENV out of range", last_err, 1);
  step_full(0, 0, 1, 1, 0x1000, 0x5, 0xf);
  step_full(0, 0, 1, 1, 0x1004, 0x001f0100, 0xf);
  check(last_err == 1, "CH_ENV with shadow DPD_EN", last_err, 1);
  step_full(0, 0, 1, 1, 0x1100, 0x1, 0xf);
  check(last_err == 1, "chain 4 unmapped", last_err, 1);
  step_full(0, 0, 1, 1, 0x000, 0x1, 0xf);
  check(last_err == 1, "ID read-only", last_err, 1);
  step_full(0, 0, 1, 1, 0x008, 0x1, 0xf);
  check(last_err == 0, "COMMIT accepted", last_err, 0);
  step(0);
  step_full(0, 0, 1, 1, 0x008, 0x2, 0xf);
  check(last_err == 1, "COMMIT while pending", last_err, 1);
  step_full(0, 0, 1, 1, 0x404, 0x2, 0xf);
  check(last_err == 1, "pulse while pending", last_err, 1);
  step_full(0, 0, 1, 1, 0x024, 0x2, 0xf);
  check(last_err == 0, "RW while pending", last_err, 0);
}

static void load_image(int chain, const int *coef_i) {
  int k;
  for (k = 0; k < 40; k++) gd_model_coef(k, coef_i[k], 0);
  gd_model_image(chain);
  gd_model_build_ready(chain);
}

static void test_actuator(void) {
  int coef[40];
  int samples[CHAINS] = {pack(16384, 0), pack(1000, -3), pack(-20000, 0), 0};
  int before[CHAINS], at[CHAINS], after[CHAINS], c, strobe_cycle, first;
  start();
  for (c = 0; c < CHAINS; c++) write_reg(0x1000 + 0x40 * c, 0x5);
  commit_now(1);
  memset(coef, 0, sizeof(coef));
  coef[0] = 0x01000000;
  coef[2] = 0x01000000;
  load_image(0, coef);
  coef[2] = 0;
  coef[7] = 0x00800000;
  load_image(1, coef);
  coef[7] = 0;
  coef[37] = 0x00400000;
  load_image(2, coef);
  strobe_cycle = gd_model_cycle_count();
  step(1);
  run(200);
  send_at(strobe_cycle + 400, samples, before, at, after);
  check(low(at[0]) == 18432, "interpolated gain", low(at[0]), 18432);
  check(low(at[1]) == 1000 && high(at[1]) == -3, "chain 1 first sample", low(at[1]), 1000);
  check(low(after[1]) == 500 && high(after[1]) == -1, "chain 1 memory tap", low(after[1]), 500);
  check(low(at[2]) == -19750 && high(at[2]) == -1, "chain 2 neighbor B", low(at[2]), -19750);
  check(at[3] == samples[3], "chain 3 bypass", at[3], samples[3]);
  check(gd_model_lut_word(0, 0, 0, 8, 0) == (16384 + 2048), "lut level", 0, 0);

  /* a cycle with valid low sends zero and feeds a zero sample to the memory tap */
  run(20);
  first = gd_model_cycle_count();
  inputs[1] = pack(2000, 0);
  input_valid = 0;
  step(0);
  inputs[1] = pack(1000, 0);
  input_valid = 1;
  step(0);
  clear_inputs();
  while (gd_model_cycle_count() < first + 96) step(0);
  step(0);
  check(outputs[1] == 0, "valid low sends zero", low(outputs[1]), 0);
  step(0);
  check(low(outputs[1]) == 1000, "memory tap of a valid-low cycle", low(outputs[1]), 1000);
  step(0);
  check(low(outputs[1]) == 500, "memory tap after it", low(outputs[1]), 500);
  check(gd_model_lut_word(0, 0, 0, 8, 1) == 256, "lut slope", 0, 0);
}

static int status_of(int chain) {
  int mask;
  return gd_model_ch_status(chain, &mask);
}

static void test_bank_roles(void) {
  int status;
  start();
  write_reg(0x1000, 0x5);
  commit_now(1);
  status = status_of(0);
  check(((status >> 12) & 0x3f) == 0x24, "reset roles", (status >> 12) & 0x3f, 0x24);

  write_reg(0x1008, 0x1);
  gd_model_build_ready(0);
  step(1);
  run(200);
  status = status_of(0);
  check(((status >> 12) & 0x3f) == ((2 << 4) | (0 << 2) | 1), "first swap S A L", (status >> 12) & 0x3f, 0x21);
  check((status & 0x700) == 0x100, "first swap valid bits", status & 0x700, 0x100);
  check(((unsigned)status >> 24) == 1, "generation 1", (unsigned)status >> 24, 1);

  command_answered(0, 0x2);
  status = status_of(0);
  check((status & (1 << 18)) != 0, "rollback refused without last-good", status, 1 << 18);
  write_reg(0x1008, 0x8);

  /* a clear written while the rollback waits for its answer clears the refusal six cycles
     after the clear */
  write_reg(0x1008, 0x2);
  write_reg(0x1008, 0x8);
  status = status_of(0);
  check((status & (1 << 18)) == 0, "no refusal before the answer", status, 0);
  run(4);
  status = status_of(0);
  check((status & (1 << 18)) != 0, "refusal shown up to the clear", status, 1 << 18);
  step(0);
  status = status_of(0);
  check((status & (1 << 18)) == 0, "refusal cleared six cycles after the clear", status, 0);

  gd_model_set_judged(0);
  write_reg(0x1008, 0x1);
  gd_model_build_ready(0);
  step(1);
  run(200);
  status = status_of(0);
  check(((status >> 12) & 0x3f) == ((1 << 4) | (2 << 2) | 0), "judged swap S L A", (status >> 12) & 0x3f, 0x18);
  check((status & 0xf00) == 0x500, "judged swap valid bits", status & 0xf00, 0x500);

  write_reg(0x1008, 0x1);
  write_reg(0x1008, 0x2);
  run(2);
  status = status_of(0);
  check((status & 0x20) == 0, "rollback not answered three cycles after its write", status & 0x20,
        0);
  step(0);
  status = status_of(0);
  check((status & 0xe0) == 0x20, "rollback pending, shadow empty", status & 0xe0, 0x20);
  step(1);
  run(200);
  status = status_of(0);
  check(((status >> 12) & 0x3f) == ((0 << 4) | (2 << 2) | 1), "rollback L S A", (status >> 12) & 0x3f, 0x09);
  check((status & 0xf00) == 0x900, "rollback valid bits", status & 0xf00, 0x900);
  check(((unsigned)status >> 24) == 3, "generation 3", (unsigned)status >> 24, 3);
  check(gd_model_counter(0, GD_MODEL_CNT_UPDATES) == 0x10002, "updates", gd_model_counter(0, 3), 0x10002);

  command_answered(0, 0x2);
  status = status_of(0);
  check((status & (1 << 18)) != 0, "second rollback refused", status, 1 << 18);
}

static void test_env_invalidation(void) {
  int status;
  start();
  write_reg(0x1000, 0x5);
  commit_now(1);
  write_reg(0x1008, 0x1);
  gd_model_build_ready(0);
  step(1);
  run(200);
  write_reg(0x1000, 0x1);
  commit_now(2);
  write_reg(0x1004, 0x00020101);
  commit_now(3);
  status = status_of(0);
  check((status & 0x700) == 0, "env change invalidates", status & 0x700, 0);
  check(((unsigned)status >> 24) == 2, "env change generation", (unsigned)status >> 24, 2);

  /* init under way at the invalidation */
  write_reg(0x1008, 0x1);
  write_reg(0x1004, 0x00020301);
  commit_now(4);
  status = status_of(0);
  check((status & 0x2c0) == 0, "started init emptied", status & 0x2c0, 0);
  check(gd_model_build_ready(0) == -1, "no build of the started init", 0, -1);

  /* init queued behind chain 1 at the invalidation */
  write_reg(0x1048, 0x1);
  write_reg(0x1008, 0x1);
  write_reg(0x1004, 0x00020101);
  commit_now(5);
  check(gd_model_build_ready(1) == 0, "chain 1 built", 0, 0);
  check(gd_model_build_ready(0) == 0, "queued init built after the invalidation", 0, 0);
  step(1);
  run(200);
  status = status_of(0);
  check((status & 0x3c0) == 0x100, "queued init swapped in", status & 0x3c0, 0x100);
}

/* An init written on an idle builder in cycle t + d around the strobe in cycle t of a commit
   that changes CH_ENV: the banks are invalidated in t + 2 and take the init's start in
   d + 5, so an init from t - 3 on stays queued and is built, and an earlier one is aborted. */
static void init_start_trial(int offset, int env, int gen) {
  int strobe, status, mask;
  write_reg(0x1004, env);
  write_reg(0x008, gen);
  run(3);
  strobe = gd_model_cycle_count() + 10;
  scheduled_strobe = strobe;
  while (gd_model_cycle_count() < strobe + offset) step(0);
  write_reg(0x1008, 0x1);
  run(200);
  status = gd_model_ch_status(0, &mask);
  if (offset <= -4) {
    check((status & 0xc0) == 0 && (mask & 0xc0) == 0xc0, "init aborted by the invalidation",
          status & 0xc0, 0);
    check(gd_model_build_ready(0) == -1, "no build of the aborted init", 0, -1);
  } else {
    check(gd_model_build_ready(0) == 0, "init built after the invalidation", 0, 0);
    step(1);
    run(200);
  }
}

static void test_init_start(void) {
  start();
  write_reg(0x1000, 0x1);
  commit_now(1);
  init_start_trial(-6, 0x00020101, 2);
  init_start_trial(-4, 0x00020301, 3);
  init_start_trial(-3, 0x00020101, 4);
  init_start_trial(0, 0x00020301, 5);
  init_start_trial(2, 0x00020101, 6);
}

/* clip limit 0 mutes chain 1 at a strobe; chain 0 takes chain 1 as its neighbor A */
static void test_guard(void) {
  int coef[40];
  int c, status, mask;
  start();
  for (c = 0; c < CHAINS; c++) write_reg(0x1000 + 0x40 * c, c == 1 ? 0x3 : 0x5);
  write_reg(0x01c, 0x1000);
  commit_now(1);
  memset(coef, 0, sizeof(coef));
  coef[34] = 0x01000000;
  load_image(0, coef);
  step(1);
  run(200);
  write_reg(0x04c, 0);
  for (c = 0; c < CHAINS; c++) inputs[c] = pack(8000, 0);
  run(300);
  step(1);
  check(low(outputs[1]) == 4088, "clipped output in the strobe cycle", low(outputs[1]), 4088);
  check(low(outputs[0]) == 4088, "neighbor term in the strobe cycle", low(outputs[0]), 4088);
  run(3);
  check(!gd_model_muted(1), "no mute before the fourth cycle", gd_model_muted(1), 0);
  step(0);
  check(gd_model_muted(1), "mute raised four cycles after the strobe", gd_model_muted(1), 1);
  check(low(outputs[1]) == 4088, "output sent in the cycle of the mute", low(outputs[1]), 4088);
  step(0);
  check(outputs[1] == 0, "output muted from the cycle after the mute", low(outputs[1]), 0);
  check(low(outputs[0]) == 4088, "neighbor feed still live", low(outputs[0]), 4088);
  run(7);
  check(low(outputs[0]) == 4088, "neighbor feed live eight cycles after the mute", low(outputs[0]),
        4088);
  step(0);
  check(outputs[0] == 0, "neighbor feed muted eight samples after the output", low(outputs[0]), 0);
  check(low(outputs[2]) == 8000, "chain 2 not muted", low(outputs[2]), 8000);
  check(gd_model_muted(1) && !gd_model_muted(0) && !gd_model_muted(2), "muted chains",
        gd_model_muted(1), 1);
  check(gd_model_guard_count(1, GD_MODEL_SLOT_CLIP) == 300 - 96 + 1, "slot clip count",
        gd_model_guard_count(1, GD_MODEL_SLOT_CLIP), 205);
  run(20);
  status = gd_model_ch_status(1, &mask);
  check((status & mask & 0x2) != 0, "CH_STATUS.MUTED", status, 2);

  /* limits back, clear the fault: dropped two cycles after the write, output back in the
     cycle after that */
  write_reg(0x04c, 0xffff);
  write_reg(0x1048, 0x8);
  check(gd_model_muted(1), "still muted in the cycle after CLEAR_FAULT", gd_model_muted(1), 1);
  step(0);
  check(!gd_model_muted(1), "unmuted two cycles after CLEAR_FAULT", gd_model_muted(1), 0);
  check(outputs[1] == 0, "output muted in the cycle of the unmute", low(outputs[1]), 0);
  step(0);
  check(low(outputs[1]) == 4088 && outputs[0] == 0, "output back ahead of the neighbor feed",
        low(outputs[1]), 4088);
  run(7);
  check(outputs[0] == 0, "neighbor feed muted for seven samples more", low(outputs[0]), 0);
  step(0);
  check(low(outputs[0]) == 4088, "neighbor feed back eight samples after the output",
        low(outputs[0]), 4088);
}

/* a mute on probation requests a rollback and holds the mute until it takes effect */
static void test_guard_probation(void) {
  int coef[40];
  int c, status, mask;
  start();
  for (c = 0; c < CHAINS; c++) write_reg(0x1000 + 0x40 * c, 0x7);
  write_reg(0x01c, 0x1000);
  commit_now(1);
  write_reg(0x1008, 0x1);
  gd_model_build_ready(0);
  step(1);
  run(200);
  gd_model_set_judged(0);
  memset(coef, 0, sizeof(coef));
  coef[0] = 0x01000000;
  load_image(0, coef);
  step(1);
  run(200);
  status = gd_model_ch_status(0, &mask);
  check((status & 0x8) != 0, "probation after a judged swap", status, 8);
  check(((unsigned)status >> 24) == 2, "generation 2", (unsigned)status >> 24, 2);

  write_reg(0x04c, 0);
  for (c = 0; c < CHAINS; c++) inputs[c] = pack(8000, 0);
  run(300);
  step(1);
  run(5);
  status = gd_model_ch_status(0, &mask);
  check((status & 0x22) == 0x2, "muted, rollback not yet answered", status & 0x22, 0x2);
  step(0);
  status = gd_model_ch_status(0, &mask);
  check((status & 0x22) == 0x22, "muted with the rollback pending", status & 0x22, 0x22);
  write_reg(0x04c, 0xffff);
  write_reg(0x1008, 0x8);
  check(gd_model_muted(0), "CLEAR_FAULT before the rollback keeps the mute", 0, 1);
  run(200);
  status = gd_model_ch_status(0, &mask);
  check(((unsigned)status >> 24) == 3 && (status & 0x828) == 0x800, "rolled back, judged", status, 0);
  write_reg(0x1008, 0x8);
  step(0);
  check(!gd_model_muted(0), "CLEAR_FAULT after the rollback unmutes", 1, 0);

  /* a held-back software rollback settled as stale */
  gd_model_defer_rollback(1, 1);
  write_reg(0x1048, 0x2);
  check(gd_model_rollback_deferred(1), "rollback held back", 0, 1);
  check(gd_model_resolve_rollback(1, GD_MODEL_RB_STALE) == 0, "stale outcome", 0, 0);
  status = gd_model_ch_status(1, &mask);
  check((status & 0x80020) == 0x80000, "CH_STATUS.STALE without a pending rollback", status, 0x80000);
  write_reg(0x1048, 0x8);
  status = gd_model_ch_status(1, &mask);
  check((status & 0x80000) == 0, "STALE cleared by CLEAR_FAULT", status, 0);
  gd_model_defer_rollback(1, 0);
}

/* judged identity on chain 0, then an identity image swapped in on probation with last-good
   valid */
static void probation_setup(void) {
  int coef[40];
  int c;
  start();
  for (c = 0; c < CHAINS; c++) write_reg(0x1000 + 0x40 * c, 0x7);
  write_reg(0x01c, 0x1000);
  commit_now(1);
  write_reg(0x1008, 0x1);
  gd_model_build_ready(0);
  step(1);
  run(200);
  gd_model_set_judged(0);
  memset(coef, 0, sizeof(coef));
  coef[0] = 0x01000000;
  load_image(0, coef);
  step(1);
  run(200);
}

/* a mute on probation whose rollback is refused behind a software rollback ends probation, the
   next strobe over the limit asks for no rollback, and CLEAR_FAULT waits for the boundary */
static void test_mute_refused(void) {
  int c, status, mask;
  probation_setup();
  command_answered(0, 0x2);
  status = gd_model_ch_status(0, &mask);
  check((status & 0x28) == 0x28, "software rollback pending on probation", status & 0x28, 0x28);

  write_reg(0x04c, 0);
  for (c = 0; c < CHAINS; c++) inputs[c] = pack(8000, 0);
  run(300);
  step(1);
  run(2);
  status = gd_model_ch_status(0, &mask);
  check((status & 0x40028) == 0x28, "no request before the check cycle", status & 0x40028, 0x28);
  step(0);
  status = gd_model_ch_status(0, &mask);
  check((status & 0x40028) == 0x20, "probation ended at the check", status & 0x40028, 0x20);
  run(3);
  status = gd_model_ch_status(0, &mask);
  check((mask & 0x40000) == 0, "RB_REFUSED not compared in the answer cycle", mask & 0x40000, 0);
  step(0);
  status = gd_model_ch_status(0, &mask);
  check((status & 0x40028) == 0x40020, "mute's rollback refused, probation ended",
        status & 0x40028, 0x40020);
  check((mask & 0x8) == 0, "probation settling after the request", mask & 0x8, 0);
  run(1);
  check(gd_model_muted(0), "muted", 0, 1);
  write_reg(0x1008, 0x8);
  step(0);
  status = gd_model_ch_status(0, &mask);
  check((status & 0x40000) != 0, "RB_REFUSED kept by the clear", status & 0x40000, 0x40000);
  check(gd_model_muted(0), "clear ignored before the boundary", 0, 1);

  /* a second strobe over the limit before the boundary of the first */
  run(4);
  step(1);
  run(20);
  status = gd_model_ch_status(0, &mask);
  check((status & 0x40028) == 0x40020, "no second request", status & 0x40028, 0x40020);
  check((mask & 0x8) != 0, "probation compared again", mask & 0x8, 8);
  write_reg(0x1008, 0x8);
  check(gd_model_muted(0), "second clear ignored", 0, 1);
  run(200);
  check(gd_model_counter(0, GD_MODEL_CNT_UPDATES) == 0x10002, "one rollback",
        gd_model_counter(0, GD_MODEL_CNT_UPDATES), 0x10002);

  /* served once the software rollback has taken effect */
  write_reg(0x1008, 0x8);
  step(0);
  status = gd_model_ch_status(0, &mask);
  check((status & 0x40000) == 0, "RB_REFUSED cleared after the boundary", status & 0x40000, 0);
  check(!gd_model_muted(0), "unmuted after the boundary", 1, 0);
}

/* a mute whose check falls in the boundary read of a swap requests the rollback of the set
   just swapped in, though the chain was not on probation at the strobe */
static void test_mute_at_swap(void) {
  int coef[40];
  int c, status, mask, swap_strobe;
  start();
  for (c = 0; c < CHAINS; c++) write_reg(0x1000 + 0x40 * c, 0x7);
  write_reg(0x01c, 0x1000);
  commit_now(1);
  write_reg(0x1008, 0x1);
  gd_model_build_ready(0);
  step(1);
  run(200);
  gd_model_set_judged(0);
  memset(coef, 0, sizeof(coef));
  coef[0] = 0x01000000;
  load_image(0, coef);
  for (c = 0; c < CHAINS; c++) inputs[c] = pack(8000, 0);
  swap_strobe = gd_model_cycle_count();
  step(1);
  write_reg(0x04c, 0);

  /* the swap shows from swap_strobe + 122, and a strobe in cycle t is checked in t + 3 */
  while (gd_model_cycle_count() < swap_strobe + 119) step(0);
  status = gd_model_ch_status(0, &mask);
  check((status & 0x8) == 0 && ((unsigned)status >> 24) == 1, "not on probation before the swap",
        status, 0x01000000);
  step(1);
  run(3);
  status = gd_model_ch_status(0, &mask);
  check((status & 0x28) == 0 && ((unsigned)status >> 24) == 2,
        "swapped in the check cycle, probation ended, no answer yet", status, 0x02000000);
  run(3);
  status = gd_model_ch_status(0, &mask);
  check((status & 0x40428) == 0x420 && ((unsigned)status >> 24) == 2,
        "swapped, rollback accepted with the new generation", status, 0x02000420);
  run(200);
  status = gd_model_ch_status(0, &mask);
  check(((unsigned)status >> 24) == 3 && (status & 0x40d28) == 0x900, "swapped set rolled back",
        status, 0x03000900);
  check(gd_model_counter(0, GD_MODEL_CNT_UPDATES) == 0x10002, "two swaps and a rollback",
        gd_model_counter(0, GD_MODEL_CNT_UPDATES), 0x10002);
}

/* a chain on probation with a new set ready, and a strobe over the limit d cycles after the
   strobe that swaps it in: up to 115 the rollback is answered before the boundary read and
   replaces the swap, from 116 to 118 the swap changes the generation before the answer */
static void swap_trial(int distance) {
  int coef[40];
  int c, k, status, mask, swap_strobe;
  probation_setup();
  memset(coef, 0, sizeof(coef));
  coef[0] = 0x00c00000;
  load_image(0, coef);
  for (c = 0; c < CHAINS; c++) inputs[c] = pack(8000, 0);
  swap_strobe = gd_model_cycle_count();
  step(1);
  write_reg(0x04c, 0);
  while (gd_model_cycle_count() < swap_strobe + distance) step(0);
  step(1);
  for (k = 0; k < 200; k++) step(0);
  status = gd_model_ch_status(0, &mask);
  if (distance <= 115) {
    check(((unsigned)status >> 24) == 3 && (status & 0xc0d28) == 0x900,
          "rollback answered ahead of the swap", status, 0x03000900);
    check(gd_model_counter(0, GD_MODEL_CNT_UPDATES) == 0x10002, "rollback instead of the swap",
          gd_model_counter(0, GD_MODEL_CNT_UPDATES), 0x10002);
  } else {
    check(((unsigned)status >> 24) == 3 && (status & 0xc0028) == 0x80008,
          "stale request, swapped set on probation", status, 0x03080008);
    check(gd_model_counter(0, GD_MODEL_CNT_UPDATES) == 3, "swap without a rollback",
          gd_model_counter(0, GD_MODEL_CNT_UPDATES), 3);
  }
}

static void test_swap_trials(void) {
  int distance;
  for (distance = 114; distance <= 118; distance++) swap_trial(distance);
}

/* CLEAR_FAULT at every offset from -4 to +6 of a strobe over the limit on probation: served up
   to one cycle after the strobe, ignored from two cycles after it */
static void clear_trial(int premuted, int offset) {
  int coef[40];
  int c, status, mask, strobe_cycle, unmuted_between = 0;
  start();
  for (c = 0; c < CHAINS; c++) write_reg(0x1000 + 0x40 * c, 0x7);
  write_reg(0x01c, 0x1000);
  commit_now(1);
  write_reg(0x1008, 0x1);
  gd_model_build_ready(0);
  step(1);
  run(200);
  gd_model_set_judged(0);
  memset(coef, 0, sizeof(coef));
  coef[0] = 0x01000000;
  load_image(0, coef);
  for (c = 0; c < CHAINS; c++) inputs[c] = pack(8000, 0);
  if (premuted) write_reg(0x04c, 0);
  run(300);
  step(1);
  run(200);
  gd_model_renewed(0);
  status = gd_model_ch_status(0, &mask);
  check((status & 0xa) == (premuted ? 0xa : 0x8), "on probation before the trial", status & 0xa,
        premuted ? 0xa : 0x8);

  write_reg(0x04c, 0);
  run(300);
  strobe_cycle = gd_model_cycle_count() + 10;
  scheduled_strobe = strobe_cycle;
  while (gd_model_cycle_count() < strobe_cycle + 20) {
    if (gd_model_cycle_count() == strobe_cycle + 4 && !gd_model_muted(0)) unmuted_between = 1;
    if (gd_model_cycle_count() == strobe_cycle + offset) step_full(0, 0, 1, 1, 0x1008, 0x8, 0xf);
    else step(0);
  }
  scheduled_strobe = -1;
  status = gd_model_ch_status(0, &mask);
  if (offset <= 1) {
    check((status & 0x80002a) == 0x22, "clear served before the check", status & 0x80002a, 0x22);
    check(unmuted_between, "unmuted before the strobe's own mute", unmuted_between, 1);
  } else {
    check((status & 0x80002a) == 0x800022, "clear ignored after the request", status & 0x80002a,
          0x800022);
    check(unmuted_between == !premuted, "mute kept", unmuted_between, !premuted);
  }
  write_reg(0x04c, 0xffff);
  run(200);
  status = gd_model_ch_status(0, &mask);
  check(((unsigned)status >> 24) == 3 && (status & 0xd22) == 0x902, "rolled back, still muted",
        status, 0x03000902);
}

static void test_clear_at_strobe(void) {
  int premuted, offset;
  for (premuted = 0; premuted < 2; premuted++)
    for (offset = -4; offset <= 6; offset++) clear_trial(premuted, offset);
}

/* chain 1 clips at every strobe and is never on probation, so the clip limit alone decides */
static void guard_rules_start(void) {
  int c;
  start();
  gd_model_guard_checks(GD_MODEL_GUARD_FAULTS);
  for (c = 0; c < CHAINS; c++) write_reg(0x1000 + 0x40 * c, c == 1 ? 0x3 : 0x5);
  write_reg(0x01c, 0x1000);
  commit_now(1);
  for (c = 0; c < CHAINS; c++) inputs[c] = pack(8000, 0);
  run(300);
}

static int irq_fault_at(int setup_cycle) {
  int mask, value;
  while (gd_model_cycle_count() < setup_cycle + 1) step(0);
  value = read_reg(0x070, &mask);
  check((mask & 1) != 0, "IRQ_STATUS.FAULT checked", mask, 1);
  return value & 1;
}

/* a strobe in cycle t with a CH_CMD or limit write completing in cycle t + offset */
static int strobe_with_write(int offset, int addr, int data) {
  int t = gd_model_cycle_count() + 8;
  while (gd_model_cycle_count() < t + 12) {
    int now = gd_model_cycle_count();
    if (now == t + offset) step_full(0, now == t, 1, 1, addr, data, 0xf);
    else step(now == t);
  }
  return t;
}

static void guard_rules_restore(void) {
  write_reg(0x04c, 0xffff);
  run(300);
  if (gd_model_muted(1)) write_reg(0x1048, 0x8);
  write_reg(0x070, 0x1);
  run(20);
}

/* a clip limit written up to t + 1 decides the strobe in cycle t */
static void test_guard_limit_write(void) {
  int offset, t;
  char what[80];
  guard_rules_start();
  for (offset = 0; offset <= 2; offset++) {
    write_reg(0x04c, 0xffff);
    run(300);
    t = strobe_with_write(offset, 0x04c, 0);
    sprintf(what, "clip limit 0 written in t + %d", offset);
    check(gd_model_muted(1) == (offset <= 1), what, gd_model_muted(1), offset <= 1);
    run(300);
    t = gd_model_cycle_count();
    step(1);
    run(10);
    sprintf(what, "next strobe after a limit written in t + %d", offset);
    check(gd_model_muted(1), what, gd_model_muted(1), 1);
    guard_rules_restore();

    write_reg(0x04c, 0);
    run(300);
    t = strobe_with_write(offset, 0x04c, 0xffff);
    sprintf(what, "clip limit 0xffff written in t + %d", offset);
    check(gd_model_muted(1) == (offset == 2), what, gd_model_muted(1), offset == 2);
    guard_rules_restore();
  }
  (void)t;
}

/* IRQ_STATUS.FAULT set in t + 6 by a strobe that mutes, and not by one that finds the chain
   muted already after a W1C */
static void test_guard_fault_irq(void) {
  int t, value;
  guard_rules_start();
  write_reg(0x04c, 0);
  run(300);
  t = gd_model_cycle_count();
  step(1);
  run(2);
  check(!gd_model_muted(1), "not muted before t + 4", gd_model_muted(1), 0);
  value = irq_fault_at(t + 5);
  check(value == 0, "FAULT read set up in t + 5", value, 0);
  check(gd_model_muted(1), "muted in t + 4", gd_model_muted(1), 1);
  value = irq_fault_at(t + 6);
  check(value == 1, "FAULT read set up in t + 6", value, 1);

  write_reg(0x070, 0x1);
  run(300);
  t = gd_model_cycle_count();
  step(1);
  value = irq_fault_at(t + 20);
  check(value == 0, "no FAULT from a strobe over the limit of a muted chain", value, 0);
  check(gd_model_muted(1), "still muted", gd_model_muted(1), 1);
  guard_rules_restore();
}

/* CH_CMD.CLEAR_FAULT in cycle w near a strobe over the limit of a muted chain off probation */
static void test_guard_clear_near_strobe(void) {
  int offset, t, value, first;
  char what[80];
  guard_rules_start();
  write_reg(0x04c, 0);
  run(300);
  step(1);
  run(300);
  for (offset = -2; offset <= 4; offset++) {
    check(gd_model_muted(1), "muted ahead of the trial", gd_model_muted(1), 1);
    write_reg(0x070, 0x1);
    run(300);
    t = gd_model_cycle_count() + 8;
    first = 1;
    while (gd_model_cycle_count() < t + 5) {
      int now = gd_model_cycle_count();
      if (now == t + offset) step_full(0, now == t, 1, 1, 0x1048, 0x8, 0xf);
      else step(now == t);
      if (now >= t + offset + 2 && now < t + 4 && gd_model_muted(1)) first = 0;
    }
    sprintf(what, "w = t %+d, unmuted from w + 2 to the mute", offset);
    check(first, what, 0, 1);
    sprintf(what, "w = t %+d, muted in t + 4", offset);
    check(gd_model_muted(1) == (offset != 2), what, gd_model_muted(1), offset != 2);
    while (gd_model_cycle_count() < t + 8) step(0);
    sprintf(what, "w = t %+d, muted in t + 7", offset);
    check(gd_model_muted(1) == (offset <= 1), what, gd_model_muted(1), offset <= 1);
    value = irq_fault_at(t + 6);
    sprintf(what, "w = t %+d, IRQ_STATUS.FAULT", offset);
    check(value == (offset <= 1), what, value, offset <= 1);
    run(300);
    if (!gd_model_muted(1)) {
      step(1);
      run(300);
    }
  }
}

/* CH_ERR codes worked by hand */
static void test_error_code(void) {
  check(gd_model_error_code(0, 5, 1, 0) == 0xffff, "Sxx zero", gd_model_error_code(0, 5, 1, 0),
        0xffff);
  check(gd_model_error_code(5, 0, 1, 0) == 0xffff, "Syy zero", gd_model_error_code(5, 0, 1, 0),
        0xffff);
  check(gd_model_error_code(5, 5, 0, 0) == 0xffff, "Syx zero", gd_model_error_code(5, 5, 0, 0),
        0xffff);
  check(gd_model_error_code(25, 25, 25, 0) == 0, "exact copy", gd_model_error_code(25, 25, 25, 0),
        0);
  check(gd_model_error_code(25, 25, 0, -25) == 0, "exact copy turned",
        gd_model_error_code(25, 25, 0, -25), 0);

  /* E = 1/2: e = -1, n = 2^11 */
  check(gd_model_error_code(2, 1, 1, 0) == 0xf800, "E one half", gd_model_error_code(2, 1, 1, 0),
        0xf800);

  /* E = 1/3: r = 11184810, q below 2^47, n = 2730 rounded up by bit 34 */
  check(gd_model_error_code(3, 1, 1, 1) == 0xf2ab, "E one third", gd_model_error_code(3, 1, 1, 1),
        0xf2ab);

  /* E = 2^-40 is below the range, 447 * 2^-40 is in the lowest exponent (n = 3576) and
     3342 * 2^-40 in the fourth (n = 3342) */
  check(gd_model_error_code((1LL << 40) + 1, 1, 1LL << 20, 0) == 0x0000, "below the range",
        gd_model_error_code((1LL << 40) + 1, 1, 1LL << 20, 0), 0);
  check(gd_model_error_code(1LL << 20, 1LL << 20, 1048575, 1448) == 0x05f8, "lowest exponent",
        gd_model_error_code(1LL << 20, 1LL << 20, 1048575, 1448), 0x05f8);
  check(gd_model_error_code(1LL << 20, 1LL << 20, 1048575, 1447) == 0x1d0e, "exponent 3",
        gd_model_error_code(1LL << 20, 1LL << 20, 1048575, 1447), 0x1d0e);

  /* n rounded up to 2^12 moves to the next exponent: E = 2^-19 - 2^-40 and 2^-15 - 2^-32 */
  check(gd_model_error_code(1LL << 20, 1LL << 20, 1048575, 0) == 0x6800, "carry at 2^-19",
        gd_model_error_code(1LL << 20, 1LL << 20, 1048575, 0), 0x6800);
  check(gd_model_error_code(1LL << 32, 1, 65535, 0) == 0x8800, "carry at 2^-15",
        gd_model_error_code(1LL << 32, 1, 65535, 0), 0x8800);

  /* E = 1 - 2^-16 rounds up to 1, beyond the range */
  check(gd_model_error_code(1LL << 32, 1, 256, 0) == 0xffff, "E rounded to 1",
        gd_model_error_code(1LL << 32, 1, 256, 0), 0xffff);
}

/* verdict on codes: value(new) * 64 against value(max(stored, FLOOR code)) * MARGIN */
static void test_guard_floor(void) {
  start();
  check(!gd_model_verdict_fails(0, 0x0400), "stored 0 passes 1.5 times its value", 0, 0);
  check(gd_model_verdict_fails(0, 0x0401), "stored 0 fails one step above 1.5", 0, 1);
  check(gd_model_verdict_fails(0x3000, 0x3401) && !gd_model_verdict_fails(0x3000, 0x3400),
        "margin 1.5 at another exponent", 0, 0);
  check(!gd_model_verdict_fails(0x3000, 0x2fff) && !gd_model_verdict_fails(0x3000, 0x0000),
        "lower E passes", 0, 0);
  check(!gd_model_verdict_fails(0x2400, 0x2900) && gd_model_verdict_fails(0x2400, 0x2901),
        "across an exponent step", 0, 0);
  write_reg(0x040, 0x0560);
  check(!gd_model_verdict_fails(0, 0x2c00) && gd_model_verdict_fails(0, 0x2c01),
        "FLOOR 5 raises a stored 0", 0, 0);
  check(!gd_model_verdict_fails(0x3000, 0x3400) && gd_model_verdict_fails(0x3000, 0x3401),
        "stored above FLOOR", 0, 0);
  write_reg(0x040, 0x0000);
  check(gd_model_verdict_fails(0, 0) && gd_model_verdict_fails(0xffff, 0),
        "MARGIN 0 fails every E", 0, 1);
  write_reg(0x040, 0x0040);
  check(!gd_model_verdict_fails(0x1234, 0x1234) && gd_model_verdict_fails(0x1234, 0x1235),
        "MARGIN 1.0", 0, 0);
  write_reg(0x040, 0xffff);
  check(!gd_model_verdict_fails(0, 0xffff), "largest FLOOR and MARGIN", 0, 0);
  write_reg(0x040, 0x1f7f);
  check(gd_model_verdict_fails(0, 0xffff) && !gd_model_verdict_fails(0, 0xfbfb),
        "largest FLOOR, MARGIN 0x7f", 0, 0);
}

/* an init or image requested while a rollback of the chain is pending is dropped */
static void test_build_behind_rollback(void) {
  int coef[40];
  int status, mask;
  probation_setup();
  command_answered(0, 0x2);
  write_reg(0x1008, 0x1);
  status = gd_model_ch_status(0, &mask);
  check((status & 0x8e0) == 0x20 && (mask & 0x8) != 0, "init dropped, shadow empty", status, 0x20);
  check(gd_model_build_ready(0) == -1, "no build of the dropped init", 0, -1);
  memset(coef, 0, sizeof(coef));
  coef[0] = 0x00800000;
  for (mask = 0; mask < 40; mask++) gd_model_coef(mask, coef[mask], 0);
  check(gd_model_image(0) == -1, "image dropped", 0, -1);
  status = gd_model_ch_status(0, &mask);
  check((status & 0xe0) == 0x20, "shadow still empty", status & 0xe0, 0x20);
  step(1);
  run(200);
  status = gd_model_ch_status(0, &mask);
  check((status & 0x9e0) == 0x900 && ((unsigned)status >> 24) == 3, "rolled back, shadow empty",
        status, 0x03000900);
  check(gd_model_image(0) == 0, "image after the rollback", 0, 0);
  check(gd_model_build_ready(0) == 0, "built after the rollback", 0, 0);
}

/* the same requests queued behind a build of chain 1, decided when their turn comes */
static void test_build_queued_behind_rollback(void) {
  int coef[40];
  int k, status, mask;

  /* the turn comes after the boundary: built */
  probation_setup();
  write_reg(0x1048, 0x1);
  command_answered(0, 0x2);
  write_reg(0x1008, 0x1);
  status = gd_model_ch_status(0, &mask);
  check((status & 0xe0) == 0x20 && (mask & 0xc0) == 0xc0, "init waits, shadow empty", status, 0x20);
  step(1);
  run(200);
  status = gd_model_ch_status(0, &mask);
  check((status & 0x920) == 0x900 && (mask & 0xc0) == 0, "rolled back, init building", status, 0x900);
  check(gd_model_build_ready(1) == 0, "chain 1 built", 0, 0);
  check(gd_model_build_ready(0) == 0, "init built after the boundary", 0, 0);
  step(1);
  run(200);
  check(gd_model_counter(0, GD_MODEL_CNT_UPDATES) == 0x10003, "two swaps, a rollback, a swap",
        gd_model_counter(0, GD_MODEL_CNT_UPDATES), 0x10003);

  /* the turn comes while the rollback is pending: dropped */
  probation_setup();
  write_reg(0x1048, 0x1);
  command_answered(0, 0x2);
  memset(coef, 0, sizeof(coef));
  coef[0] = 0x00800000;
  for (k = 0; k < 40; k++) gd_model_coef(k, coef[k], 0);
  check(gd_model_image(0) == 1, "image waits", gd_model_image(0), 1);
  check(gd_model_build_ready(1) == 0, "chain 1 built first", 0, 0);
  step(1);
  run(200);
  status = gd_model_ch_status(0, &mask);
  check((status & 0x9e0) == 0x900 && (mask & 0xc0) == 0xc0, "rolled back, image dropped", status,
        0x900);
  check(gd_model_build_ready(0) == -1, "no build of the dropped image", 0, -1);

  /* INIT and ROLLBACK in one write behind chain 1: the init is not aborted and builds later */
  probation_setup();
  write_reg(0x1048, 0x1);
  command_answered(0, 0x3);
  status = gd_model_ch_status(0, &mask);
  check((status & 0xe0) == 0x20, "init queued, rollback pending", status & 0xe0, 0x20);
  step(1);
  run(200);
  check(gd_model_build_ready(1) == 0, "chain 1 built", 0, 0);
  check(gd_model_build_ready(0) == 0, "queued init built after the boundary", 0, 0);
}

/* a rollback handed over from the observation loop ends probation and takes effect at the
   next boundary; renewal and fault flags stay until CLEAR_FAULT */
static void test_loop_rollback(void) {
  int coef[40];
  int c, status, mask;
  start();
  for (c = 0; c < CHAINS; c++) write_reg(0x1000 + 0x40 * c, 0x5);
  commit_now(1);
  write_reg(0x1008, 0x1);
  gd_model_build_ready(0);
  step(1);
  run(200);
  gd_model_set_judged(0);
  memset(coef, 0, sizeof(coef));
  coef[0] = 0x01000000;
  load_image(0, coef);
  step(1);
  run(200);
  check(gd_model_guard_rollback(0) == 1, "loop rollback accepted", 0, 1);
  status = gd_model_ch_status(0, &mask);
  check((status & 0x28) == 0x20, "pending, probation ended", status & 0x28, 0x20);
  check(gd_model_guard_rollback(0) == 0, "second loop rollback refused", 1, 0);
  write_reg(0x070, 0x1ff);
  gd_model_guard_checks(GD_MODEL_GUARD_FAULTS);
  gd_model_renewed(0);
  gd_model_faulted(0);
  status = gd_model_ch_status(0, &mask);
  check((status & 0x840004) == 0x840004, "renewed, faulted and refused", status & 0x840004, 0x840004);
  run(3);
  status = read_reg(0x080, &mask);
  check((status & mask) == 1 && mask == -1, "FAULT_LO of a faulted chain that is not muted",
        status & mask, 1);
  status = read_reg(0x070, &mask);
  check((status & mask & 1) == 1 && (mask & 1), "IRQ_STATUS.FAULT at an overrange fault",
        status & mask, 1);
  step(1);
  run(200);
  status = gd_model_ch_status(0, &mask);
  check(((unsigned)status >> 24) == 3 && (status & 0x920) == 0x900, "rolled back, judged", status, 0);
  write_reg(0x1008, 0x8);
  status = gd_model_ch_status(0, &mask);
  check((status & 0x840004) == 0, "flags cleared by CLEAR_FAULT", status & 0x840004, 0);
  read_reg(0x080, &mask);
  check(mask == 0, "FAULT_LO not compared right after CLEAR_FAULT", mask, 0);
  run(3);
  status = read_reg(0x080, &mask);
  check(status == 0 && mask == -1, "FAULT_LO clear after CLEAR_FAULT", status, 0);
  gd_model_guard_checks(0);
}

static void reading(int chain, int value) {
  gd_model_temp_input(1, chain, value);
  step(0);
  gd_model_temp_input(0, 0, 0);
  run(3);
}

static void table_point(int chain, int point, int coef_i, int coef_q) {
  int k;
  for (k = 0; k < 40; k++) gd_model_coef(k, 0, 0);
  gd_model_coef(0, coef_i, coef_q);
  gd_model_table_load(chain, point);
}

static int set_i(int chain, int temp) {
  int coef_i = 0x5a5a5a5a, coef_q;
  if (!gd_model_table_set(chain, temp, 0, &coef_i, &coef_q)) return 0x5a5a5a5a;
  return coef_i;
}

static int set_q(int chain, int temp) {
  int coef_i, coef_q = 0x5a5a5a5a;
  gd_model_table_set(chain, temp, 0, &coef_i, &coef_q);
  return coef_q;
}

static int temp_field(int chain, int shift) {
  int mask;
  return (gd_model_ch_temp(chain, &mask) >> shift) & 0xfff;
}

/* c(T) worked by hand at the edges of the grid and between points */
static void test_temp_interpolation(void) {
  start();
  check(temp_field(0, 0) == 0x800, "no temperature after reset", temp_field(0, 0), 0x800);
  check(set_i(0, 0) == 0x5a5a5a5a, "no valid point", set_i(0, 0), 0x5a5a5a5a);

  write_reg(0x050, 0x00040000);
  commit_now(1);
  table_point(0, 0, 0x01000000, -0x00400000);
  table_point(0, 1, 0x02000000, 0x00400000);
  check(set_i(0, 8) == 0x01800000, "midpoint I", set_i(0, 8), 0x01800000);
  check(set_q(0, 8) == 0, "midpoint Q", set_q(0, 8), 0);
  check(set_i(0, 1) == 17825792, "one above the low point", set_i(0, 1), 17825792);
  check(set_i(0, 15) == 0x01f00000, "one below the high point", set_i(0, 15), 0x01f00000);
  check(set_i(0, 0) == 0x01000000, "on point 0", set_i(0, 0), 0x01000000);
  check(set_i(0, 16) == 0x02000000, "on point 1", set_i(0, 16), 0x02000000);
  check(set_i(0, -1) == 0x01000000, "below every valid point", set_i(0, -1), 0x01000000);
  check(set_i(0, 17) == 0x02000000, "above every valid point", set_i(0, 17), 0x02000000);

  /* invalid points between two valid ones, full-range difference */
  table_point(1, 0, (int)0x80000000u, 0);
  table_point(1, 3, 0x7fffffff, 0);
  check(set_i(1, 1) == -2058027008, "n 3, d 1", set_i(1, 1), -2058027008);
  check(set_i(1, 16) == -715849728, "n 3 on an invalid point", set_i(1, 16), -715849728);
  check(set_i(1, 47) == 2057895935, "n 3, last distance", set_i(1, 47), 2057895935);

  /* top of the grid: T_1 = 2256 lies beyond the 12-bit temperature and does not wrap */
  write_reg(0x050, 0x000807d0);
  commit_now(2);
  check(set_i(0, 8) == 0x5a5a5a5a, "grid change clears the points", set_i(0, 8), 0x5a5a5a5a);
  table_point(2, 0, 0x100, 0);
  table_point(2, 1, 0x10100, 0);
  check(set_i(2, 2047) == 12288, "top edge", set_i(2, 2047), 12288);

  /* bottom of the grid, a negative difference rounded toward minus infinity */
  write_reg(0x050, 0x00000800);
  commit_now(3);
  table_point(3, 5, 100, 0);
  table_point(3, 7, -101, 0);
  check(set_i(3, -2042) == 0, "bottom edge, n 2", set_i(3, -2042), 0);
  check(set_i(3, -2048) == 100, "bottom edge, below point 5", set_i(3, -2048), 100);
  check(set_i(3, -2041) == -101, "bottom edge, on point 7", set_i(3, -2041), -101);
}

/* readings, a delta step that saturates, a bound failure and its hold */
static void test_temp_steps(void) {
  int coef[40], mask, tstat, result;
  start();
  reading(4, 100);
  reading(0, 0x800);
  check(temp_field(0, 0) == 0x800, "chain 4 and 0x800 ignored", temp_field(0, 0), 0x800);
  gd_model_temp_input(1, 0, 50);
  step_full(1, 0, 0, 0, 0, 0, 0);
  gd_model_temp_input(0, 0, 0);
  run(20);
  check(temp_field(0, 0) == 0x800, "reading in reset ignored", temp_field(0, 0), 0x800);

  write_reg(0x050, 0x00040000);
  write_reg(0x038, 0x7fffffff);
  write_reg(0x1000, 0x5);
  commit_now(1);
  table_point(0, 0, 0x01000000, 0);
  table_point(0, 1, 0x01100000, 0);
  reading(0, 4);
  memset(coef, 0, sizeof(coef));
  coef[0] = 0x7ffd0000;
  load_image(0, coef);
  step(1);
  run(200);
  check(temp_field(0, 12) == 4, "image carries T", temp_field(0, 12), 4);

  write_reg(0x1000, 0x15);
  commit_now(2);
  reading(0, 12);
  check(gd_model_step_due(0) == 0, "inside the hysteresis", gd_model_step_due(0), 0);
  reading(0, 20);
  run(20);
  check(gd_model_step_due(0) == 1, "due at the hysteresis", gd_model_step_due(0), 1);
  result = gd_model_step_start(0);
  check(result == 1, "step builds", result, 1);
  gd_model_build_ready(0);
  check(gd_model_set_coef(0, 1, 0, 0) == 0x7fffffff, "delta saturates", gd_model_set_coef(0, 1, 0, 0),
        0x7fffffff);
  step(1);
  run(200);
  check(temp_field(0, 12) == 20, "step carries T", temp_field(0, 12), 20);
  check(gd_model_step_due(0) == 0, "not due after the swap", gd_model_step_due(0), 0);

  write_reg(0x038, 0x08000000);
  reading(0, 40);
  result = gd_model_step_start(0);
  check(result == 2, "bound check fails", result, 2);
  run(20);
  tstat = gd_model_ch_tstat(0, &mask);
  check((tstat & 0xffff8) == ((40 << 8) | (2 << 5) | 0x18), "hold after the bound check",
        tstat & 0xffff8, (40 << 8) | (2 << 5) | 0x18);
  step_full(0, 0, 1, 0, 0x070, 0, 0);
  check(gd_model_step_due(0) == 0, "held chain not due", gd_model_step_due(0), 0);
  reading(0, 55);
  run(20);
  check((gd_model_ch_tstat(0, &mask) & 0x8) != 0, "hold inside the hysteresis", 0, 1);
  reading(0, 24);
  run(20);
  tstat = gd_model_ch_tstat(0, &mask);
  check((tstat & 0x18) == 0x10, "hold ended by temperature, HELD kept", tstat & 0x18, 0x10);
  write_reg(0x1008, 0x20);
  run(20);
  tstat = gd_model_ch_tstat(0, &mask);
  check((tstat & 0x18) == 0, "TEMP_CLEAR clears HELD", tstat & 0x18, 0);

  /* SAVE refused on an unjudged active bank, accepted on a judged one, refused while busy */
  step_full(0, 0, 1, 1, 0x1008, 0x310, 0xf);
  check(last_err == 1, "SAVE of an unjudged set", last_err, 1);
  gd_model_set_judged(0);
  step_full(0, 0, 1, 1, 0x1008, 0x310, 0xf);
  check(last_err == 0, "SAVE of a judged set", last_err, 0);
  step(0);
  step_full(0, 0, 1, 1, 0x1008, 0x210, 0xf);
  check(last_err == 1, "SAVE while a SAVE runs", last_err, 1);
  check(gd_model_table_word(0, 3, 0, 0) == 0x7fffffff, "saved point", gd_model_table_word(0, 3, 0, 0),
        0x7fffffff);
}

/* switch of input 0 on chain 0 for the cycles given, with a reading moved in between */
static void window(int length, int move_at, int value) {
  int k;
  gd_model_obs_switch(0, 1);
  for (k = 0; k < length; k++) {
    if (k == move_at) {
      gd_model_temp_input(1, 0, value);
      step(0);
      gd_model_temp_input(0, 0, 0);
      continue;
    }
    step(0);
  }
  gd_model_obs_switch(0, 0);
  step(0);
}

/* an adaptive update carries the temperature of its capture start */
static void test_update_temperature(void) {
  int mask, value;
  start();
  write_reg(0x1000, 0x1d);
  write_reg(0x024, 64);
  write_reg(0x028, 4);
  commit_now(1);
  write_reg(0x1008, 0x1);
  gd_model_build_ready(0);
  step(1);
  run(200);
  reading(0, 160);

  /* moved after the capture ended */
  window(64 + 4096 + 4 + 30, -1, 0);
  reading(0, 200);
  check(gd_model_update_ready(0) == 0, "update temperature known", 1, 0);
  step(1);
  run(200);
  value = gd_model_ch_status(0, &mask);
  check((value & 0x50f) == 0x508, "update on probation, the judged set last-good", value & 0x50f,
        0x508);
  value = gd_model_ch_temp(0, &mask);
  check(((value >> 12) & 0xfff) == 160 && (mask & 0xfff000) == 0xfff000, "T_SET of the capture start",
        (value >> 12) & 0xfff, 160);
  check((value & 0xfff) == 200, "T of the last reading", value & 0xfff, 200);

  /* moved inside the capture, after its latest start */
  window(64 + 4096 + 4 + 30, 64 + 100, 240);
  check(gd_model_update_ready(0) == 0, "update temperature known", 1, 0);
  step(1);
  run(200);
  value = gd_model_ch_temp(0, &mask);
  check(((value >> 12) & 0xfff) == 200, "T_SET before the move inside the capture",
        (value >> 12) & 0xfff, 200);

  /* moved while the capture may be starting */
  window(64 + 4096 + 4 + 600, 64 + 100, 120);
  check(gd_model_update_ready(0) == 1, "update temperature open", 0, 1);
  step(1);
  run(200);
  gd_model_ch_temp(0, &mask);
  check((mask & 0xfff000) == 0, "T_SET not compared", mask & 0xfff000, 0);
  gd_model_settle_set_temp(0, 120);
  value = gd_model_ch_temp(0, &mask);
  check(((value >> 12) & 0xfff) == 120 && (mask & 0xfff000) == 0xfff000, "T_SET settled",
        (value >> 12) & 0xfff, 120);
}

/* pulse synthesis, complex taps in the stage and the cancellation energy */
static void test_shape(void) {
  int samples[CHAINS] = {pack(0x6000, 0), 0, 0, 0};
  int before[CHAINS], at[CHAINS], after[CHAINS], strobe_cycle, j, value;
  int pulse1[5] = {0x4000, 0x2000, -0x1000, 0x0800, 0x0400};
  int pulse2[5] = {0x7fff, 0x1234, 0x0100, -0x0200, 0x0010};
  start();
  for (j = 0; j < 5; j++) {
    write_reg(0x400 + 4 * j, pulse1[j] & 0xffff);
    write_reg(0x500 + 4 * j, pulse2[j] & 0xffff);
  }

  /* one carrier at offset 0 and weight 1.0 reproduces its prototype */
  write_reg(0x0a0, 0x01);
  write_reg(0x058, 1);
  for (j = 0; j < 5; j++) {
    check(gd_model_cpulse(0, j) == (pulse1[j] & 0xffff), "stage 1 tap of prototype 0",
          gd_model_cpulse(0, j), pulse1[j] & 0xffff);
    check(gd_model_cpulse(1, j) == (pulse1[j] & 0xffff), "stage 2 tap of prototype 0",
          gd_model_cpulse(1, j), pulse1[j] & 0xffff);
  }
  write_reg(0x0a0, 0x11);
  check(gd_model_cpulse(1, 0) == 0x7fff && gd_model_cpulse(1, 3) == 0xfe00,
        "stage 2 tap of prototype 1", gd_model_cpulse(1, 3), 0xfe00);
  check(gd_model_cpulse(0, 5) == 0, "tap beyond the prototype", gd_model_cpulse(0, 5), 0);

  /* a quarter of the sample rate turns every tap by 90 degrees */
  write_reg(0x0a0, 0x01);
  write_reg(0x0a4, 0x400000);
  check(gd_model_cpulse(0, 1) == (0x2000 << 16), "quarter rate tap 1", gd_model_cpulse(0, 1),
        0x2000 << 16);
  check(gd_model_cpulse(0, 2) == 0x1000, "quarter rate tap 2", gd_model_cpulse(0, 2), 0x1000);
  check(gd_model_cpulse(0, 3) == (int)(0xf800u << 16), "quarter rate tap 3", gd_model_cpulse(0, 3),
        (int)(0xf800u << 16));
  write_reg(0x0a4, 0xc00000);
  check(gd_model_cpulse(0, 1) == (int)(0xe000u << 16), "minus a quarter tap 1",
        gd_model_cpulse(0, 1), (int)(0xe000u << 16));

  /* stage weights: 0.5 on stage 1 floors the product, stage 2 keeps 1.0 */
  write_reg(0x0a4, 0);
  write_reg(0x0a8, 0x80004000);
  value = gd_model_cpulse(0, 2);
  check(value == 0xf800, "half weight tap 2", value, 0xf800);
  check(gd_model_cpulse(1, 2) == 0xf000, "stage 2 weight", gd_model_cpulse(1, 2), 0xf000);

  /* two carriers of full weight saturate the peak tap */
  write_reg(0x400, 0x7fff);
  write_reg(0x0a8, 0xffffffff);
  write_reg(0x0b0, 0x01);
  write_reg(0x0b8, 0xffffffff);
  check(gd_model_cpulse(0, 0) == 0x7fff, "saturated tap", gd_model_cpulse(0, 0), 0x7fff);
  write_reg(0x0b0, 0);
  write_reg(0x0a8, 0x80008000);
  write_reg(0x400, 0x4000);

  /* a peak through the quarter-rate pulse; the tap before it is the conjugate */
  write_reg(0x0a4, 0x400000);
  write_reg(0x010, 0x4000);
  write_reg(0x1000, 0x3);
  check(gd_model_active_cpulse(0, 1) == 0, "active table before the commit",
        gd_model_active_cpulse(0, 1), 0);
  strobe_cycle = commit_now(1);
  check(gd_model_active_cpulse(0, 1) == (0x2000 << 16), "active table after the commit",
        gd_model_active_cpulse(0, 1), 0x2000 << 16);
  send_at(strobe_cycle + 300, samples, before, at, after);
  check(low(at[0]) == 20451 && high(at[0]) == 0, "complex peak sample", low(at[0]), 20451);
  check(low(after[0]) == 0 && high(after[0]) == -2062, "complex tap after", high(after[0]), -2062);
  check(low(before[0]) == 0 && high(before[0]) == 2062, "complex tap before", high(before[0]), 2062);

  /* c = 8248, so the slot adds 8248^2 >> 16 */
  check(gd_model_cancel(0, 0) == 0, "energy before the slot ends", gd_model_cancel(0, 0), 0);
  step(1);
  run(200);
  check(gd_model_cancel(0, 0) == 1038, "stage 1 energy", gd_model_cancel(0, 0), 1038);
  check(gd_model_cancel(0, 1) == 0 && gd_model_cancel(1, 0) == 0, "energy elsewhere",
        gd_model_cancel(0, 1), 0);
  step(1);
  run(200);
  check(gd_model_cancel(0, 0) == 0, "energy of the next slot", gd_model_cancel(0, 0), 0);
}

int gd_model_self_test(void) {
  failures = 0;
  checks = 0;
  test_tables();
  test_bypass_latency();
  test_cfr_single_peak();
  test_clipper();
  test_blackout();
  test_allocators();
  test_commit_timing();
  test_refusals();
  test_actuator();
  test_bank_roles();
  test_env_invalidation();
  test_guard();
  test_guard_probation();
  test_loop_rollback();
  test_mute_refused();
  test_mute_at_swap();
  test_swap_trials();
  test_clear_at_strobe();
  test_guard_limit_write();
  test_guard_fault_irq();
  test_guard_clear_near_strobe();
  test_init_start();
  test_error_code();
  test_guard_floor();
  test_build_behind_rollback();
  test_build_queued_behind_rollback();
  test_temp_interpolation();
  test_temp_steps();
  test_update_temperature();
  test_shape();
  printf("%d passed, %d failed\n", checks - failures, failures);
  return failures ? 1 : 0;
}

#ifdef GD_MODEL_TEST_MAIN
int main(void) { return gd_model_self_test(); }
#endif
