`timescale 1ns / 1ps
`include "gd_defs.vh"

module tb_gd_regs;

  localparam int NUM_CHAINS = `GD_NUM_CHAINS;
  localparam int NUM_OBS = `GD_NUM_OBS;
  localparam int HOLD = 136;
  localparam int TAPS = 33;
  localparam int STAT_WAIT_MAX = 8;

  // global offsets
  localparam logic [15:0] ID = 16'h000;
  localparam logic [15:0] CONFIG = 16'h004;
  localparam logic [15:0] COMMIT = 16'h008;
  localparam logic [15:0] COMMIT_STATUS = 16'h00c;
  localparam logic [15:0] CFR_THR1 = 16'h010;
  localparam logic [15:0] CFR_THR2 = 16'h014;
  localparam logic [15:0] CFR_WIN = 16'h018;
  localparam logic [15:0] CLIP_LEVEL = 16'h01c;
  localparam logic [15:0] OBS_CTRL = 16'h020;
  localparam logic [15:0] OBS_SETTLE = 16'h024;
  localparam logic [15:0] OBS_CDELAY = 16'h028;
  localparam logic [15:0] SOLVE_CTRL = 16'h030;
  localparam logic [15:0] SOLVE_MIN_DRIVE = 16'h034;
  localparam logic [15:0] SOLVE_COEF_BOUND = 16'h038;
  localparam logic [15:0] GUARD_MARGIN = 16'h040;
  localparam logic [15:0] GUARD_PWR_LIMIT = 16'h044;
  localparam logic [15:0] GUARD_SAT_LIMIT = 16'h048;
  localparam logic [15:0] GUARD_CLIP_LIMIT = 16'h04c;
  localparam logic [15:0] TEMP_GRID = 16'h050;
  localparam logic [15:0] TEMP_HYST = 16'h054;
  localparam logic [15:0] DMA_ADDR = 16'h060;
  localparam logic [15:0] DMA_LEN = 16'h064;
  localparam logic [15:0] DMA_CMD = 16'h068;
  localparam logic [15:0] DMA_STATUS = 16'h06c;
  localparam logic [15:0] IRQ_STATUS = 16'h070;
  localparam logic [15:0] IRQ_ENABLE = 16'h074;
  localparam logic [15:0] IRQ_RAW = 16'h078;
  localparam logic [15:0] FAULT_LO = 16'h080;
  localparam logic [15:0] FAULT_HI = 16'h084;
  localparam logic [15:0] CFR_SHAPE = 16'h058;
  localparam logic [15:0] CAR_BASE = 16'h0a0;
  localparam logic [15:0] CPULSE1 = 16'h600;
  localparam logic [15:0] CPULSE2 = 16'h700;

  // chain words
  localparam int CH_CTRL = 0;
  localparam int CH_ENV = 1;
  localparam int CH_CMD = 2;
  localparam int CH_STATUS = 3;
  localparam int CH_ERR = 4;
  localparam int CH_POWER = 8;
  localparam int CH_TEMP = 11;
  localparam int CH_TSTAT = 12;
  localparam int CH_CANCEL1 = 13;
  localparam int CH_CANCEL2 = 14;

  // pulse synthesis, from a write in cycle w the pulse is stale in w + 1 .. w + SYNTH
  localparam int SYNTH = 272;
  localparam int CARRIERS = 4;
  localparam int CANCEL_LAT = 4;

  // CH_CMD bits and interrupt causes
  localparam int CMD_INIT = 0;
  localparam int CMD_SAVE = 4;
  localparam int CMD_TEMP_CLEAR = 5;
  localparam int IRQ_TEMP_HOLD = 8;

  // reset values of the temperature settings
  localparam logic [31:0] TEMP_GRID_RESET = 32'h00070ec0;
  localparam logic [31:0] TEMP_HYST_RESET = 32'h00000010;

  logic                     clk = 1'b0;
  logic                     rst_n;
  logic                     psel;
  logic                     penable;
  logic                     pwrite;
  logic [             15:0] paddr;
  logic [             31:0] pwdata;
  logic [              3:0] pstrb;
  logic [              2:0] pprot;
  wire  [             31:0] prdata;
  wire                      pready;
  wire                      pslverr;
  logic                     slot_strobe;
  wire                      m_bnd;
  wire                      m_commit;
  wire                      m_commit_pending;
  wire  [             15:0] m_cfr_thr1;
  wire  [             15:0] m_cfr_thr2;
  wire  [              1:0] m_cfr_win1;
  wire  [              1:0] m_cfr_win2;
  wire  [             15:0] m_clip_level;
  wire  [           1055:0] m_cpulse1;
  wire  [           1055:0] m_cpulse2;
  wire                      synth_enable;
  wire                      synth_start;
  wire  [              3:0] synth_tag;
  wire  [              1:0] synth_rd_carrier;
  wire  [              5:0] synth_rd_tap;
  wire                      synth_rd_enable;
  wire                      synth_rd_proto;
  wire  [             23:0] synth_rd_freq;
  wire  [             31:0] synth_rd_weight;
  wire  [             15:0] synth_rd_pulse1;
  wire  [             15:0] synth_rd_pulse2;
  wire                      synth_tap_valid;
  wire                      synth_tap_stage;
  wire  [              5:0] synth_tap_index;
  wire  [             31:0] synth_tap_data;
  wire  [              3:0] synth_tap_tag;
  wire                      synth_done;
  wire  [              3:0] synth_done_tag;
  wire  [              5:0] m_cancel_chain;
  logic [             63:0] s_cancel;
  wire  [   NUM_CHAINS-1:0] m_ch_enable;
  wire  [   NUM_CHAINS-1:0] m_ch_cfr_en;
  wire  [   NUM_CHAINS-1:0] m_ch_dpd_en;
  wire  [   NUM_CHAINS-1:0] m_ch_adapt_en;
  wire  [   NUM_CHAINS-1:0] m_ch_temp_en;
  wire  [             11:0] m_temp_base;
  wire  [              3:0] m_temp_step;
  wire  [             11:0] m_temp_hyst;
  wire  [ 3*NUM_CHAINS-1:0] m_ch_shift;
  wire  [ 6*NUM_CHAINS-1:0] m_ch_nbr_a;
  wire  [ 6*NUM_CHAINS-1:0] m_ch_nbr_b;
  wire  [   NUM_CHAINS-1:0] m_ch_env_changed;
  wire                      m_obs_enable;
  wire  [              4:0] m_obs_share;
  wire  [              3:0] m_obs_ovr_limit;
  wire  [             15:0] m_obs_settle;
  wire  [              7:0] m_obs_cdelay;
  wire  [              1:0] m_solve_mu;
  wire  [              4:0] m_solve_tikh;
  wire  [              4:0] m_solve_pivot;
  wire  [              2:0] m_solve_acq;
  wire  [             31:0] m_solve_min_drive;
  wire  [             31:0] m_solve_coef_bound;
  wire  [              7:0] m_guard_margin;
  wire  [              7:0] m_guard_floor;
  wire  [             31:0] m_guard_pwr_limit;
  wire  [             15:0] m_guard_sat_limit;
  wire  [             15:0] m_guard_clip_limit;
  wire                      m_cmd_valid;
  wire  [              5:0] m_cmd_chain;
  wire  [              5:0] m_cmd_bits;
  wire  [              2:0] m_cmd_point;
  logic                     s_cmd_init_ready;
  logic [              2:0] s_cmd_init_level;
  logic                     s_save_busy;
  logic [   NUM_CHAINS-1:0] s_ch_active_valid;
  logic [   NUM_CHAINS-1:0] s_ch_judged;
  wire                      m_dma_valid;
  wire                      m_dma_load_accept;
  wire  [              5:0] m_dma_load_chain;
  wire  [              2:0] m_dma_kind;
  wire  [              5:0] m_dma_chain;
  wire  [              2:0] m_dma_point;
  wire  [             31:0] m_dma_addr;
  wire  [             23:0] m_dma_len;
  logic [              2:0] s_dma_level;
  logic                     s_dma_busy;
  logic                     s_dma_error;
  logic [              7:0] s_dma_done_count;
  wire                      m_stat_req;
  wire                      m_stat_clear;
  wire  [              5:0] m_stat_chain;
  wire  [              3:0] m_stat_word;
  logic                     s_stat_ack;
  logic [             31:0] s_stat_data;
  logic [32*NUM_CHAINS-1:0] s_ch_temp;
  logic [32*NUM_CHAINS-1:0] s_ch_tstat;
  logic [              8:0] s_irq_event;
  logic [   NUM_CHAINS-1:0] s_fault_vec;
  wire                      irq;

  always #5 clk = ~clk;

  gd_regs #(
      .NUM_CHAINS(NUM_CHAINS),
      .NUM_OBS   (NUM_OBS)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_apb_psel        (psel),
      .s_apb_penable     (penable),
      .s_apb_pwrite      (pwrite),
      .s_apb_paddr       (paddr),
      .s_apb_pwdata      (pwdata),
      .s_apb_pstrb       (pstrb),
      .s_apb_pprot       (pprot),
      .s_apb_prdata      (prdata),
      .s_apb_pready      (pready),
      .s_apb_pslverr     (pslverr),
      .slot_strobe       (slot_strobe),
      .m_bnd             (m_bnd),
      .m_commit          (m_commit),
      .m_commit_pending  (m_commit_pending),
      .m_cfr_thr1        (m_cfr_thr1),
      .m_cfr_thr2        (m_cfr_thr2),
      .m_cfr_win1        (m_cfr_win1),
      .m_cfr_win2        (m_cfr_win2),
      .m_clip_level      (m_clip_level),
      .m_cpulse1         (m_cpulse1),
      .m_cpulse2         (m_cpulse2),
      .m_synth_enable    (synth_enable),
      .m_synth_start     (synth_start),
      .m_synth_tag       (synth_tag),
      .s_synth_rd_carrier(synth_rd_carrier),
      .s_synth_rd_tap    (synth_rd_tap),
      .m_synth_rd_enable (synth_rd_enable),
      .m_synth_rd_proto  (synth_rd_proto),
      .m_synth_rd_freq   (synth_rd_freq),
      .m_synth_rd_weight (synth_rd_weight),
      .m_synth_rd_pulse1 (synth_rd_pulse1),
      .m_synth_rd_pulse2 (synth_rd_pulse2),
      .s_synth_tap_valid (synth_tap_valid),
      .s_synth_tap_stage (synth_tap_stage),
      .s_synth_tap_index (synth_tap_index),
      .s_synth_tap_data  (synth_tap_data),
      .s_synth_tap_tag   (synth_tap_tag),
      .s_synth_done      (synth_done),
      .s_synth_done_tag  (synth_done_tag),
      .m_cancel_chain    (m_cancel_chain),
      .s_cancel          (s_cancel),
      .m_temp_base       (m_temp_base),
      .m_temp_step       (m_temp_step),
      .m_temp_hyst       (m_temp_hyst),
      .m_ch_enable       (m_ch_enable),
      .m_ch_cfr_en       (m_ch_cfr_en),
      .m_ch_dpd_en       (m_ch_dpd_en),
      .m_ch_adapt_en     (m_ch_adapt_en),
      .m_ch_temp_en      (m_ch_temp_en),
      .m_ch_shift        (m_ch_shift),
      .m_ch_nbr_a        (m_ch_nbr_a),
      .m_ch_nbr_b        (m_ch_nbr_b),
      .m_ch_env_changed  (m_ch_env_changed),
      .m_obs_enable      (m_obs_enable),
      .m_obs_share       (m_obs_share),
      .m_obs_ovr_limit   (m_obs_ovr_limit),
      .m_obs_settle      (m_obs_settle),
      .m_obs_cdelay      (m_obs_cdelay),
      .m_solve_mu        (m_solve_mu),
      .m_solve_tikh      (m_solve_tikh),
      .m_solve_pivot     (m_solve_pivot),
      .m_solve_acq       (m_solve_acq),
      .m_solve_min_drive (m_solve_min_drive),
      .m_solve_coef_bound(m_solve_coef_bound),
      .m_guard_margin    (m_guard_margin),
      .m_guard_floor     (m_guard_floor),
      .m_guard_pwr_limit (m_guard_pwr_limit),
      .m_guard_sat_limit (m_guard_sat_limit),
      .m_guard_clip_limit(m_guard_clip_limit),
      .m_cmd_valid       (m_cmd_valid),
      .m_cmd_chain       (m_cmd_chain),
      .m_cmd_bits        (m_cmd_bits),
      .m_cmd_point       (m_cmd_point),
      .s_cmd_init_ready  (s_cmd_init_ready),
      .s_cmd_init_level  (s_cmd_init_level),
      .s_save_busy       (s_save_busy),
      .s_ch_active_valid (s_ch_active_valid),
      .s_ch_judged       (s_ch_judged),
      .m_dma_valid       (m_dma_valid),
      .m_dma_kind        (m_dma_kind),
      .m_dma_chain       (m_dma_chain),
      .m_dma_point       (m_dma_point),
      .m_dma_addr        (m_dma_addr),
      .m_dma_len         (m_dma_len),
      .m_dma_load_accept (m_dma_load_accept),
      .m_dma_load_chain  (m_dma_load_chain),
      .s_dma_level       (s_dma_level),
      .s_dma_busy        (s_dma_busy),
      .s_dma_error       (s_dma_error),
      .s_dma_done_count  (s_dma_done_count),
      .m_stat_req        (m_stat_req),
      .m_stat_clear      (m_stat_clear),
      .m_stat_chain      (m_stat_chain),
      .m_stat_word       (m_stat_word),
      .s_stat_ack        (s_stat_ack),
      .s_stat_data       (s_stat_data),
      .s_ch_temp         (s_ch_temp),
      .s_ch_tstat        (s_ch_tstat),
      .s_irq_event       (s_irq_event),
      .s_fault_vec       (s_fault_vec),
      .irq               (irq)
  );

  // the synthesizer as the top level connects it
  gd_cfr_shape u_shape (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_enable    (synth_enable),
      .s_start     (synth_start),
      .s_tag       (synth_tag),
      .m_rd_carrier(synth_rd_carrier),
      .m_rd_tap    (synth_rd_tap),
      .s_rd_enable (synth_rd_enable),
      .s_rd_proto  (synth_rd_proto),
      .s_rd_freq   (synth_rd_freq),
      .s_rd_weight (synth_rd_weight),
      .s_rd_pulse1 (synth_rd_pulse1),
      .s_rd_pulse2 (synth_rd_pulse2),
      .m_tap_valid (synth_tap_valid),
      .m_tap_stage (synth_tap_stage),
      .m_tap_index (synth_tap_index),
      .m_tap_data  (synth_tap_data),
      .m_tap_tag   (synth_tap_tag),
      .m_done      (synth_done),
      .m_done_tag  (synth_done_tag)
  );

  // cancellation sums of the chain presented CANCEL_LAT cycles earlier
  logic [5:0] cancel_chain_line[CANCEL_LAT];

  function automatic logic [63:0] cancel_value(logic [5:0] chain);
    return {32'hc2000000 | 32'(chain) << 8 | 32'h5, 32'hc1000000 | 32'(chain) << 8 | 32'h3};
  endfunction

  always @(posedge clk) begin
    cancel_chain_line[0] <= m_cancel_chain;
    for (int i = 1; i < CANCEL_LAT; i++) cancel_chain_line[i] <= cancel_chain_line[i-1];
  end

  always @* s_cancel = cancel_value(cancel_chain_line[CANCEL_LAT-1]);

  // cycle count, read at the falling edge
  int cyc = 0;
  int errors = 0;
  always @(posedge clk) cyc <= cyc + 1;

  // random numbers
  int unsigned rng_state = 32'h1234_5678 ^ $urandom();

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic bit rnd_bit();
    return rnd() % 2 == 1;
  endfunction

  function automatic int rnd_range(int low, int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  task automatic fail(string what);
    errors++;
    $error("%0d: %s", cyc, what);
  endtask

  task automatic tick(int count = 1);
    repeat (count) @(negedge clk);
  endtask

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [15:0] chain_addr(int chain, int word);
    return 16'h1000 + 16'(chain * 64 + word * 4);
  endfunction

  function automatic int wrap(int value);
    return ((value % NUM_CHAINS) + NUM_CHAINS) % NUM_CHAINS;
  endfunction

  function automatic int sext5(logic [4:0] value);
    return value[4] ? int'(value) - 32 : int'(value);
  endfunction

  // register model
  logic [15:0] sh_thr1, sh_thr2, sh_clip, ac_thr1, ac_thr2, ac_clip;
  logic [3:0] sh_win, ac_win;
  logic [15:0] sh_pulse1[TAPS], sh_pulse2[TAPS], ac_pulse1[TAPS], ac_pulse2[TAPS];
  logic [4:0] sh_ctrl[NUM_CHAINS], ac_ctrl[NUM_CHAINS];
  logic [31:0] sh_grid, sh_hyst, ac_grid, ac_hyst;
  logic [31:0] sh_env[NUM_CHAINS], ac_env[NUM_CHAINS];
  logic [31:0] plain[logic [15:0]];
  logic [15:0] commit_gen;
  logic [15:0] active_gen;
  logic [8:0] irq_status_model;
  logic sh_shape_en;
  logic [4:0] sh_car_ctrl[CARRIERS];
  logic [23:0] sh_car_freq[CARRIERS];
  logic [31:0] sh_car_weight[CARRIERS];
  logic [31:0] ac_cpulse1[TAPS], ac_cpulse2[TAPS];

  task automatic model_reset();
    sh_thr1 = 16'h7fff;
    sh_thr2 = 16'h7fff;
    sh_clip = 16'h7fff;
    sh_win  = 4'h5;
    sh_grid = TEMP_GRID_RESET;
    sh_hyst = TEMP_HYST_RESET;
    ac_grid = sh_grid;
    ac_hyst = sh_hyst;
    for (int k = 0; k < TAPS; k++) begin
      sh_pulse1[k] = 16'h0;
      sh_pulse2[k] = 16'h0;
    end
    for (int c = 0; c < NUM_CHAINS; c++) begin
      sh_ctrl[c] = 4'h1;
      sh_env[c]  = 32'h001f0100;
    end
    ac_thr1 = sh_thr1;
    ac_thr2 = sh_thr2;
    ac_clip = sh_clip;
    ac_win = sh_win;
    ac_pulse1 = sh_pulse1;
    ac_pulse2 = sh_pulse2;
    ac_ctrl = sh_ctrl;
    ac_env = sh_env;
    plain.delete();
    plain[OBS_CTRL]         = 32'h00041000;
    plain[OBS_SETTLE]       = 32'd1024;
    plain[OBS_CDELAY]       = 32'h0;
    plain[SOLVE_CTRL]       = 32'h02181001;
    plain[SOLVE_MIN_DRIVE]  = 32'h00100000;
    plain[SOLVE_COEF_BOUND] = 32'h08000000;
    plain[GUARD_MARGIN]     = 32'h60;
    plain[GUARD_PWR_LIMIT]  = 32'hffffffff;
    plain[GUARD_SAT_LIMIT]  = 32'hffff;
    plain[GUARD_CLIP_LIMIT] = 32'hffff;
    plain[DMA_ADDR]         = 32'h0;
    plain[DMA_LEN]          = 32'h0;
    plain[IRQ_ENABLE]       = 32'h0;
    commit_gen              = 16'h0;
    active_gen              = 16'h0;
    irq_status_model        = 9'h0;
    sh_shape_en             = 1'b0;
    for (int k = 0; k < CARRIERS; k++) begin
      sh_car_ctrl[k]   = 5'h0;
      sh_car_freq[k]   = 24'h0;
      sh_car_weight[k] = 32'h80008000;
    end
    for (int k = 0; k < TAPS; k++) begin
      ac_cpulse1[k] = 32'h0;
      ac_cpulse2[k] = 32'h0;
    end
  endtask

  // Complex tap expected from the pulse synthesis arithmetic, for carriers at offset 0 only,
  // where C(n) is 32768 and S(n) is 0, so the tap is the saturated sum of the scaled prototypes.
  function automatic logic [31:0] shaped_tap(int stage, int tap);
    longint sum = 0;
    for (int k = 0; k < CARRIERS; k++) begin
      longint weight;
      longint proto;
      if (!sh_car_ctrl[k][0]) continue;
      if (sh_car_freq[k] != 24'h0) $fatal(1, "shaped_tap takes carriers at offset 0 only");
      weight = stage == 2 ? longint'(sh_car_weight[k][31:16]) : longint'(sh_car_weight[k][15:0]);
      proto = sh_car_ctrl[k][4] ? longint'($signed(sh_pulse2[tap])) :
          longint'($signed(sh_pulse1[tap]));
      sum += (weight * proto) >>> 15;
    end
    if (sum > 32767) sum = 32767;
    if (sum < -32768) sum = -32768;
    return {16'h0, 16'(sum)};
  endfunction

  // what a commit loads into the active complex table
  function automatic logic [31:0] commit_tap(int stage, int tap);
    if (sh_shape_en) return shaped_tap(stage, tap);
    return {16'h0, stage == 2 ? sh_pulse2[tap] : sh_pulse1[tap]};
  endfunction

  function automatic logic [31:0] plain_mask(logic [15:0] addr);
    case (addr)
      OBS_CTRL: return 32'h000f1f01;
      OBS_SETTLE: return 32'h0000ffff;
      OBS_CDELAY: return 32'h000000ff;
      SOLVE_CTRL: return 32'h071f1f03;
      GUARD_MARGIN: return 32'h00001fff;
      GUARD_SAT_LIMIT, GUARD_CLIP_LIMIT: return 32'h0000ffff;
      DMA_ADDR: return 32'hfffffff0;
      DMA_LEN: return 32'h00fffff0;
      IRQ_ENABLE: return 32'h000001ff;
      default: return 32'hffffffff;
    endcase
  endfunction

  // an env write is legal when dpd is off in both copies and the offsets name two other chains
  function automatic bit env_legal(int chain, logic [31:0] value);
    int a = sext5(value[12:8]);
    int b = sext5(value[20:16]);
    int chain_a = wrap(chain + a);
    int chain_b = wrap(chain + b);
    if (sh_ctrl[chain][2] || ac_ctrl[chain][2]) return 0;
    if (a < -8 || a > 8 || b < -8 || b > 8) return 0;
    if (a == 0 || b == 0) return 0;
    if (chain_a == chain || chain_b == chain || chain_a == chain_b) return 0;
    return 1;
  endfunction

  // commit bookkeeping seen by the monitor
  int commit_cycles[$];
  int bnd_cycles[$];
  int pending_clear_cycles[$];
  bit pending_seen;

  // apb manager
  bit abort_on_reset = 1'b0;

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                     output int waits, output int done, input int max_waits = 50);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? data : 32'h0;
    pstrb   = write ? strb : 4'h0;
    pprot   = 3'(rnd());
    tick();
    penable = 1'b1;
    waits   = 0;
    while (!pready) begin
      if (!rst_n) begin
        psel    = 1'b0;
        penable = 1'b0;
        rdata   = 32'hx;
        err     = 1'b0;
        done    = -1;
        return;
      end
      tick();
      waits++;
      if (waits > max_waits) begin
        fail($sformatf("transfer at %h never completed", addr));
        break;
      end
    end
    rdata = prdata;
    err   = pslverr;
    done  = cyc;
    tick();
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_raw(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output bit err, output int done);
    logic [31:0] rdata;
    int waits;
    apb(1'b1, addr, data, strb, rdata, err, waits, done);
  endtask

  task automatic write_expect(input logic [15:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, input bit expect_err);
    bit err;
    int done;
    write_raw(addr, data, strb, err, done);
    if (err !== expect_err) begin
      fail($sformatf(
           "write %h data %h strb %h: pslverr %0d, expected %0d", addr, data, strb, err, expect_err
           ));
    end
  endtask

  task automatic read_expect(input logic [15:0] addr, input logic [31:0] expect_data,
                             input bit expect_err);
    logic [31:0] rdata;
    bit err;
    int waits;
    int done;
    apb(1'b0, addr, 32'h0, 4'h0, rdata, err, waits, done);
    if (err !== expect_err || rdata !== expect_data) begin
      fail(
          $sformatf(
          "read %h: data %h err %0d, expected %h err %0d", addr, rdata, err, expect_data, expect_err
          ));
    end
  endtask

  task automatic read_value(input logic [15:0] addr, output logic [31:0] rdata);
    bit err;
    int waits;
    int done;
    apb(1'b0, addr, 32'h0, 4'h0, rdata, err, waits, done);
    if (err) fail($sformatf("read %h refused", addr));
  endtask

  // status port responder, one request at a time as the apb side serializes them
  int stat_latency = 3;
  logic [31:0] stat_value;
  int stat_requests = 0;
  int stat_clears = 0;
  logic [5:0] stat_last_chain;
  logic [3:0] stat_last_word;

  initial begin
    s_stat_ack  = 1'b0;
    s_stat_data = 32'h0;
    forever begin
      @(negedge clk);
      s_stat_ack = 1'b0;
      if (rst_n && (m_stat_req || m_stat_clear)) begin
        if (m_stat_req && m_stat_clear) fail("status read and clear together");
        stat_last_chain = m_stat_chain;
        stat_last_word  = m_stat_word;
        if (m_stat_req) stat_requests++;
        if (m_stat_clear) stat_clears++;
        repeat (stat_latency) @(negedge clk);
        stat_value  = {m_stat_chain, m_stat_word, 6'h2a, 16'(rnd())};
        s_stat_ack  = 1'b1;
        s_stat_data = stat_value;
      end
    end
  end

  // command pulse capture
  int cmd_pulses = 0;
  logic [5:0] cmd_last_chain;
  logic [5:0] cmd_last_bits;
  logic [2:0] cmd_last_point;
  int dma_pulses = 0;
  logic [2:0] dma_last_kind;
  logic [2:0] dma_last_point;
  logic [5:0] dma_last_chain;
  logic [31:0] dma_last_addr;
  logic [23:0] dma_last_len;

  always @(negedge clk) begin
    if (rst_n && m_cmd_valid) begin
      cmd_pulses++;
      cmd_last_chain = m_cmd_chain;
      cmd_last_bits  = m_cmd_bits;
      cmd_last_point = m_cmd_point;
    end
    if (rst_n && m_dma_valid) begin
      dma_pulses++;
      dma_last_kind  = m_dma_kind;
      dma_last_point = m_dma_point;
      dma_last_chain = m_dma_chain;
      dma_last_addr  = m_dma_addr;
      dma_last_len   = m_dma_len;
    end
  end

  // a load is announced in the cycle its write completes, and its command follows a cycle later
  logic load_accept_last = 1'b0;
  logic [5:0] load_chain_last = '0;
  int load_accepts = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_dma_load_accept && !pready) fail("load announced outside a write completion");
      if (load_accept_last && !(m_dma_valid && m_dma_chain == load_chain_last &&
                                (m_dma_kind == 3'd1 || m_dma_kind == 3'd4))) begin
        fail("load announced without its command");
      end
      if (m_dma_valid && (m_dma_kind == 3'd1 || m_dma_kind == 3'd4) && !load_accept_last) begin
        fail("load command without its announcement");
      end
      load_accepts += m_dma_load_accept;
    end
    load_accept_last <= rst_n && m_dma_load_accept;
    load_chain_last  <= m_dma_load_chain;
  end

  // command pulses as the dma queue and the builder take them, at the rising edge
  int dma_edge_pulses = 0;
  int cmd_edge_pulses = 0;

  always @(posedge clk) begin
    if (rst_n && m_dma_valid) dma_edge_pulses++;
    if (rst_n && m_cmd_valid) cmd_edge_pulses++;
  end

  task automatic check_no_command(int dma_before, int cmd_before, string when);
    if (dma_edge_pulses != dma_before || cmd_edge_pulses != cmd_before) begin
      fail($sformatf("%s: command pulse with no command written", when));
    end
  endtask

  // active outputs against the model, every cycle
  bit check_active = 1'b0;

  always @(negedge clk) begin
    if (rst_n && check_active) begin
      if (m_bnd) bnd_cycles.push_back(cyc);
      if (m_commit) begin
        commit_cycles.push_back(cyc);
        for (int c = 0; c < NUM_CHAINS; c++) begin
          if (m_ch_env_changed[c] !== ((sh_env[c] & 32'h001f1f07) != (ac_env[c] & 32'h001f1f07))) begin
            fail($sformatf("env_changed of chain %0d is %0d", c, m_ch_env_changed[c]));
          end
        end
        ac_thr1 = sh_thr1;
        ac_thr2 = sh_thr2;
        ac_clip = sh_clip;
        ac_win = sh_win;
        ac_pulse1 = sh_pulse1;
        ac_pulse2 = sh_pulse2;
        for (int k = 0; k < TAPS; k++) begin
          ac_cpulse1[k] = commit_tap(1, k);
          ac_cpulse2[k] = commit_tap(2, k);
        end
        ac_ctrl = sh_ctrl;
        ac_env = sh_env;
        ac_grid = sh_grid;
        ac_hyst = sh_hyst;
        active_gen = commit_gen;
      end else if (m_ch_env_changed !== '0) begin
        fail("env_changed without a commit");
      end
      if (pending_seen && !m_commit_pending) pending_clear_cycles.push_back(cyc);
      pending_seen = m_commit_pending;
      if (m_commit && !m_bnd) fail("commit without boundary");
      if (m_cfr_thr1 !== ac_thr1 || m_cfr_thr2 !== ac_thr2 || m_clip_level !== ac_clip ||
          {m_cfr_win2, m_cfr_win1} !== ac_win) begin
        fail("active cfr settings differ");
      end
      for (int k = 0; k < TAPS; k++) begin
        if (m_cpulse1[32*k+:32] !== ac_cpulse1[k] || m_cpulse2[32*k+:32] !== ac_cpulse2[k]) begin
          fail($sformatf("active complex pulse tap %0d differs", k));
        end
      end
      if (m_temp_base !== ac_grid[11:0] || m_temp_step !== ac_grid[19:16] ||
          m_temp_hyst !== (ac_hyst[11:0] == 12'h0 ? 12'h1 : ac_hyst[11:0])) begin
        fail("active temperature settings differ");
      end
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if ({m_ch_temp_en[c], m_ch_adapt_en[c], m_ch_dpd_en[c], m_ch_cfr_en[c], m_ch_enable[c]} !==
            ac_ctrl[c]) begin
          fail($sformatf("active ctrl of chain %0d differs", c));
        end
        if (m_ch_shift[3*c+:3] !== ac_env[c][2:0] || m_ch_nbr_a[6*c+:6] !== 6'(wrap(
                c + sext5(ac_env[c][12:8])
            )) || m_ch_nbr_b[6*c+:6] !== 6'(wrap(
                c + sext5(ac_env[c][20:16])
            ))) begin
          fail($sformatf("active env of chain %0d differs", c));
        end
      end
    end
  end

  // plain settings against the model
  task automatic check_plain_outputs();
    if (m_obs_enable !== plain[OBS_CTRL][0] || m_obs_share !== plain[OBS_CTRL][12:8] ||
        m_obs_ovr_limit !== plain[OBS_CTRL][19:16] || m_obs_settle !== plain[OBS_SETTLE][15:0] ||
        m_obs_cdelay !== plain[OBS_CDELAY][7:0] || m_solve_mu !== plain[SOLVE_CTRL][1:0] ||
        m_solve_tikh !== plain[SOLVE_CTRL][12:8] || m_solve_pivot !== plain[SOLVE_CTRL][20:16] ||
        m_solve_acq !== plain[SOLVE_CTRL][26:24] ||
        m_solve_min_drive !== plain[SOLVE_MIN_DRIVE] ||
        m_solve_coef_bound !== plain[SOLVE_COEF_BOUND] ||
        m_guard_margin !== plain[GUARD_MARGIN][7:0] ||
        m_guard_floor !== {3'b000, plain[GUARD_MARGIN][12:8]} ||
        m_guard_pwr_limit !== plain[GUARD_PWR_LIMIT] ||
        m_guard_sat_limit !== plain[GUARD_SAT_LIMIT][15:0] ||
        m_guard_clip_limit !== plain[GUARD_CLIP_LIMIT][15:0]) begin
      fail("plain settings outputs differ from the model");
    end
  endtask

  task automatic strobe_at(int at);
    while (cyc < at) tick();
    slot_strobe = 1'b1;
    tick();
    slot_strobe = 1'b0;
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    slot_strobe = 1'b0;
    tick(cycles);
    model_reset();
    pending_seen = 1'b0;
    commit_cycles.delete();
    bnd_cycles.delete();
    pending_clear_cycles.delete();
  endtask

  // a commit and its full hold, so shadow writes are open again
  task automatic commit_now(logic [15:0] gen);
    bit err;
    int done;
    int at;
    write_raw(COMMIT, {16'h0, gen}, 4'hf, err, done);
    if (err) fail("commit refused");
    commit_gen = gen;
    at = cyc + 2;
    strobe_at(at);
    while (m_commit_pending) tick();
  endtask

  // every global register at its reset value
  task automatic check_reset_values();
    read_expect(ID, 32'h47440001, 0);
    read_expect(CONFIG, {22'h0, 2'(NUM_OBS), 8'(NUM_CHAINS)}, 0);
    read_expect(COMMIT, 32'h0, 0);
    read_expect(COMMIT_STATUS, 32'h0, 0);
    read_expect(CFR_THR1, 32'h7fff, 0);
    read_expect(CFR_THR2, 32'h7fff, 0);
    read_expect(CFR_WIN, 32'h5, 0);
    read_expect(CLIP_LEVEL, 32'h7fff, 0);
    read_expect(OBS_CTRL, 32'h00041000, 0);
    read_expect(OBS_SETTLE, 32'd1024, 0);
    read_expect(OBS_CDELAY, 32'h0, 0);
    read_expect(SOLVE_CTRL, 32'h02181001, 0);
    read_expect(SOLVE_MIN_DRIVE, 32'h00100000, 0);
    read_expect(SOLVE_COEF_BOUND, 32'h08000000, 0);
    read_expect(GUARD_MARGIN, 32'h60, 0);
    read_expect(GUARD_PWR_LIMIT, 32'hffffffff, 0);
    read_expect(GUARD_SAT_LIMIT, 32'hffff, 0);
    read_expect(GUARD_CLIP_LIMIT, 32'hffff, 0);
    read_expect(TEMP_GRID, TEMP_GRID_RESET, 0);
    read_expect(TEMP_HYST, TEMP_HYST_RESET, 0);
    read_expect(DMA_ADDR, 32'h0, 0);
    read_expect(DMA_LEN, 32'h0, 0);
    read_expect(DMA_CMD, 32'h0, 0);
    read_expect(DMA_STATUS, 32'h0, 0);
    read_expect(IRQ_STATUS, 32'h0, 0);
    read_expect(IRQ_ENABLE, 32'h0, 0);
    read_expect(IRQ_RAW, 32'h0, 0);
    read_expect(FAULT_LO, 32'h0, 0);
    read_expect(FAULT_HI, 32'h0, 0);
    for (int k = 0; k < TAPS; k++) begin
      read_expect(16'h400 + 16'(4 * k), 32'h0, 0);
      read_expect(16'h500 + 16'(4 * k), 32'h0, 0);
      read_expect(CPULSE1 + 16'(4 * k), 32'h0, 0);
      read_expect(CPULSE2 + 16'(4 * k), 32'h0, 0);
    end
    read_expect(CFR_SHAPE, 32'h0, 0);
    for (int k = 0; k < CARRIERS; k++) begin
      read_expect(CAR_BASE + 16'(16 * k), 32'h0, 0);
      read_expect(CAR_BASE + 16'(16 * k + 4), 32'h0, 0);
      read_expect(CAR_BASE + 16'(16 * k + 8), 32'h80008000, 0);
    end
    for (int c = 0; c < NUM_CHAINS; c++) begin
      read_expect(chain_addr(c, CH_CTRL), 32'h1, 0);
      read_expect(chain_addr(c, CH_ENV), 32'h001f0100, 0);
      read_expect(chain_addr(c, CH_CMD), 32'h0, 0);
      read_expect(chain_addr(c, CH_TEMP), s_ch_temp[32*c+:32], 0);
      read_expect(chain_addr(c, CH_TSTAT), s_ch_tstat[32*c+:32], 0);
    end
    if (m_temp_base !== 12'hec0 || m_temp_step !== 4'd7 || m_temp_hyst !== 12'h010) begin
      fail("temperature outputs not at reset");
    end
    if (m_commit_pending !== 1'b0 || m_bnd !== 1'b0 || m_commit !== 1'b0 || irq !== 1'b0) begin
      fail("commit or interrupt outputs not at reset");
    end
    if (m_ch_enable !== '1 || m_ch_cfr_en !== '0 || m_ch_dpd_en !== '0 || m_ch_adapt_en !== '0 ||
        m_ch_temp_en !== '0) begin
      fail("chain outputs not at reset");
    end
    check_plain_outputs();
  endtask

  // every unmapped address and every read-only write
  task automatic check_access_rules();
    logic [15:0] unmapped[$] = '{
        16'h002c,
        16'h003c,
        16'h005c,
        16'h009c,
        16'h00ac,
        16'h00dc,
        16'h00e0,
        16'h007c,
        16'h0088,
        16'h00fc,
        16'h0100,
        16'h03fc,
        16'h0484,
        16'h04fc,
        16'h0584,
        16'h0684,
        16'h0784,
        16'h0800,
        16'h0ffc,
        16'h2000,
        16'hfffc
    };
    logic [15:0] read_only[$] = '{
        ID,
        CONFIG,
        COMMIT_STATUS,
        DMA_STATUS,
        IRQ_RAW,
        FAULT_LO,
        FAULT_HI,
        CPULSE1,
        CPULSE1 + 16'(4 * (TAPS - 1)),
        CPULSE2,
        CPULSE2 + 16'(4 * 17)
    };
    int requests;
    for (int c = 0; c < NUM_CHAINS; c += (NUM_CHAINS > 8 ? 13 : 1)) begin
      unmapped.push_back(chain_addr(c, 15));
    end
    if (NUM_CHAINS < 64) unmapped.push_back(chain_addr(NUM_CHAINS, CH_CTRL));
    foreach (unmapped[i]) begin
      read_expect(unmapped[i], 32'h0, 1);
      write_expect(unmapped[i], 32'hffffffff, 4'hf, 1);
    end
    foreach (read_only[i]) write_expect(read_only[i], 32'hffffffff, 4'hf, 1);
    read_expect(ID, 32'h47440001, 0);
    read_expect(COMMIT_STATUS, 32'h0, 0);

    // read-only chain words are refused without touching the status port
    requests = stat_requests + stat_clears;
    for (int c = 0; c < NUM_CHAINS; c += (NUM_CHAINS > 8 ? 7 : 1)) begin
      write_expect(chain_addr(c, CH_STATUS), 32'h0, 4'hf, 1);
      write_expect(chain_addr(c, CH_ERR), 32'h0, 4'hf, 1);
      write_expect(chain_addr(c, CH_POWER), 32'h0, 4'hf, 1);
      write_expect(chain_addr(c, CH_TEMP), 32'h0, 4'hf, 1);
      write_expect(chain_addr(c, CH_TSTAT), 32'h0, 4'hf, 1);
      write_expect(chain_addr(c, CH_CANCEL1), 32'h0, 4'hf, 1);
      write_expect(chain_addr(c, CH_CANCEL2), 32'h0, 4'hf, 1);
    end
    if (stat_requests + stat_clears != requests)
      fail("read-only chain write reached the status port");

    // write-only registers read as zero and start nothing
    requests = cmd_pulses + dma_pulses;
    read_expect(DMA_CMD, 32'h0, 0);
    read_expect(chain_addr(0, CH_CMD), 32'h0, 0);
    tick(2);
    if (cmd_pulses + dma_pulses != requests) fail("read of a command register started a command");
  endtask

  // a write that the register file accepts, applied to the model
  task automatic shape_write(input logic [15:0] addr, input logic [31:0] data, output int done);
    bit err;
    write_raw(addr, data, 4'hf, err, done);
    if (err) fail($sformatf("write %h refused", addr));
    if (addr == CFR_SHAPE) begin
      sh_shape_en = data[0];
    end else if (addr >= 16'h400 && addr < 16'h500) begin
      sh_pulse1[addr[7:2]] = data[15:0];
    end else if (addr >= 16'h500 && addr < 16'h600) begin
      sh_pulse2[addr[7:2]] = data[15:0];
    end else begin
      int k = int'(addr - CAR_BASE) / 16;
      case (addr[3:2])
        2'd0: sh_car_ctrl[k] = {data[4], 3'b000, data[0]};
        2'd1: sh_car_freq[k] = data[23:0];
        default: sh_car_weight[k] = data;
      endcase
    end
  endtask

  function automatic bit stale_bit(logic [31:0] status);
    return status[17];
  endfunction

  // a COMMIT set up in the cycle after the write that completed in cycle w
  task automatic commit_after(int w, int expect_done, logic [15:0] gen);
    logic [31:0] rdata;
    bit err;
    int waits;
    int done;
    apb(1'b1, COMMIT, {16'h0, gen}, 4'hf, rdata, err, waits, done, SYNTH + 8);
    if (err) fail("held commit refused");
    if (done != expect_done) begin
      fail($sformatf(
           "commit after the write at %0d completed at %0d, expected %0d", w, done, expect_done));
    end
    commit_gen = gen;
  endtask

  // every tap of the shadow complex tables against the settings
  task automatic check_cpulse_reads();
    for (int k = 0; k < TAPS; k++) begin
      read_expect(CPULSE1 + 16'(4 * k), shaped_tap(1, k), 0);
      read_expect(CPULSE2 + 16'(4 * k), shaped_tap(2, k), 0);
    end
  endtask

  task automatic finish_commit();
    strobe_at(cyc + 3);
    while (m_commit_pending) tick();
    tick(2);
  endtask

  task automatic check_shape();
    logic [31:0] status;
    logic [31:0] rdata;
    bit err;
    int waits;
    int done;
    int w;
    int w2;
    int last_set;
    int first_clear;
    int commits;

    // shaping off: no stale bit and no hold
    for (int k = 0; k < TAPS; k++) begin
      shape_write(16'h400 + 16'(4 * k), 32'(rnd() % 65536), done);
      shape_write(16'h500 + 16'(4 * k), 32'(rnd() % 65536), done);
    end
    shape_write(CAR_BASE, 32'h1, done);
    read_value(COMMIT_STATUS, status);
    if (stale_bit(status)) fail("pulse stale with shaping off");
    shape_write(16'h400 + 16'(4 * 5), 32'h1111, w);
    commit_after(w, w + 2, 16'h3001);
    finish_commit();

    // enable: stale from the cycle after the write until the synthesis is done
    shape_write(CFR_SHAPE, 32'h1, w);
    last_set = -1;
    first_clear = -1;
    while (first_clear < 0 && cyc < w + SYNTH + 20) begin
      apb(1'b0, COMMIT_STATUS, 32'h0, 4'h0, status, err, waits, done);
      if (stale_bit(status)) last_set = done - 1;
      else first_clear = done - 1;
    end
    if (last_set != w + 1 + 2 * ((SYNTH - 1) / 2) && last_set != w + SYNTH) begin
      fail($sformatf("stale from the write at %0d last seen in %0d", w, last_set));
    end
    if (first_clear < w + SYNTH + 1 || first_clear > w + SYNTH + 2) begin
      fail($sformatf("stale from the write at %0d first clear in %0d", w, first_clear));
    end
    check_cpulse_reads();

    // COMMIT in the cycle after a carrier write, with a strobe during the synthesis
    commits = commit_cycles.size();
    shape_write(CAR_BASE + 16'h8, 32'h40008000, w);
    fork
      commit_after(w, w + SYNTH + 2, 16'h3002);
      strobe_at(w + 100);
    join
    if (commit_cycles.size() != commits) fail("commit applied while the COMMIT write was held");
    check_cpulse_reads();
    finish_commit();

    // a second write during the synthesis starts it over
    shape_write(CAR_BASE + 16'h10, 32'h11, w);
    tick(rnd_range(1, 200));
    shape_write(CAR_BASE + 16'h18, 32'hffff2000, w2);
    commit_after(w2, w2 + SYNTH + 2, 16'h3003);
    check_cpulse_reads();
    finish_commit();

    // four carriers in phase saturate
    for (int k = 0; k < TAPS; k++) begin
      shape_write(16'h400 + 16'(4 * k), (k % 2) ? 32'h8000 : 32'h7fff, done);
    end
    for (int k = 0; k < CARRIERS; k++) begin
      shape_write(CAR_BASE + 16'(16 * k), 32'h1, done);
      shape_write(CAR_BASE + 16'(16 * k + 8), 32'hffffffff, done);
    end
    shape_write(CAR_BASE + 16'h38, 32'h00000000, w);
    commit_after(w, w + SYNTH + 2, 16'h3004);
    check_cpulse_reads();
    finish_commit();

    // no carrier enabled gives zero taps
    for (int k = 0; k < CARRIERS; k++) shape_write(CAR_BASE + 16'(16 * k), 32'h10, w);
    commit_after(w, w + SYNTH + 2, 16'h3005);
    check_cpulse_reads();
    finish_commit();

    // shadow settings are refused while a commit is pending, and nothing goes stale
    shape_write(CAR_BASE, 32'h1, w);
    commit_after(w, w + SYNTH + 2, 16'h3006);
    write_expect(CFR_SHAPE, 32'h0, 4'hf, 1);
    write_expect(CAR_BASE + 16'h4, 32'h123456, 4'hf, 1);
    write_expect(CAR_BASE + 16'h8, 32'h0, 4'hf, 1);
    write_expect(CAR_BASE + 16'h30, 32'h0, 4'hf, 1);
    read_value(COMMIT_STATUS, status);
    if (stale_bit(status)) fail("pulse stale after a refused write");
    read_expect(CFR_SHAPE, 32'h1, 0);
    read_expect(CAR_BASE + 16'h4, 32'h0, 0);
    read_expect(CAR_BASE + 16'h8, sh_car_weight[0], 0);
    finish_commit();

    // clearing the enable during a synthesis abandons it and releases the COMMIT at once
    shape_write(CAR_BASE + 16'h8, 32'h80008000, w);
    tick(rnd_range(0, 150));
    shape_write(CFR_SHAPE, 32'h0, w2);
    commit_after(w2, w2 + 2, 16'h3007);
    read_value(COMMIT_STATUS, status);
    if (stale_bit(status)) fail("pulse stale after the enable was cleared");
    finish_commit();

    // cancellation energy of each chain, both stages
    for (int i = 0; i < 4 * NUM_CHAINS && i < 40; i++) begin
      int chain = (i * 7 + 3) % NUM_CHAINS;
      bit second = i % 2 == 1;
      logic [63:0] value = cancel_value(6'(chain));
      apb(1'b0, chain_addr(chain, second ? CH_CANCEL2 : CH_CANCEL1), 32'h0, 4'h0, rdata, err, waits,
          done);
      if (err) fail("cancellation read refused");
      if (waits > STAT_WAIT_MAX) fail($sformatf("cancellation read took %0d wait states", waits));
      if (rdata !== (second ? value[63:32] : value[31:0])) begin
        fail($sformatf("cancellation read of chain %0d: %h", chain, rdata));
      end
    end
  endtask

  // GUARD_MARGIN holds MARGIN in byte 0 and the five bits of FLOOR in byte 1, each written under
  // its own strobe
  task automatic check_guard_floor();
    write_expect(GUARD_MARGIN, 32'hffffffff, 4'hf, 0);
    plain[GUARD_MARGIN] = 32'h00001fff;
    read_expect(GUARD_MARGIN, 32'h00001fff, 0);
    check_plain_outputs();
    write_expect(GUARD_MARGIN, 32'h00001280, 4'h2, 0);
    plain[GUARD_MARGIN] = 32'h000012ff;
    read_expect(GUARD_MARGIN, 32'h000012ff, 0);
    check_plain_outputs();
    write_expect(GUARD_MARGIN, 32'h00003480, 4'h1, 0);
    plain[GUARD_MARGIN] = 32'h00001280;
    read_expect(GUARD_MARGIN, 32'h00001280, 0);
    check_plain_outputs();
    write_expect(GUARD_MARGIN, 32'h60, 4'hf, 0);
    plain[GUARD_MARGIN] = 32'h60;
    read_expect(GUARD_MARGIN, 32'h60, 0);
    check_plain_outputs();
  endtask

  // random writes with random strobes to every read/write and shadow register
  task automatic check_strobes(int count);
    logic [15:0] plain_addr[$] = '{
        OBS_CTRL,
        OBS_SETTLE,
        OBS_CDELAY,
        SOLVE_CTRL,
        SOLVE_MIN_DRIVE,
        SOLVE_COEF_BOUND,
        GUARD_MARGIN,
        GUARD_PWR_LIMIT,
        GUARD_SAT_LIMIT,
        GUARD_CLIP_LIMIT,
        DMA_ADDR,
        DMA_LEN,
        IRQ_ENABLE
    };
    for (int i = 0; i < count; i++) begin
      int pick = rnd_range(0, 11);
      logic [31:0] data = rnd();
      logic [3:0] strb = 4'(rnd());
      logic [31:0] mask = strobe_mask(strb);
      if (pick < 4) begin
        logic [15:0] addr = plain_addr[rnd_range(0, plain_addr.size()-1)];
        logic [31:0] merged = ((plain[addr] & ~mask) | (data & mask)) & plain_mask(addr);
        bit refuse = (addr == SOLVE_CTRL) && (merged[1:0] == 2'd0);
        write_expect(addr, data, strb, refuse);
        if (!refuse) plain[addr] = merged;
        read_expect(addr, plain[addr], 0);
        check_plain_outputs();
      end else if (pick < 6) begin
        int stage = rnd_range(1, 4);
        logic [15:0] addr = stage == 1 ? CFR_THR1 : stage == 2 ? CFR_THR2 : stage == 3 ? CFR_WIN :
            CLIP_LEVEL;
        logic [31:0] old = stage == 1 ? {16'h0, sh_thr1} : stage == 2 ? {16'h0, sh_thr2} :
            stage == 3 ? {28'h0, sh_win} : {16'h0, sh_clip};
        logic [31:0] merged = (old & ~mask) | (data & mask);
        bit refuse = (stage == 3) && (merged[1:0] == 2'd3 || merged[3:2] == 2'd3);
        write_expect(addr, data, strb, refuse);
        if (!refuse) begin
          case (stage)
            1: sh_thr1 = merged[15:0];
            2: sh_thr2 = merged[15:0];
            3: sh_win = merged[3:0];
            default: sh_clip = merged[15:0];
          endcase
        end
        case (stage)
          1: read_expect(addr, {16'h0, sh_thr1}, 0);
          2: read_expect(addr, {16'h0, sh_thr2}, 0);
          3: read_expect(addr, {28'h0, sh_win}, 0);
          default: read_expect(addr, {16'h0, sh_clip}, 0);
        endcase
      end else if (pick < 8) begin
        int tap = rnd_range(0, TAPS - 1);
        bit second = rnd_bit();
        logic [15:0] addr = (second ? 16'h500 : 16'h400) + 16'(4 * tap);
        logic [31:0] old = {16'h0, second ? sh_pulse2[tap] : sh_pulse1[tap]};
        logic [31:0] merged = (old & ~mask) | (data & mask);
        write_expect(addr, data, strb, 0);
        if (second) sh_pulse2[tap] = merged[15:0];
        else sh_pulse1[tap] = merged[15:0];
        read_expect(addr, {16'h0, merged[15:0]}, 0);
      end else if (pick < 10) begin
        int chain = rnd_range(0, NUM_CHAINS - 1);
        logic [31:0] merged = ({27'h0, sh_ctrl[chain]} & ~mask) | (data & mask);
        write_expect(chain_addr(chain, CH_CTRL), data, strb, 0);
        sh_ctrl[chain] = merged[4:0];
        read_expect(chain_addr(chain, CH_CTRL), {27'h0, sh_ctrl[chain]}, 0);
      end else begin
        // steps up to 8 are taken, so a random step is refused about half of the time
        bit grid = rnd_bit();
        logic [15:0] addr = grid ? TEMP_GRID : TEMP_HYST;
        logic [31:0] merged = ((grid ? sh_grid : sh_hyst) & ~mask) | (data & mask);
        bit refuse;
        merged = merged & (grid ? 32'h000f0fff : 32'h00000fff);
        refuse = grid && merged[19:16] > 4'd8;
        write_expect(addr, data, strb, refuse);
        if (!refuse && grid) sh_grid = merged;
        if (!refuse && !grid) sh_hyst = merged;
        read_expect(addr, grid ? sh_grid : sh_hyst, 0);
      end
    end
    commit_now(16'h0101);
  endtask

  // constrained-random neighbor offsets, dpd state in both copies
  task automatic check_env(int count);
    int accepted = 0;
    int refused = 0;
    for (int i = 0; i < count; i++) begin
      int chain = rnd_range(0, NUM_CHAINS - 1);
      int choice = rnd_range(0, 11);
      if (choice == 0) begin
        logic [3:0] ctrl = {1'b0, rnd_range(0, 2) == 0, 2'b01};
        write_expect(chain_addr(chain, CH_CTRL), {28'h0, ctrl}, 4'h1, 0);
        sh_ctrl[chain] = ctrl;
      end else if (choice == 1) begin
        commit_now(16'(rnd()));
      end else begin
        int a = rnd_range(-8, 8);
        int b = rnd_range(-8, 8);
        logic [31:0] data;
        logic [3:0] strb = (rnd_range(0, 3) == 0) ? 4'(rnd()) : 4'hf;
        logic [31:0] merged;
        bit legal;
        if (rnd_range(0, 4) == 0) a = rnd_range(-16, 15);
        if (rnd_range(0, 5) == 0) b = -a;
        data   = {11'h0, 5'(b), 3'h0, 5'(a), 5'h0, 3'(rnd())};
        merged = (sh_env[chain] & ~strobe_mask(strb)) | (data & strobe_mask(strb));
        merged = merged & 32'h001f1f07;
        legal  = env_legal(chain, merged);
        write_expect(chain_addr(chain, CH_ENV), data, strb, !legal);
        if (legal) begin
          sh_env[chain] = merged;
          accepted++;
        end else begin
          refused++;
        end
        read_expect(chain_addr(chain, CH_ENV), sh_env[chain], 0);
      end
    end
    commit_now(16'h0202);
    for (int c = 0; c < NUM_CHAINS; c++) begin
      write_expect(chain_addr(c, CH_CTRL), 32'h1, 4'hf, 0);
      sh_ctrl[c] = 4'h1;
    end
    commit_now(16'h0203);
    if (accepted < count / 10 || refused < count / 10) begin
      fail($sformatf("env stimulus too narrow: %0d accepted, %0d refused", accepted, refused));
    end
  endtask

  // commit written, applied at the next strobe, held 136 cycles
  task automatic check_commit_timing();
    bit err;
    int done;
    int strobe;
    logic [31:0] value;

    write_expect(CFR_THR1, 32'h1234, 4'hf, 0);
    sh_thr1 = 16'h1234;
    write_expect(16'h400 + 16'(4 * 7), 32'h5a5a, 4'hf, 0);
    sh_pulse1[7] = 16'h5a5a;
    write_expect(chain_addr(NUM_CHAINS - 1, CH_CTRL), 32'hb, 4'hf, 0);
    sh_ctrl[NUM_CHAINS-1] = 4'hb;

    // strobes with nothing pending apply nothing
    commit_cycles.delete();
    bnd_cycles.delete();
    strobe = cyc + 3;
    strobe_at(strobe);
    tick(3);
    if (bnd_cycles.size() != 1 || bnd_cycles[0] != strobe + 1)
      fail("boundary not one cycle after strobe");
    if (commit_cycles.size() != 0) fail("commit applied with nothing pending");

    // a commit completing just before the strobe is applied at it
    commit_cycles.delete();
    pending_clear_cycles.delete();
    write_raw(COMMIT, 32'h0000abcd, 4'hf, err, done);
    if (err) fail("commit refused");
    commit_gen = 16'habcd;
    strobe = done + 1;
    strobe_at(strobe);
    read_expect(COMMIT, 32'habcd, 0);
    read_expect(COMMIT_STATUS, 32'h0001_abcd, 0);
    write_expect(CFR_THR1, 32'h4321, 4'hf, 1);
    write_expect(COMMIT, 32'h0000eeee, 4'hf, 1);
    read_expect(COMMIT, 32'habcd, 0);
    while (m_commit_pending) tick();
    tick(2);
    if (commit_cycles.size() != 1 || commit_cycles[0] != strobe + 1) begin
      fail($sformatf("commit strobe %0d applied at %p", strobe, commit_cycles));
    end
    if (pending_clear_cycles.size() != 1 || pending_clear_cycles[0] != strobe + HOLD) begin
      fail($sformatf("pending from strobe %0d cleared at %p", strobe, pending_clear_cycles));
    end
    read_value(IRQ_STATUS, value);
    if (value[4] !== 1'b1) fail("commit interrupt status not set");
    write_expect(IRQ_STATUS, 32'h10, 4'h1, 0);
    read_expect(COMMIT_STATUS, 32'h0000abcd, 0);
    read_expect(IRQ_STATUS, 32'h0, 0);

    // a commit completing in the strobe cycle waits for the following strobe
    write_expect(CFR_THR2, 32'h0777, 4'hf, 0);
    sh_thr2 = 16'h0777;
    commit_cycles.delete();
    pending_clear_cycles.delete();
    tick();
    strobe = cyc + 1;
    fork
      strobe_at(strobe);
      write_raw(COMMIT, 32'h00001111, 4'hf, err, done);
    join
    if (err || done != strobe)
      fail($sformatf("commit completed at %0d, strobe at %0d", done, strobe));
    commit_gen = 16'h1111;
    tick(20);
    if (commit_cycles.size() != 0) fail("commit applied in its own strobe cycle");
    if (m_commit_pending !== 1'b1) fail("commit not pending after its strobe");
    read_expect(COMMIT_STATUS, 32'h0001abcd, 0);
    read_expect(COMMIT, 32'h1111, 0);
    write_expect(CFR_WIN, 32'h0, 4'hf, 1);
    write_expect(16'h500, 32'h0, 4'hf, 1);
    write_expect(chain_addr(0, CH_ENV), 32'h00020300, 4'hf, 1);
    write_expect(OBS_CDELAY, 32'h12, 4'hf, 0);
    plain[OBS_CDELAY] = 32'h12;
    strobe = cyc + 5;
    strobe_at(strobe);
    while (m_commit_pending) tick();
    tick();
    if (commit_cycles.size() != 1 || commit_cycles[0] != strobe + 1)
      fail("second strobe did not apply");
    if (pending_clear_cycles.size() != 1 || pending_clear_cycles[0] != strobe + HOLD) begin
      fail("pending hold after the second strobe");
    end
    read_expect(COMMIT_STATUS, 32'h00001111, 0);
  endtask

  // pulse-table and shadow writes refused in every cycle of the pending window
  task automatic check_pending_window(int offset);
    bit err;
    int done;
    int commit_done;
    int strobe;
    int clear_at;
    int refused = 0;
    int accepted = 0;

    write_raw(COMMIT, 32'h00002222, 4'hf, err, commit_done);
    if (err) fail("commit refused");
    commit_gen = 16'h2222;
    strobe = cyc + 40;
    clear_at = strobe + HOLD;
    fork
      strobe_at(strobe);
      begin
        tick(offset);
        while (cyc < clear_at + 12) begin
          int tap = rnd_range(0, TAPS - 1);
          bit second = rnd_bit();
          int kind = (clear_at - cyc > 8 || cyc - clear_at > 2) ? rnd_range(0, 7) : 7;
          logic [15:0] data = 16'(rnd());
          logic [15:0] addr;
          bit expect_err;
          if (kind == 0) addr = CFR_THR1;
          else if (kind == 1) addr = chain_addr(rnd_range(0, NUM_CHAINS - 1), CH_CTRL);
          else addr = (second ? 16'h500 : 16'h400) + 16'(4 * tap);
          write_raw(addr, {16'h0, data}, 4'hf, err, done);
          expect_err = (done > commit_done) && (done < clear_at);
          if (err !== expect_err) begin
            fail($sformatf(
                 "write %h completing at %0d: err %0d, pending %0d..%0d",
                 addr,
                 done,
                 err,
                 commit_done + 1,
                 clear_at - 1
                 ));
          end
          if (err) refused++;
          else begin
            accepted++;
            if (kind == 0) sh_thr1 = data;
            else if (kind == 1) sh_ctrl[int'(addr[11:6])] = data[4:0];
            else if (second) sh_pulse2[tap] = data;
            else sh_pulse1[tap] = data;
          end
        end
      end
    join
    if (refused < 60 || accepted < 3) fail("pending window test too short");
    for (int k = 0; k < TAPS; k++) begin
      read_expect(16'h400 + 16'(4 * k), {16'h0, sh_pulse1[k]}, 0);
      read_expect(16'h500 + 16'(4 * k), {16'h0, sh_pulse2[k]}, 0);
    end
    commit_now(16'h2223);
  endtask

  task automatic check_commands();
    int pulses;
    bit err;
    int done;

    // dma commands
    write_expect(DMA_ADDR, 32'h1234567f, 4'hf, 0);
    plain[DMA_ADDR] = 32'h12345670;
    write_expect(DMA_LEN, 32'hff000145, 4'hf, 0);
    plain[DMA_LEN] = 32'h00000140;
    read_expect(DMA_ADDR, 32'h12345670, 0);
    read_expect(DMA_LEN, 32'h00000140, 0);
    pulses = dma_pulses;
    write_expect(DMA_CMD, 32'h00002d01, 4'hf, 0);
    tick(2);
    if (dma_pulses != pulses + 1 || dma_last_kind != 3'd1 || dma_last_chain != 6'd45 ||
        dma_last_addr != 32'h12345670 || dma_last_len != 24'h000140) begin
      fail("dma image command");
    end
    write_expect(DMA_CMD, 32'h00000102, 4'hf, 0);
    tick(2);
    if (dma_pulses != pulses + 2 || dma_last_kind != 3'd2 || dma_last_chain[0] != 1'b1) begin
      fail("dma capture command");
    end
    write_expect(DMA_CMD, 32'h00000100, 4'hf, 1);
    write_expect(DMA_CMD, 32'h00000003, 4'he, 1);
    s_dma_level = 3'd4;
    write_expect(DMA_CMD, 32'h00000003, 4'hf, 1);
    tick(2);
    if (dma_pulses != pulses + 2) fail("refused dma command was queued");

    // with one free entry, a command written right behind another is refused
    s_dma_level = 3'd3;
    write_expect(DMA_CMD, 32'h00000003, 4'hf, 0);
    write_expect(DMA_CMD, 32'h00000003, 4'hf, 1);
    tick(2);
    if (dma_pulses != pulses + 3) fail("second command into the last free entry");
    write_expect(DMA_CMD, 32'h00000003, 4'hf, 0);
    tick(2);
    if (dma_pulses != pulses + 4) fail("command into the last free entry after the first arrived");
    s_dma_level = 3'd0;

    // dma status passes through
    s_dma_level = 3'd4;
    s_dma_busy = 1'b1;
    s_dma_error = 1'b1;
    s_dma_done_count = 8'h9c;
    read_expect(DMA_STATUS, 32'h9c010104, 0);
    s_dma_level = 3'd0;
    s_dma_busy = 1'b0;
    s_dma_error = 1'b0;
    s_dma_done_count = 8'h0;

    // chain commands
    pulses = cmd_pulses;
    s_cmd_init_ready = 1'b1;
    write_expect(chain_addr(NUM_CHAINS - 1, CH_CMD), 32'hf, 4'hf, 0);
    tick(2);
    if (cmd_pulses != pulses + 1 || cmd_last_chain != 6'(NUM_CHAINS - 1) || cmd_last_bits != 6'hf) begin
      fail("chain command");
    end
    s_cmd_init_ready = 1'b0;
    write_expect(chain_addr(0, CH_CMD), 32'h1, 4'hf, 1);
    write_expect(chain_addr(0, CH_CMD), 32'h9, 4'hf, 1);
    tick(2);
    if (cmd_pulses != pulses + 1) fail("refused init was issued");
    write_expect(chain_addr(1 % NUM_CHAINS, CH_CMD), 32'ha, 4'hf, 0);
    write_expect(chain_addr(1 % NUM_CHAINS, CH_CMD), 32'h1, 4'he, 0);
    tick(2);
    if (cmd_pulses != pulses + 3 || cmd_last_bits != 6'h0) fail("chain command without init");
    s_cmd_init_ready = 1'b1;

    // with three inits queued in the builder, an init written right behind another is refused,
    // and one written after the first has left the register file is counted by the level alone
    s_cmd_init_level = 3'd3;
    pulses = cmd_pulses;
    write_expect(chain_addr(0, CH_CMD), 32'h1, 4'hf, 0);
    write_expect(chain_addr(1 % NUM_CHAINS, CH_CMD), 32'h1, 4'hf, 1);
    tick(2);
    if (cmd_pulses != pulses + 1) fail("second init into the last free entry");
    write_expect(chain_addr(1 % NUM_CHAINS, CH_CMD), 32'h1, 4'hf, 0);
    tick(2);
    if (cmd_pulses != pulses + 2) fail("init counted by the level alone");
    s_cmd_init_level = 3'd4;
    write_expect(chain_addr(0, CH_CMD), 32'h1, 4'hf, 1);
    s_cmd_init_level = 3'd0;

    // chain commands are served while a commit is pending
    write_raw(COMMIT, 32'h00003333, 4'hf, err, done);
    commit_gen = 16'h3333;
    write_expect(chain_addr(0, CH_CMD), 32'h4, 4'hf, 0);
    write_expect(DMA_CMD, 32'h00000003, 4'hf, 0);
    write_expect(GUARD_MARGIN, 32'h0344, 4'hf, 0);
    plain[GUARD_MARGIN] = 32'h0344;
    read_expect(GUARD_MARGIN, 32'h0344, 0);
    if (m_guard_margin !== 8'h44 || m_guard_floor !== 8'h03)
      fail("GUARD_MARGIN not live while a commit is pending");
    strobe_at(cyc + 2);
    while (m_commit_pending) tick();
  endtask

  // chain status words through the status port
  task automatic check_status_port();
    logic [31:0] rdata;
    bit err;
    int waits;
    int done;
    int reads;
    int clears;
    for (int i = 0; i < 40; i++) begin
      int chain = rnd_range(0, NUM_CHAINS - 1);
      int word = rnd_range(3, 10);
      bit write = (word != 3 && word != 4 && word != 8) && rnd_bit();
      stat_latency = rnd_range(1, 5);
      reads = stat_requests;
      clears = stat_clears;
      apb(write, chain_addr(chain, word), rnd(), 4'(rnd()), rdata, err, waits, done);
      if (err) fail("status word refused");
      if (waits > STAT_WAIT_MAX) fail($sformatf("status word took %0d wait states", waits));
      if (write) begin
        if (stat_clears != clears + 1 || stat_requests != reads) fail("counter clear not issued");
        if (rdata !== 32'h0) fail("clear returned data");
      end else begin
        if (stat_requests != reads + 1 || stat_clears != clears) fail("status read not issued");
        if (rdata !== stat_value) fail($sformatf("status read %h, expected %h", rdata, stat_value));
      end
      if (stat_last_chain != 6'(chain) || stat_last_word != 4'(word)) fail("status chain or word");
    end
    stat_latency = 3;
  endtask

  task automatic check_interrupts();
    logic [31:0] value;
    logic [NUM_CHAINS-1:0] faults;
    logic [63:0] wide;

    // raw events set status, the commit bit of the port is ignored
    write_expect(IRQ_ENABLE, 32'h0, 4'hf, 0);
    plain[IRQ_ENABLE] = 32'h0;
    write_expect(IRQ_STATUS, 32'hff, 4'hf, 0);
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      s_irq_event = 9'(1 << bit_index);
      if (bit_index == 2) begin
        psel = 1'b1;
        penable = 1'b0;
        pwrite = 1'b0;
        paddr = IRQ_RAW;
        tick();
        s_irq_event = 9'h0;
        penable = 1'b1;
        while (!pready) tick();
        if (prdata !== 32'h4) fail("raw event not seen");
        tick();
        psel = 1'b0;
        penable = 1'b0;
      end else begin
        tick();
        s_irq_event = 9'h0;
      end
    end
    read_expect(IRQ_STATUS, 32'hef, 0);
    if (irq !== 1'b0) fail("interrupt with nothing enabled");
    write_expect(IRQ_ENABLE, 32'h20, 4'hf, 0);
    plain[IRQ_ENABLE] = 32'h20;
    tick(2);
    if (irq !== 1'b1) fail("enabled status does not raise the interrupt");
    write_expect(IRQ_STATUS, 32'h20, 4'he, 0);
    read_expect(IRQ_STATUS, 32'hef, 0);
    write_expect(IRQ_STATUS, 32'h21, 4'h1, 0);
    read_expect(IRQ_STATUS, 32'hce, 0);
    tick(2);
    if (irq !== 1'b0) fail("interrupt stays after clear");

    // the renewal cause raises the interrupt alone and clears alone
    write_expect(IRQ_ENABLE, 32'h80, 4'hf, 0);
    plain[IRQ_ENABLE] = 32'h80;
    tick(2);
    if (irq !== 1'b1) fail("enabled renewal status does not raise the interrupt");
    write_expect(IRQ_STATUS, 32'h80, 4'h1, 0);
    read_expect(IRQ_STATUS, 32'h4e, 0);
    tick(2);
    if (irq !== 1'b0) fail("interrupt stays after the renewal clear");
    s_irq_event = 9'h80;
    tick();
    s_irq_event = 9'h0;
    read_expect(IRQ_STATUS, 32'hce, 0);
    if (irq !== 1'b1) fail("renewal event does not raise the enabled interrupt");

    // an event held through the clear wins
    s_irq_event = 9'h80;
    write_expect(IRQ_STATUS, 32'hff, 4'hf, 0);
    s_irq_event = 9'h0;
    read_expect(IRQ_STATUS, 32'h80, 0);
    write_expect(IRQ_STATUS, 32'hff, 4'hf, 0);
    read_expect(IRQ_STATUS, 32'h0, 0);
    write_expect(IRQ_ENABLE, 32'h0, 4'hf, 0);
    plain[IRQ_ENABLE] = 32'h0;

    // fault vector
    for (int i = 0; i < 4; i++) begin
      for (int c = 0; c < NUM_CHAINS; c++) faults[c] = rnd_bit();
      s_fault_vec = faults;
      wide = 64'(faults);
      read_expect(FAULT_LO, wide[31:0], 0);
      read_expect(FAULT_HI, wide[63:32], 0);
    end
    s_fault_vec = '0;
  endtask

  // grid and hysteresis under the commit, step refusal, byte strobes, TEMP_EN per chain
  task automatic check_temp_registers();
    bit err;
    int done;
    int strobe;
    int chain = NUM_CHAINS - 1;

    write_expect(TEMP_GRID, 32'hfff81234, 4'hf, 0);
    sh_grid = 32'h00080234;
    read_expect(TEMP_GRID, sh_grid, 0);
    write_expect(TEMP_GRID, 32'h00090000, 4'hf, 1);
    write_expect(TEMP_GRID, 32'h000f0000, 4'h4, 1);
    read_expect(TEMP_GRID, sh_grid, 0);

    // a byte write of the base keeps the step, and a step of 8 written alone is taken
    write_expect(TEMP_GRID, 32'h00ff0a5c, 4'h3, 0);
    sh_grid = 32'h00080a5c;
    read_expect(TEMP_GRID, sh_grid, 0);
    write_expect(TEMP_GRID, 32'h00000000, 4'h4, 0);
    sh_grid = 32'h00000a5c;
    write_expect(TEMP_GRID, 32'h00080000, 4'h4, 0);
    sh_grid = 32'h00080a5c;
    read_expect(TEMP_GRID, sh_grid, 0);

    // a hysteresis of 0 reads back as 0 and is used as 1
    write_expect(TEMP_HYST, 32'hffff_f000, 4'hf, 0);
    sh_hyst = 32'h0;
    read_expect(TEMP_HYST, 32'h0, 0);
    write_expect(chain_addr(chain, CH_CTRL), 32'h11, 4'hf, 0);
    sh_ctrl[chain] = 5'h11;
    read_expect(chain_addr(chain, CH_CTRL), 32'h11, 0);
    if (m_ch_temp_en[chain] !== ac_ctrl[chain][4]) fail("shadow write reached the active copy");

    // refused while the commit is pending, active from the boundary on
    write_raw(COMMIT, 32'h00005151, 4'hf, err, done);
    if (err) fail("commit refused");
    commit_gen = 16'h5151;
    write_expect(TEMP_GRID, 32'h00010000, 4'hf, 1);
    write_expect(TEMP_HYST, 32'h00000001, 4'hf, 1);
    strobe = cyc + 3;
    strobe_at(strobe);
    tick();
    if (m_temp_hyst !== 12'd1 || m_temp_base !== 12'ha5c || m_temp_step !== 4'd8 ||
        m_ch_temp_en[chain] !== 1'b1) begin
      fail("temperature settings not active after the commit");
    end
    write_expect(TEMP_HYST, 32'h00000123, 4'hf, 1);
    while (m_commit_pending) tick();
    read_expect(TEMP_GRID, sh_grid, 0);
    read_expect(TEMP_HYST, 32'h0, 0);

    // back to the reset values
    write_expect(TEMP_GRID, TEMP_GRID_RESET, 4'hf, 0);
    sh_grid = TEMP_GRID_RESET;
    write_expect(TEMP_HYST, TEMP_HYST_RESET, 4'hf, 0);
    sh_hyst = TEMP_HYST_RESET;
    write_expect(chain_addr(chain, CH_CTRL), 32'h1, 4'hf, 0);
    sh_ctrl[chain] = 5'h1;
    commit_now(16'h5152);
  endtask

  // table commands carry chain and point, kinds 0, 6 and 7 are refused
  task automatic check_dma_kinds();
    int pulses = dma_pulses;
    write_expect(DMA_CMD, 32'h00052a04, 4'hf, 0);
    tick(2);
    if (dma_pulses != pulses + 1 || dma_last_kind != 3'd4 || dma_last_chain != 6'd42 ||
        dma_last_point != 3'd5) begin
      fail("dma table load command");
    end
    write_expect(DMA_CMD, 32'h00070305, 4'hf, 0);
    tick(2);
    if (dma_pulses != pulses + 2 || dma_last_kind != 3'd5 || dma_last_chain != 6'd3) begin
      fail("dma table export command");
    end
    write_expect(DMA_CMD, 32'h00000006, 4'hf, 1);
    write_expect(DMA_CMD, 32'h00000007, 4'hf, 1);
    write_expect(DMA_CMD, 32'h0000000f, 4'hf, 1);
    write_expect(DMA_CMD, 32'h00000008, 4'hf, 1);
    write_expect(DMA_CMD, 32'h00030004, 4'he, 1);
    tick(2);
    if (dma_pulses != pulses + 2) fail("refused dma kind was queued");
  endtask

  // busy flag of the table, raised a few cycles after each SAVE pulse as the table does
  bit save_model = 1'b0;
  int save_busy_len = 30;

  initial begin
    forever begin
      @(negedge clk);
      if (save_model && rst_n && m_cmd_valid && m_cmd_bits[CMD_SAVE]) begin
        fork
          begin
            tick(2);
            s_save_busy = 1'b1;
            tick(save_busy_len);
            s_save_busy = 1'b0;
          end
        join_none
      end
    end
  end

  // SAVE refused while the table is busy or the active bank is not valid and judged
  task automatic check_save();
    int pulses;
    int chain = NUM_CHAINS - 1;
    int other = 0;
    save_model = 1'b1;

    // valid and judged both needed, for the chain written
    for (int state = 0; state < 4; state++) begin
      s_ch_active_valid = '1;
      s_ch_judged = '1;
      s_ch_active_valid[chain] = state[0];
      s_ch_judged[chain] = state[1];
      tick(3);
      pulses = cmd_pulses;
      write_expect(chain_addr(chain, CH_CMD), 32'h00000310, 4'hf, state != 3);
      tick(2);
      if (state == 3) begin
        if (cmd_pulses != pulses + 1 || cmd_last_bits != 6'h10 || cmd_last_point != 3'd3 ||
            cmd_last_chain != 6'(chain)) begin
          fail("accepted SAVE not issued with its point");
        end
        tick(save_busy_len + 12);
      end else if (cmd_pulses != pulses) begin
        fail("refused SAVE was issued");
      end
      write_expect(chain_addr(other, CH_CMD), 32'h00000010, 4'hf, 0);
      tick(save_busy_len + 12);
    end
    s_ch_active_valid = '1;
    s_ch_judged = '1;
    tick(2);

    // a SAVE right behind another, before the busy flag arrives, is refused
    pulses = cmd_pulses;
    write_expect(chain_addr(chain, CH_CMD), 32'h00000710, 4'hf, 0);
    write_expect(chain_addr(other, CH_CMD), 32'h00000010, 4'hf, 1);
    tick(4);
    write_expect(chain_addr(other, CH_CMD), 32'h00000010, 4'hf, 1);
    if (!s_save_busy) fail("busy model not running");
    write_expect(chain_addr(other, CH_CMD), 32'h00000030, 4'hf, 1);

    // other commands are served while a SAVE runs, and a refused write issues nothing
    write_expect(chain_addr(other, CH_CMD), 32'h00000020, 4'hf, 0);
    write_expect(chain_addr(other, CH_CMD), 32'h00000004, 4'hf, 0);
    tick(2);
    if (cmd_pulses != pulses + 3 || cmd_last_bits != 6'h04) fail("commands around a busy SAVE");
    tick(save_busy_len + 12);
    write_expect(chain_addr(other, CH_CMD), 32'h00000210, 4'hf, 0);
    tick(2);
    if (cmd_pulses != pulses + 4 || cmd_last_point != 3'd2 || cmd_last_chain != 6'(other)) begin
      fail("SAVE after the busy flag dropped");
    end
    tick(save_busy_len + 12);

    // busy held high from outside, and INIT with SAVE refused as one write
    save_model  = 1'b0;
    s_save_busy = 1'b1;
    tick(2);
    write_expect(chain_addr(chain, CH_CMD), 32'h00000010, 4'hf, 1);
    write_expect(chain_addr(chain, CH_CMD), 32'h00000020, 4'h1, 0);
    s_save_busy = 1'b0;
    s_cmd_init_ready = 1'b0;
    tick(2);
    pulses = cmd_pulses;
    write_expect(chain_addr(chain, CH_CMD), 32'h00000011, 4'hf, 1);
    write_expect(chain_addr(chain, CH_CMD), 32'h00000011, 4'he, 0);
    tick(2);
    if (cmd_pulses != pulses + 1 || cmd_last_bits != 6'h0) fail("strobed-off command bits issued");
    s_cmd_init_ready = 1'b1;
    tick(10);
  endtask

  // CH_TEMP and CH_TSTAT come from the table's words of the chain
  task automatic check_temp_status();
    logic [31:0] rdata;
    bit err;
    int waits;
    int done;
    int requests = stat_requests + stat_clears;
    for (int i = 0; i < 40; i++) begin
      int chain = rnd_range(0, NUM_CHAINS - 1);
      bit tstat = rnd_bit();
      logic [31:0] expect_data;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        s_ch_temp[32*c+:32]  = rnd();
        s_ch_tstat[32*c+:32] = rnd();
      end
      expect_data = tstat ? s_ch_tstat[32*chain+:32] : s_ch_temp[32*chain+:32];
      apb(1'b0, chain_addr(chain, tstat ? CH_TSTAT : CH_TEMP), 32'h0, 4'h0, rdata, err, waits,
          done);
      if (err || rdata !== expect_data) begin
        fail($sformatf(
             "chain %0d word %0d read %h err %0d, expected %h",
             chain,
             tstat ? CH_TSTAT : CH_TEMP,
             rdata,
             err,
             expect_data
             ));
      end
      if (waits > STAT_WAIT_MAX) fail($sformatf("temperature word took %0d wait states", waits));
    end
    if (stat_requests + stat_clears != requests) fail("temperature word reached the status port");
    for (int c = 0; c < NUM_CHAINS; c++) begin
      s_ch_temp[32*c+:32]  = 32'h00800800;
      s_ch_tstat[32*c+:32] = 32'h0;
    end
  endtask

  // TEMP_HOLD is bit 8 of the status, enable and raw registers
  task automatic check_irq_temp_hold();
    logic [31:0] value;
    write_expect(IRQ_STATUS, 32'h1ff, 4'hf, 0);
    read_expect(IRQ_STATUS, 32'h0, 0);
    write_expect(IRQ_ENABLE, 32'hffff_ff00, 4'h2, 0);
    plain[IRQ_ENABLE] = 32'h100;
    read_expect(IRQ_ENABLE, 32'h100, 0);
    tick(2);
    if (irq !== 1'b0) fail("interrupt without a hold");

    // the raw register shows the event in its own cycle
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = IRQ_RAW;
    s_irq_event = 9'h100;
    tick();
    s_irq_event = 9'h0;
    penable = 1'b1;
    while (!pready) tick();
    if (prdata !== 32'h100) fail($sformatf("raw hold event read %h", prdata));
    tick();
    psel = 1'b0;
    penable = 1'b0;
    read_expect(IRQ_STATUS, 32'h100, 0);
    tick(2);
    if (irq !== 1'b1) fail("enabled hold does not raise the interrupt");

    // only a write of bit 8 in byte 1 clears it
    write_expect(IRQ_STATUS, 32'h1ff, 4'h1, 0);
    read_expect(IRQ_STATUS, 32'h100, 0);
    write_expect(IRQ_STATUS, 32'h100, 4'h2, 0);
    read_expect(IRQ_STATUS, 32'h0, 0);
    tick(2);
    if (irq !== 1'b0) fail("interrupt stays after the hold clear");
    write_expect(IRQ_ENABLE, 32'h0, 4'hf, 0);
    plain[IRQ_ENABLE] = 32'h0;
  endtask

  // every acquisition count, with the other fields kept
  task automatic check_solve_acq();
    for (int acq = 0; acq < 8; acq++) begin
      logic [31:0] value = {5'h0, 3'(acq), 3'h0, 5'd20, 3'h0, 5'h0c, 6'h0, 2'd3};
      write_expect(SOLVE_CTRL, value, 4'hf, 0);
      plain[SOLVE_CTRL] = value;
      read_expect(SOLVE_CTRL, value, 0);
      if (m_solve_acq !== 3'(acq)) fail($sformatf("acquisition count %0d not on its output", acq));
    end

    // a byte write of bits 31:24 changes the count alone
    write_expect(SOLVE_CTRL, 32'hff000000, 4'h8, 0);
    plain[SOLVE_CTRL] = (plain[SOLVE_CTRL] & 32'h00ffffff) | 32'h07000000;
    read_expect(SOLVE_CTRL, plain[SOLVE_CTRL], 0);
    check_plain_outputs();
    write_expect(SOLVE_CTRL, 32'h02181001, 4'hf, 0);
    plain[SOLVE_CTRL] = 32'h02181001;
    check_plain_outputs();
  endtask

  // A transfer offered when reset begins is neither completed in that cycle
  // nor later in reset, and one offered in the first cycle after reset is
  // answered as usual.
  task automatic check_reset_handshake();
    int waits;
    int dma_before;

    // reset falls in the cycle in which a read would complete
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = ID;
    tick();
    penable = 1'b1;
    waits   = 0;
    while (!pready && waits < 50) begin
      tick();
      waits++;
    end
    if (!pready) fail("read before reset never completed");
    rst_n = 1'b0;
    #1;
    if (pready !== 1'b0) fail("pready high in the first cycle of reset");

    // a write held through reset is not taken
    pwrite = 1'b1;
    paddr  = OBS_SETTLE;
    pwdata = 32'h0000abcd;
    pstrb  = 4'hf;
    for (int i = 0; i < 4; i++) begin
      tick();
      if (pready !== 1'b0) fail($sformatf("pready high in cycle %0d of reset", i + 1));
      #1;
      if (pready !== 1'b0) fail($sformatf("pready high after edge %0d of reset", i + 1));
    end
    psel    = 1'b0;
    penable = 1'b0;
    model_reset();
    pending_seen = 1'b0;

    // setup phase in the first cycle after reset, a dma command with an empty queue
    rst_n = 1'b1;
    dma_before = dma_pulses;
    write_expect(DMA_CMD, 32'h00000001, 4'hf, 0);
    tick(2);
    if (dma_pulses != dma_before + 1) fail("dma command in the first cycle after reset not queued");
    write_expect(OBS_SETTLE, 32'h0000beef, 4'hf, 0);
    plain[OBS_SETTLE] = 32'h0000beef;
    read_expect(OBS_SETTLE, 32'h0000beef, 0);
    check_plain_outputs();
    check_reset_values_after_settle();
  endtask

  task automatic check_reset_values_after_settle();
    write_expect(OBS_SETTLE, 32'd1024, 4'hf, 0);
    plain[OBS_SETTLE] = 32'd1024;
    check_reset_values();
  endtask

  // reset during a transfer and with a commit pending
  task automatic check_reset_mid_traffic();
    bit err;
    int done;
    logic [31:0] rdata;
    int waits;
    int dma_before;
    int cmd_before;

    write_expect(CLIP_LEVEL, 32'h0123, 4'hf, 0);
    write_expect(OBS_SETTLE, 32'h77, 4'hf, 0);
    write_raw(COMMIT, 32'h00004444, 4'hf, err, done);
    fork
      apb(1'b1, chain_addr(0, CH_ENV), 32'h00020300, 4'hf, rdata, err, waits, done);
      begin
        tick(2);
        rst_n = 1'b0;
      end
    join
    tick();
    for (int i = 0; i < 4; i++) begin
      if (pready !== 1'b0 || irq !== 1'b0 || m_commit_pending !== 1'b0)
        fail("outputs during reset");
      tick();
    end
    model_reset();
    pending_seen = 1'b0;
    dma_before = dma_edge_pulses;
    cmd_before = cmd_edge_pulses;

    // first access in the first cycle after reset
    rst_n = 1'b1;
    read_expect(ID, 32'h47440001, 0);
    check_no_command(dma_before, cmd_before, "reset during a transfer");
    check_reset_values();

    rst_n = 1'b0;
    tick(3);
    dma_before = dma_edge_pulses;
    cmd_before = cmd_edge_pulses;
    rst_n = 1'b1;
    write_expect(OBS_SETTLE, 32'h55, 4'hf, 0);
    check_no_command(dma_before, cmd_before, "short reset");
    plain[OBS_SETTLE] = 32'h55;
    read_expect(OBS_SETTLE, 32'h55, 0);
    check_plain_outputs();
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) rng_state = rng_state ^ seed;
    if (rng_state == 0) rng_state = 1;
    pprot = 3'h0;
    pwrite = 1'b0;
    paddr = 16'h0;
    pwdata = 32'h0;
    pstrb = 4'h0;
    s_cmd_init_ready = 1'b1;
    s_cmd_init_level = 3'd0;
    s_dma_level = 3'd0;
    s_dma_busy = 1'b0;
    s_dma_error = 1'b0;
    s_dma_done_count = 8'h0;
    s_irq_event = 9'h0;
    s_fault_vec = '0;
    s_save_busy = 1'b0;
    s_ch_active_valid = '1;
    s_ch_judged = '1;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      s_ch_temp[32*c+:32]  = 32'h00800800;
      s_ch_tstat[32*c+:32] = 32'h0;
    end
    apply_reset(4);
    rst_n = 1'b1;

    // first access in the first cycle after reset
    read_expect(ID, 32'h47440001, 0);
    check_no_command(0, 0, "first reset");
    check_active = 1'b1;
    check_reset_values();
    check_access_rules();
    check_guard_floor();
    check_strobes(300);
    check_commit_timing();
    check_pending_window(0);
    check_pending_window(1);
    check_env(NUM_CHAINS == 4 ? 400 : 120);
    check_commands();
    check_status_port();
    check_interrupts();
    check_solve_acq();
    check_temp_registers();
    check_dma_kinds();
    check_save();
    check_temp_status();
    check_irq_temp_hold();
    check_shape();
    check_active = 1'b0;
    check_reset_handshake();
    check_reset_mid_traffic();
    tick(4);
    if (load_accepts == 0) fail("no load announced");

    if (errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
