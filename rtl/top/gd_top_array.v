`include "gd_defs.vh"

module gd_top_array #(
    parameter NUM_CHAINS = `GD_NUM_CHAINS
) (
    input wire clk,
    input wire rst_n,

    // transmit streams
    input  wire                           s_tx_valid,
    input  wire [`GD_IQ_W*NUM_CHAINS-1:0] s_tx_data,
    output wire                           m_tx_valid,
    output wire [`GD_IQ_W*NUM_CHAINS-1:0] m_tx_data,

    // slot boundary and commit from the register file
    input wire s_bnd,
    input wire s_commit,

    // active cfr settings
    input wire [               15:0] s_cfr_thr1,
    input wire [               15:0] s_cfr_thr2,
    input wire [                1:0] s_cfr_win1,
    input wire [                1:0] s_cfr_win2,
    input wire [               15:0] s_clip_level,
    input wire [`GD_CPULSE_BITS-1:0] s_cpulse1,
    input wire [`GD_CPULSE_BITS-1:0] s_cpulse2,

    // active chain settings
    input wire [  NUM_CHAINS-1:0] s_ch_enable,
    input wire [  NUM_CHAINS-1:0] s_ch_cfr_en,
    input wire [  NUM_CHAINS-1:0] s_ch_dpd_en,
    input wire [3*NUM_CHAINS-1:0] s_ch_shift,
    input wire [6*NUM_CHAINS-1:0] s_ch_nbr_a,
    input wire [6*NUM_CHAINS-1:0] s_ch_nbr_b,
    input wire [  NUM_CHAINS-1:0] s_ch_env_changed,
    input wire [  NUM_CHAINS-1:0] s_mute,

    // lut builder
    input  wire                      s_bld_start,
    input  wire [   `GD_CHAIN_W-1:0] s_bld_chain,
    input  wire [`GD_BANK_GEN_W-1:0] s_bld_gen,
    input  wire                      s_bld_check,
    input  wire                      s_bld_wr_en,
    input  wire [  `GD_BRANCH_W-1:0] s_bld_wr_branch,
    input  wire [ `GD_LUT_IDX_W-1:0] s_bld_wr_entry,
    input  wire [`GD_LUT_WORD_W-1:0] s_bld_wr_data,
    input  wire                      s_bld_done,
    output wire                      m_bld_started,
    output wire                      m_bld_refused,
    output wire                      m_bld_stale,
    output wire [    NUM_CHAINS-1:0] m_bld_abort,

    // guard requests and bank state
    input  wire [               NUM_CHAINS-1:0] s_rollback_req,
    input  wire [               NUM_CHAINS-1:0] s_judge,
    input  wire [`GD_BANK_GEN_W*NUM_CHAINS-1:0] s_rollback_gen,
    input  wire [`GD_BANK_GEN_W*NUM_CHAINS-1:0] s_judge_gen,
    output wire [               NUM_CHAINS-1:0] m_stale,
    output wire [               NUM_CHAINS-1:0] m_rb_ack,
    output wire [               NUM_CHAINS-1:0] m_rb_refused,
    output wire [               NUM_CHAINS-1:0] m_swap,
    output wire [               NUM_CHAINS-1:0] m_rollback_done,
    output wire [   `GD_ROLES_W*NUM_CHAINS-1:0] m_roles,
    output wire [             3*NUM_CHAINS-1:0] m_role_valid,
    output wire [               NUM_CHAINS-1:0] m_judged,
    output wire [             2*NUM_CHAINS-1:0] m_shadow_state,
    output wire [               NUM_CHAINS-1:0] m_bld_replaced,
    output wire [               NUM_CHAINS-1:0] m_rb_pending,
    output wire [`GD_BANK_GEN_W*NUM_CHAINS-1:0] m_bank_gen,

    // actuator inputs and outputs for the capture
    output wire                           m_commit_env,
    output wire [         NUM_CHAINS-1:0] m_enable_out,
    output wire [         NUM_CHAINS-1:0] m_cfr_en,
    output wire [`GD_IQ_W*NUM_CHAINS-1:0] m_act_x,
    output wire [`GD_IQ_W*NUM_CHAINS-1:0] m_act_a,
    output wire [`GD_IQ_W*NUM_CHAINS-1:0] m_act_b,
    output wire [`GD_IQ_W*NUM_CHAINS-1:0] m_act_y,
    output wire [         NUM_CHAINS-1:0] m_act_clip,

    // events
    output wire [NUM_CHAINS-1:0] m_clip_hit,
    output wire [2*NUM_CHAINS-1:0] m_ovf,
    output wire [NUM_CHAINS-1:0] m_sat_hit,
    output wire [16*NUM_CHAINS-1:0] m_pwr,

    // cancellation energy read port
    input  wire [`GD_CHAIN_W-1:0] s_cancel_chain,
    output wire [           63:0] m_cancel
);

  localparam N = NUM_CHAINS;
  localparam IQ = `GD_IQ_W;
  localparam GEN_W = `GD_BANK_GEN_W;
  localparam CHAIN_W = `GD_CHAIN_W;
  localparam GROUP_SIZE = 8;
  localparam NUM_GROUPS = (NUM_CHAINS + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam CFR_SET_W = 16 + 16 + 2 + 2 + 16;
  localparam BLD_W = 1 + CHAIN_W + 1 + `GD_BRANCH_W + `GD_LUT_IDX_W + `GD_LUT_WORD_W + 1;

  // flag delays from the registered strobe (cycle t+1)
  localparam DLY_CFR = `GD_BND_ADVANCE;
  localparam DLY_ENV = `GD_BND_ADVANCE + `GD_LAT_CFR_ENV + `GD_LAT_NBR;
  localparam DLY_ACT = `GD_BND_ADVANCE + `GD_LAT_CFR_DATA + `GD_LAT_NBR;
  localparam DLY_NBR = DLY_ACT - 1;
  localparam DLY_OUT = DLY_ACT + `GD_LAT_ACT;

  // flags beside the samples, bits of one word
  localparam FLAG_NOTICE = 0;
  localparam FLAG_COMMIT_CFR = 1;
  localparam FLAG_VALID_IN = 2;
  localparam FLAG_BND_ENV = 3;
  localparam FLAG_COMMIT_ENV = 4;
  localparam FLAG_COMMIT_ACT = 5;
  localparam FLAG_BND_CFR = 6;
  localparam NUM_FLAGS = 7;

  // last stage of the reset tree, one for the shared registers, one per group and one per chain
  wire reset_n;
  wire [NUM_GROUPS-1:0] group_reset_n;
  wire [N-1:0] chain_reset_n;

  gd_reset_stage u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .m_rst_n(reset_n)
  );

  // input register, invalid cycles carry zero samples
  reg in_valid_reg;
  reg [IQ*N-1:0] in_data_reg;
  integer in_chain;

  always @(posedge clk) begin
    if (!reset_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_tx_valid;
    end
  end

  always @(posedge clk) begin
    for (in_chain = 0; in_chain < N; in_chain = in_chain + 1) begin
      if (!chain_reset_n[in_chain]) begin
        in_data_reg[IQ*in_chain+:IQ] <= {IQ{1'b0}};
      end else begin
        in_data_reg[IQ*in_chain+:IQ] <= s_tx_valid ? s_tx_data[IQ*in_chain+:IQ] : {IQ{1'b0}};
      end
    end
  end

  // Every flag that reaches the chains leaves its delay line one cycle early
  // and takes its last stage in a register of each group, so no register
  // drives more than one group.
  // the notice leaves the register file one cycle after the strobe
  wire notice_early = s_commit;
  wire commit_cfr_early;
  wire bnd_cfr_early;
  wire bnd_env_early;
  wire commit_env_early;
  wire commit_nbr;
  wire commit_act_early;
  wire commit_out;
  wire valid_out;
  wire commit_env;
  wire commit_act;

  gd_delay #(
      .WIDTH(1),
      .DELAY(DLY_CFR - 1),
      .RESET(1)
  ) u_dly_commit_cfr (
      .clk  (clk),
      .rst_n(reset_n),
      .d    (s_commit),
      .q    (commit_cfr_early)
  );

  gd_delay #(
      .WIDTH(1),
      .DELAY(DLY_CFR - 1),
      .RESET(1)
  ) u_dly_bnd_cfr (
      .clk  (clk),
      .rst_n(reset_n),
      .d    (s_bnd),
      .q    (bnd_cfr_early)
  );

  gd_delay #(
      .WIDTH(2),
      .DELAY(DLY_ENV - DLY_CFR),
      .RESET(1)
  ) u_dly_env (
      .clk  (clk),
      .rst_n(reset_n),
      .d    ({bnd_cfr_early, commit_cfr_early}),
      .q    ({bnd_env_early, commit_env_early})
  );

  gd_delay #(
      .WIDTH(1),
      .DELAY(DLY_NBR - DLY_ENV),
      .RESET(1)
  ) u_dly_nbr (
      .clk  (clk),
      .rst_n(reset_n),
      .d    (commit_env),
      .q    (commit_nbr)
  );

  assign commit_act_early = commit_nbr;

  gd_delay #(
      .WIDTH(1),
      .DELAY(DLY_OUT - DLY_ACT),
      .RESET(1)
  ) u_dly_out (
      .clk  (clk),
      .rst_n(reset_n),
      .d    (commit_act),
      .q    (commit_out)
  );

  gd_delay #(
      .WIDTH(1),
      .DELAY(`GD_LAT_CFR_DATA + `GD_LAT_NBR + `GD_LAT_ACT),
      .RESET(1)
  ) u_dly_valid_out (
      .clk  (clk),
      .rst_n(reset_n),
      .d    (in_valid_reg),
      .q    (valid_out)
  );

  wire [NUM_FLAGS-1:0] flags_early;

  assign flags_early[FLAG_NOTICE]     = notice_early;
  assign flags_early[FLAG_COMMIT_CFR] = commit_cfr_early;
  assign flags_early[FLAG_VALID_IN]   = s_tx_valid;
  assign flags_early[FLAG_BND_ENV]    = bnd_env_early;
  assign flags_early[FLAG_COMMIT_ENV] = commit_env_early;
  assign flags_early[FLAG_COMMIT_ACT] = commit_act_early;
  assign flags_early[FLAG_BND_CFR]    = bnd_cfr_early;

  // per group copies of the flags, the cfr settings and the builder writes
  reg [NUM_FLAGS-1:0] flags_reg[0:NUM_GROUPS-1];
  reg [CFR_SET_W-1:0] cfr_set_reg[0:NUM_GROUPS-1];
  reg [BLD_W-1:0] bld_reg[0:NUM_GROUPS-1];
  reg [GEN_W:0] bld_tag_reg[0:NUM_GROUPS-1];
  integer group_index;

  always @(posedge clk) begin
    for (group_index = 0; group_index < NUM_GROUPS; group_index = group_index + 1) begin
      if (!group_reset_n[group_index]) begin
        flags_reg[group_index] <= {NUM_FLAGS{1'b0}};
        bld_reg[group_index][BLD_W-1-:CHAIN_W+2] <= {(CHAIN_W + 2) {1'b0}};
        bld_reg[group_index][0] <= 1'b0;
      end else begin
        flags_reg[group_index] <= flags_early;
        bld_reg[group_index][BLD_W-1-:CHAIN_W+2] <= {s_bld_start, s_bld_chain, s_bld_wr_en};
        bld_reg[group_index][0] <= s_bld_done;
      end
      bld_reg[group_index][BLD_W-CHAIN_W-3:1] <= {s_bld_wr_branch, s_bld_wr_entry, s_bld_wr_data};
      bld_tag_reg[group_index] <= {s_bld_check, s_bld_gen};
      cfr_set_reg[group_index] <= {s_clip_level, s_cfr_win2, s_cfr_win1, s_cfr_thr2, s_cfr_thr1};
    end
  end

  // group zero's copy stands for the flags used outside the chains
  assign commit_env = flags_reg[0][FLAG_COMMIT_ENV];
  assign commit_act = flags_reg[0][FLAG_COMMIT_ACT];

  // working complex pulse tables, one copy per group
  wire [`GD_CPULSE_BITS*NUM_GROUPS-1:0] pulse1_work;
  wire [`GD_CPULSE_BITS*NUM_GROUPS-1:0] pulse2_work;

  genvar group;
  generate
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin : g_group
      gd_reset_stage u_reset (
          .clk    (clk),
          .rst_n  (rst_n),
          .m_rst_n(group_reset_n[group])
      );

      gd_cfr_pulse u_pulse (
          .clk     (clk),
          .rst_n   (group_reset_n[group]),
          .s_commit(flags_reg[group][FLAG_COMMIT_CFR]),
          .s_pulse1(s_cpulse1),
          .s_pulse2(s_cpulse2),
          .m_pulse1(pulse1_work[`GD_CPULSE_BITS*group+:`GD_CPULSE_BITS]),
          .m_pulse2(pulse2_work[`GD_CPULSE_BITS*group+:`GD_CPULSE_BITS])
      );
    end
  endgenerate

  // chain settings registered near use, working copies start from the reset values
  // (dpd enable and shift are registered inside gd_act)
  reg [N-1:0] enable_reg;
  reg [N-1:0] cfr_en_reg;

  always @(posedge clk) begin
    enable_reg <= s_ch_enable;
    cfr_en_reg <= s_ch_cfr_en;
  end

  // working enable at the neighbor tap and at the output
  reg     [N-1:0] enable_nbr_reg;
  reg     [N-1:0] enable_out_reg;
  integer         enable_chain;
  wire    [N-1:0] enable_nbr = commit_nbr ? enable_reg : enable_nbr_reg;
  wire    [N-1:0] enable_out = commit_out ? enable_reg : enable_out_reg;

  // reset value of CH_CTRL.ENABLE
  localparam ENABLE_RESET = 1'b1;

  always @(posedge clk) begin
    for (enable_chain = 0; enable_chain < N; enable_chain = enable_chain + 1) begin
      if (!chain_reset_n[enable_chain]) begin
        enable_nbr_reg[enable_chain] <= ENABLE_RESET;
        enable_out_reg[enable_chain] <= ENABLE_RESET;
      end else begin
        enable_nbr_reg[enable_chain] <= enable_nbr[enable_chain];
        enable_out_reg[enable_chain] <= enable_out[enable_chain];
      end
    end
  end

  // chain array
  wire [IQ*N-1:0] cfr_data;
  wire [`GD_ENV_W*N-1:0] cfr_env;
  wire [N-1:0] clip_hit;
  wire [64*N-1:0] cancel_sum;
  wire [N-1:0] live_nbr = enable_nbr & ~s_mute;

  reg [IQ*N-1:0] own_reg;
  reg [N-1:0] own_clip_reg;
  reg [IQ*N-1:0] nbr_a_reg;
  reg [IQ*N-1:0] nbr_b_reg;

  wire [IQ*N-1:0] act_data;
  wire [N-1:0] bank_started;
  wire [N-1:0] bank_refused;
  wire [N-1:0] bank_stale;
  reg [N-1:0] shadow_ready_reg;

  genvar chain;
  generate
    for (chain = 0; chain < N; chain = chain + 1) begin : g_chain
      localparam GROUP = chain / GROUP_SIZE;

      wire [NUM_FLAGS-1:0] flags = flags_reg[GROUP];
      wire [CFR_SET_W-1:0] cfr_set = cfr_set_reg[GROUP];
      wire [BLD_W-1:0] bld = bld_reg[GROUP];
      wire bld_start = bld[BLD_W-1];
      wire [CHAIN_W-1:0] bld_chain = bld[BLD_W-2-:CHAIN_W];
      wire bld_wr_en = bld[BLD_W-CHAIN_W-2];
      wire [`GD_BRANCH_W-1:0] bld_wr_branch = bld[BLD_W-CHAIN_W-3-:`GD_BRANCH_W];
      wire [`GD_LUT_IDX_W-1:0] bld_wr_entry = bld[`GD_LUT_WORD_W+`GD_LUT_IDX_W:`GD_LUT_WORD_W+1];
      wire [`GD_LUT_WORD_W-1:0] bld_wr_data = bld[`GD_LUT_WORD_W:1];
      wire bld_done = bld[0];
      wire [GEN_W:0] bld_tag = bld_tag_reg[GROUP];

      gd_reset_stage u_reset (
          .clk    (clk),
          .rst_n  (rst_n),
          .m_rst_n(chain_reset_n[chain])
      );

      gd_cfr u_cfr (
          .clk            (clk),
          .rst_n          (chain_reset_n[chain]),
          .s_valid        (flags[FLAG_VALID_IN]),
          .s_data         (in_data_reg[IQ*chain+:IQ]),
          .s_commit       (flags[FLAG_COMMIT_CFR]),
          .s_commit_notice(flags[FLAG_NOTICE]),
          .s_bnd          (flags[FLAG_BND_CFR]),
          .s_cfr_en       (cfr_en_reg[chain]),
          .s_thr1         (cfr_set[15:0]),
          .s_thr2         (cfr_set[31:16]),
          .s_win1         (cfr_set[33:32]),
          .s_win2         (cfr_set[35:34]),
          .s_clip_level   (cfr_set[51:36]),
          .s_pulse1       (pulse1_work[`GD_CPULSE_BITS*GROUP+:`GD_CPULSE_BITS]),
          .s_pulse2       (pulse2_work[`GD_CPULSE_BITS*GROUP+:`GD_CPULSE_BITS]),
          .m_data         (cfr_data[IQ*chain+:IQ]),
          .m_env          (cfr_env[`GD_ENV_W*chain+:`GD_ENV_W]),
          .m_clip_hit     (clip_hit[chain]),
          .m_ovf          (m_ovf[2*chain+:2]),
          .m_cancel       (cancel_sum[64*chain+:64])
      );

      // neighbor transport, one-hot select over the chains within reach
      wire    [CHAIN_W-1:0] index_a = s_ch_nbr_a[6*chain+:6];
      wire    [CHAIN_W-1:0] index_b = s_ch_nbr_b[6*chain+:6];
      reg     [     IQ-1:0] pick_a;
      reg     [     IQ-1:0] pick_b;
      integer               offset;
      integer               target;

      always @(*) begin
        pick_a = {IQ{1'b0}};
        pick_b = {IQ{1'b0}};
        for (offset = -8; offset <= 8; offset = offset + 1) begin
          target = (chain + offset + 8 * N) % N;
          if (offset != 0 && index_a == target[CHAIN_W-1:0]) begin
            pick_a = pick_a | (live_nbr[target] ? cfr_data[IQ*target+:IQ] : {IQ{1'b0}});
          end
          if (offset != 0 && index_b == target[CHAIN_W-1:0]) begin
            pick_b = pick_b | (live_nbr[target] ? cfr_data[IQ*target+:IQ] : {IQ{1'b0}});
          end
        end
      end

      // The actuator registers its own copy of these at its inputs, one cycle ahead of its
      // flags, so the copies here serve only the capture.
      always @(posedge clk) begin
        own_reg[IQ*chain+:IQ] <= cfr_data[IQ*chain+:IQ];
        own_clip_reg[chain] <= clip_hit[chain];
        nbr_a_reg[IQ*chain+:IQ] <= pick_a;
        nbr_b_reg[IQ*chain+:IQ] <= pick_b;
      end

      wire rd_en;
      wire [`GD_NUM_BRANCH*`GD_LUT_IDX_W-1:0] rd_idx;
      wire rd_bnd;
      wire [`GD_NUM_BRANCH*`GD_LUT_WORD_W-1:0] rd_data;
      wire rd_valid;
      wire [GEN_W-1:0] rd_gen;
      wire [GEN_W-1:0] out_gen;

      gd_act u_act (
          .clk         (clk),
          .rst_n       (chain_reset_n[chain]),
          .s_env       (cfr_env[`GD_ENV_W*chain+:`GD_ENV_W]),
          .s_env_bnd   (flags[FLAG_BND_ENV]),
          .s_env_commit(flags[FLAG_COMMIT_ENV]),
          .s_data      (cfr_data[IQ*chain+:IQ]),
          .s_nbr_a     (pick_a),
          .s_nbr_b     (pick_b),
          .s_commit    (flags[FLAG_COMMIT_ACT]),
          .s_dpd_en    (s_ch_dpd_en[chain]),
          .s_shift     (s_ch_shift[3*chain+:3]),
          .m_rd_en     (rd_en),
          .m_rd_idx    (rd_idx),
          .m_rd_bnd    (rd_bnd),
          .s_rd_data   (rd_data),
          .s_rd_valid  (rd_valid),
          .s_rd_gen    (rd_gen),
          .m_data      (act_data[IQ*chain+:IQ]),
          .m_gen       (out_gen),
          .m_sat_hit   (m_sat_hit[chain]),
          .m_pwr       (m_pwr[16*chain+:16])
      );

      wire selected = bld_chain == chain[CHAIN_W-1:0];

      gd_bank u_bank (
          .clk               (clk),
          .rst_n             (chain_reset_n[chain]),
          .s_rd_en           (rd_en),
          .s_rd_idx          (rd_idx),
          .s_rd_bnd          (rd_bnd),
          .m_rd_data         (rd_data),
          .m_rd_valid        (rd_valid),
          .m_rd_gen          (rd_gen),
          .s_build_start     (bld_start & selected),
          .s_build_gen       (bld_tag[GEN_W-1:0]),
          .s_build_check     (bld_tag[GEN_W]),
          .m_build_started   (bank_started[chain]),
          .m_build_refused   (bank_refused[chain]),
          .m_build_stale     (bank_stale[chain]),
          .s_wr_en           (bld_wr_en & selected),
          .s_wr_branch       (bld_wr_branch),
          .s_wr_entry        (bld_wr_entry),
          .s_wr_data         (bld_wr_data),
          .s_build_done      (bld_done & selected),
          .m_build_abort     (m_bld_abort[chain]),
          .s_rollback_req    (s_rollback_req[chain]),
          .m_rollback_ack    (m_rb_ack[chain]),
          .m_rollback_refused(m_rb_refused[chain]),
          .s_judge           (s_judge[chain]),
          .s_rollback_gen    (s_rollback_gen[GEN_W*chain+:GEN_W]),
          .s_judge_gen       (s_judge_gen[GEN_W*chain+:GEN_W]),
          .m_stale           (m_stale[chain]),
          .s_invalidate      (s_ch_env_changed[chain]),
          .m_swap            (m_swap[chain]),
          .m_rollback_done   (m_rollback_done[chain]),
          .m_roles           (m_roles[`GD_ROLES_W*chain+:`GD_ROLES_W]),
          .m_role_valid      (m_role_valid[3*chain+:3]),
          .m_judged          (m_judged[chain]),
          .m_shadow_state    (m_shadow_state[2*chain+:2]),
          .m_rb_pending      (m_rb_pending[chain]),
          .m_gen             (m_bank_gen[GEN_W*chain+:GEN_W])
      );

      // a build that starts over a ready shadow replaces its result
      always @(posedge clk) begin
        if (!chain_reset_n[chain]) begin
          shadow_ready_reg[chain] <= 1'b0;
        end else begin
          shadow_ready_reg[chain] <= m_shadow_state[2*chain+:2] == `GD_SHADOW_READY;
        end
      end

      assign m_bld_replaced[chain] = bank_started[chain] && shadow_ready_reg[chain];
    end
  endgenerate

  // The guard counts a slot by the samples at the actuator output, so the clip
  // flags wait there for their samples.
  gd_delay #(
      .WIDTH(N),
      .DELAY(`GD_LAT_NBR + `GD_LAT_ACT),
      .RESET(1)
  ) u_dly_clip (
      .clk  (clk),
      .rst_n(reset_n),
      .d    (clip_hit),
      .q    (m_clip_hit)
  );

  // output gating
  reg out_valid_reg;
  reg [IQ*N-1:0] out_data_reg;
  integer out_chain;

  always @(posedge clk) begin
    if (!reset_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= valid_out;
    end
  end

  always @(posedge clk) begin
    for (out_chain = 0; out_chain < N; out_chain = out_chain + 1) begin
      if (!chain_reset_n[out_chain]) begin
        out_data_reg[IQ*out_chain+:IQ] <= {IQ{1'b0}};
      end else begin
        out_data_reg[IQ*out_chain+:IQ] <= (valid_out && enable_out[out_chain] && !s_mute[out_chain]) ?
            act_data[IQ*out_chain+:IQ] : {IQ{1'b0}};
      end
    end
  end

  // gd_top closes the valid output from the first cycle of reset
  assign m_tx_valid = out_valid_reg;
  assign m_tx_data  = out_data_reg;

  // bank answers to the builder, returned one cycle later
  reg bld_started_reg;
  reg bld_refused_reg;
  reg bld_stale_reg;

  always @(posedge clk) begin
    if (!reset_n) begin
      bld_started_reg <= 1'b0;
      bld_refused_reg <= 1'b0;
      bld_stale_reg   <= 1'b0;
    end else begin
      bld_started_reg <= |bank_started;
      bld_refused_reg <= |bank_refused;
      bld_stale_reg   <= |bank_stale;
    end
  end

  assign m_bld_started = bld_started_reg;
  assign m_bld_refused = bld_refused_reg;
  assign m_bld_stale   = bld_stale_reg;

  assign m_commit_env  = commit_env;
  assign m_enable_out  = enable_out;
  assign m_cfr_en      = cfr_en_reg;
  assign m_act_x       = own_reg;
  assign m_act_a       = nbr_a_reg;
  assign m_act_b       = nbr_b_reg;
  assign m_act_y       = act_data;
  assign m_act_clip    = own_clip_reg;

  // cancellation energy read port
  gd_top_cancel #(
      .NUM_CHAINS(N)
  ) u_cancel (
      .clk    (clk),
      .rst_n  (reset_n),
      .s_sum  (cancel_sum),
      .s_chain(s_cancel_chain),
      .m_sum  (m_cancel)
  );

endmodule
