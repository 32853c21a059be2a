`include "gd_defs.vh"

module gd_guard #(
    parameter NUM_CHAINS = `GD_NUM_CHAINS,
    parameter NUM_OBS    = `GD_NUM_OBS
) (
    input wire clk,
    input wire rst_n,

    // slot timing and settings
    input wire        s_bnd,
    input wire [ 7:0] s_margin,
    // the register keeps five bits of the floor
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ 7:0] s_floor,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [31:0] s_pwr_limit,
    input wire [15:0] s_sat_limit,
    input wire [15:0] s_clip_limit,

    // per chain datapath events
    input wire [   NUM_CHAINS-1:0] s_clip_hit,
    input wire [   NUM_CHAINS-1:0] s_sat_hit,
    input wire [ 2*NUM_CHAINS-1:0] s_ovf,
    input wire [16*NUM_CHAINS-1:0] s_pwr,

    // verdict requests
    input  wire [               NUM_OBS-1:0] s_vrd_valid,
    input  wire [   `GD_CHAIN_W*NUM_OBS-1:0] s_vrd_chain,
    input  wire [`GD_BANK_GEN_W*NUM_OBS-1:0] s_vrd_gen,
    input  wire [     `GD_ERR_W*NUM_OBS-1:0] s_vrd_err,
    output wire [               NUM_OBS-1:0] m_vrd_ack,
    output wire [               NUM_OBS-1:0] m_vrd_go,

    // bank state
    input wire [`GD_BANK_GEN_W*NUM_CHAINS-1:0] s_ch_gen,
    input wire [   `GD_ROLES_W*NUM_CHAINS-1:0] s_roles,
    input wire [             3*NUM_CHAINS-1:0] s_role_valid,
    input wire [               NUM_CHAINS-1:0] s_judged,
    input wire [             2*NUM_CHAINS-1:0] s_shadow_state,
    input wire [               NUM_CHAINS-1:0] s_bld_replaced,
    input wire [               NUM_CHAINS-1:0] s_rb_pending,
    input wire [               NUM_CHAINS-1:0] s_swap,
    input wire [               NUM_CHAINS-1:0] s_rollback_done,
    input wire [               NUM_CHAINS-1:0] s_rb_ack,
    input wire [               NUM_CHAINS-1:0] s_rb_refused,
    input wire [               NUM_CHAINS-1:0] s_stale,
    input wire [               NUM_CHAINS-1:0] s_dpd_live,

    // scheduler state and events
    input wire [         NUM_CHAINS-1:0] s_in_flight,
    input wire [         NUM_CHAINS-1:0] s_faulted,
    input wire [            NUM_OBS-1:0] s_obs_done,
    input wire [            NUM_OBS-1:0] s_obs_abort,
    input wire [            NUM_OBS-1:0] s_ovr_fault,
    input wire [            NUM_OBS-1:0] s_renew,
    input wire [            NUM_OBS-1:0] s_renew_ovr,
    input wire [`GD_CHAIN_W*NUM_OBS-1:0] s_obs_chain,

    // solver and builder results
    input wire                   s_res_valid,
    input wire [`GD_CHAIN_W-1:0] s_res_chain,
    input wire [            2:0] s_res_code,
    input wire                   s_job_valid,
    input wire [`GD_CHAIN_W-1:0] s_job_chain,
    input wire [            1:0] s_job_kind,
    input wire                   s_job_ok,

    // software commands
    input wire                   s_cmd_valid,
    input wire [`GD_CHAIN_W-1:0] s_cmd_chain,
    input wire [            3:0] s_cmd_bits,

    // decisions
    output wire [               NUM_CHAINS-1:0] m_mute,
    output wire [               NUM_CHAINS-1:0] m_rollback_req,
    output wire [`GD_BANK_GEN_W*NUM_CHAINS-1:0] m_rollback_gen,
    output wire [               NUM_CHAINS-1:0] m_judge,
    output wire [`GD_BANK_GEN_W*NUM_CHAINS-1:0] m_judge_gen,
    output wire [               NUM_CHAINS-1:0] m_flag,
    output wire [               NUM_CHAINS-1:0] m_release,
    output wire [               NUM_CHAINS-1:0] m_fault_clear,
    output wire [               NUM_CHAINS-1:0] m_probation,
    output wire [                `GD_IRQ_W-1:0] m_irq_event,
    output wire [               NUM_CHAINS-1:0] m_fault_vec,

    // chain status read
    input  wire                   s_stat_req,
    input  wire                   s_stat_clear,
    input  wire [`GD_CHAIN_W-1:0] s_stat_chain,
    input  wire [            3:0] s_stat_word,
    output wire                   m_stat_ack,
    output wire [           31:0] m_stat_data,

    // metrics read for export
    input  wire                   s_met_req,
    input  wire [`GD_CHAIN_W-1:0] s_met_chain,
    output wire                   m_met_ack,
    output wire [          127:0] m_met_data
);
  localparam STAT_WORDS = 8;
  localparam STAT_INDEX_W = `GD_CHAIN_W + 3;
  localparam [3:0] WORD_FIRST = 4'd3;
  localparam MET_W = 128;

  localparam IRQ_W = `GD_IRQ_W;

  // chain command bits
  localparam CMD_ROLLBACK = 1;
  localparam CMD_CLEAR_FAULT = 3;

  genvar chain;
  genvar obs;
  integer                                 port;
  integer                                 index;

  reg     [`GD_BANK_GEN_W*NUM_CHAINS-1:0] gen_prev_reg;

  // status read request
  reg                                     stat_valid_reg;
  reg                                     stat_clear_reg;
  reg     [              `GD_CHAIN_W-1:0] stat_chain_reg;
  reg     [                          3:0] stat_word_reg;

  // metrics read request
  reg                                     met_valid_reg;
  reg     [              `GD_CHAIN_W-1:0] met_chain_reg;

  // interrupt events and fault vector
  reg     [                    IRQ_W-1:0] irq_event_reg;
  reg     [               NUM_CHAINS-1:0] fault_vec_reg;

  // per chain events decoded from the shared ports
  reg     [               NUM_CHAINS-1:0] obs_done_hit;
  reg     [               NUM_CHAINS-1:0] obs_abort_hit;
  reg     [               NUM_CHAINS-1:0] ovr_fault_hit;
  reg     [               NUM_CHAINS-1:0] renew_hit;
  reg     [               NUM_CHAINS-1:0] renew_ovr_hit;
  reg     [               NUM_CHAINS-1:0] vrd_done_hit;
  reg     [               NUM_CHAINS-1:0] vrd_stale_hit;
  reg     [               NUM_CHAINS-1:0] vrd_fail_hit;
  reg     [     `GD_ERR_W*NUM_CHAINS-1:0] vrd_err_hit;
  reg     [`GD_BANK_GEN_W*NUM_CHAINS-1:0] vrd_gen_hit;

  wire    [               NUM_CHAINS-1:0] gen_step;
  wire    [               NUM_CHAINS-1:0] mute;
  wire    [               NUM_CHAINS-1:0] mute_rise;
  wire    [               NUM_CHAINS-1:0] probation;
  wire    [     `GD_ERR_W*NUM_CHAINS-1:0] err_stored;
  wire    [ 32*STAT_WORDS*NUM_CHAINS-1:0] stat_view;
  wire    [         MET_W*NUM_CHAINS-1:0] met_view;
  wire    [             STAT_INDEX_W-1:0] stat_index;
  wire    [                          2:0] stat_slot;
  wire    [                  NUM_OBS-1:0] vrd_done;
  wire    [      `GD_CHAIN_W*NUM_OBS-1:0] vrd_chain;
  wire    [                  NUM_OBS-1:0] vrd_stale;
  wire    [                  NUM_OBS-1:0] vrd_fail;
  wire    [        `GD_ERR_W*NUM_OBS-1:0] vrd_err;
  wire    [   `GD_BANK_GEN_W*NUM_OBS-1:0] vrd_gen;
  wire                                    withheld;

  // generation steps of every chain
  always @(posedge clk) begin
    if (!rst_n) begin
      gen_prev_reg <= {(`GD_BANK_GEN_W * NUM_CHAINS) {1'b0}};
    end else begin
      gen_prev_reg <= s_ch_gen;
    end
  end

  // verdicts, one pipeline per observation input
  generate
    for (obs = 0; obs < NUM_OBS; obs = obs + 1) begin : g_verdict
      gd_guard_verdict #(
          .NUM_CHAINS(NUM_CHAINS)
      ) u_verdict (
          .clk         (clk),
          .rst_n       (rst_n),
          .s_margin    (s_margin),
          .s_floor     (s_floor[4:0]),
          .s_vrd_valid (s_vrd_valid[obs]),
          .s_vrd_chain (s_vrd_chain[`GD_CHAIN_W*obs+:`GD_CHAIN_W]),
          .s_vrd_gen   (s_vrd_gen[`GD_BANK_GEN_W*obs+:`GD_BANK_GEN_W]),
          .s_vrd_err   (s_vrd_err[`GD_ERR_W*obs+:`GD_ERR_W]),
          .m_vrd_ack   (m_vrd_ack[obs]),
          .m_vrd_go    (m_vrd_go[obs]),
          .s_err_stored(err_stored),
          .s_gen       (s_ch_gen),
          .s_gen_step  (gen_step),
          .s_probation (probation),
          .m_done      (vrd_done[obs]),
          .m_chain     (vrd_chain[`GD_CHAIN_W*obs+:`GD_CHAIN_W]),
          .m_stale     (vrd_stale[obs]),
          .m_fail      (vrd_fail[obs]),
          .m_err       (vrd_err[`GD_ERR_W*obs+:`GD_ERR_W]),
          .m_gen       (vrd_gen[`GD_BANK_GEN_W*obs+:`GD_BANK_GEN_W])
      );
    end
  endgenerate

  // observation and verdict events by chain
  always @* begin
    obs_done_hit  = {NUM_CHAINS{1'b0}};
    obs_abort_hit = {NUM_CHAINS{1'b0}};
    ovr_fault_hit = {NUM_CHAINS{1'b0}};
    renew_hit     = {NUM_CHAINS{1'b0}};
    renew_ovr_hit = {NUM_CHAINS{1'b0}};
    vrd_done_hit  = {NUM_CHAINS{1'b0}};
    vrd_stale_hit = {NUM_CHAINS{1'b0}};
    vrd_fail_hit  = {NUM_CHAINS{1'b0}};
    vrd_err_hit   = {(`GD_ERR_W * NUM_CHAINS) {1'b0}};
    vrd_gen_hit   = {(`GD_BANK_GEN_W * NUM_CHAINS) {1'b0}};
    for (port = 0; port < NUM_OBS; port = port + 1) begin
      for (index = 0; index < NUM_CHAINS; index = index + 1) begin
        if (s_obs_chain[`GD_CHAIN_W*port+:`GD_CHAIN_W] == index[`GD_CHAIN_W-1:0]) begin
          obs_done_hit[index]  = obs_done_hit[index] | s_obs_done[port];
          obs_abort_hit[index] = obs_abort_hit[index] | s_obs_abort[port];
          ovr_fault_hit[index] = ovr_fault_hit[index] | s_ovr_fault[port];
          renew_hit[index]     = renew_hit[index] | s_renew[port];
          renew_ovr_hit[index] = renew_ovr_hit[index] | (s_renew[port] & s_renew_ovr[port]);
        end
        if (vrd_done[port] && vrd_chain[`GD_CHAIN_W*port+:`GD_CHAIN_W] == index[`GD_CHAIN_W-1:0])
        begin
          vrd_done_hit[index] = 1'b1;
          vrd_stale_hit[index] = vrd_stale[port];
          vrd_fail_hit[index] = vrd_fail[port];
          vrd_err_hit[`GD_ERR_W*index+:`GD_ERR_W] = vrd_err[`GD_ERR_W*port+:`GD_ERR_W];
          vrd_gen_hit[`GD_BANK_GEN_W*index+:`GD_BANK_GEN_W] =
              vrd_gen[`GD_BANK_GEN_W*port+:`GD_BANK_GEN_W];
        end
      end
    end
  end

  // chain blocks
  generate
    for (chain = 0; chain < NUM_CHAINS; chain = chain + 1) begin : g_chain
      wire        rb_refused;
      wire        stale;
      wire        renewed;
      wire [ 2:0] result;
      wire [15:0] err_last;
      wire [31:0] clip_count;
      wire [31:0] sat_count;
      wire [31:0] ovf_count;
      wire [31:0] power;
      wire [31:0] updates;
      wire [31:0] obs_count;
      wire [31:0] status;

      assign gen_step[chain] = s_ch_gen[`GD_BANK_GEN_W*chain+:`GD_BANK_GEN_W] !=
          gen_prev_reg[`GD_BANK_GEN_W*chain+:`GD_BANK_GEN_W];

      gd_guard_chain u_chain (
          .clk            (clk),
          .rst_n          (rst_n),
          .s_bnd          (s_bnd),
          .s_pwr_limit    (s_pwr_limit),
          .s_sat_limit    (s_sat_limit),
          .s_clip_limit   (s_clip_limit),
          .s_clip_hit     (s_clip_hit[chain]),
          .s_sat_hit      (s_sat_hit[chain]),
          .s_ovf          (s_ovf[2*chain+:2]),
          .s_pwr          (s_pwr[16*chain+:16]),
          .s_role_valid   (s_role_valid[3*chain+:3]),
          .s_gen          (s_ch_gen[`GD_BANK_GEN_W*chain+:`GD_BANK_GEN_W]),
          .s_gen_step     (gen_step[chain]),
          .s_replaced     (s_bld_replaced[chain]),
          .s_rb_pending   (s_rb_pending[chain]),
          .s_swap         (s_swap[chain]),
          .s_rollback_done(s_rollback_done[chain]),
          .s_rb_ack       (s_rb_ack[chain]),
          .s_rb_refused   (s_rb_refused[chain]),
          .s_stale        (s_stale[chain]),
          .s_obs_done     (obs_done_hit[chain]),
          .s_obs_abort    (obs_abort_hit[chain]),
          .s_ovr_fault    (ovr_fault_hit[chain]),
          .s_renew        (renew_hit[chain]),
          .s_renew_ovr    (renew_ovr_hit[chain]),
          .s_vrd_done     (vrd_done_hit[chain]),
          .s_vrd_stale    (vrd_stale_hit[chain]),
          .s_vrd_fail     (vrd_fail_hit[chain]),
          .s_vrd_err      (vrd_err_hit[`GD_ERR_W*chain+:`GD_ERR_W]),
          .s_vrd_gen      (vrd_gen_hit[`GD_BANK_GEN_W*chain+:`GD_BANK_GEN_W]),
          .s_res_valid    (s_res_valid && s_res_chain == chain),
          .s_res_code     (s_res_code),
          .s_job_fail     (s_job_valid && !s_job_ok && s_job_chain == chain),
          .s_job_init     (s_job_valid && s_job_kind == `GD_JOB_INIT && s_job_chain == chain),
          .s_cmd_rollback (s_cmd_valid && s_cmd_bits[CMD_ROLLBACK] && s_cmd_chain == chain),
          .s_cmd_clear    (s_cmd_valid && s_cmd_bits[CMD_CLEAR_FAULT] && s_cmd_chain == chain),
          .s_clear        (stat_valid_reg && stat_clear_reg && stat_chain_reg == chain),
          .s_clear_word   (stat_word_reg),
          .m_mute         (mute[chain]),
          .m_mute_rise    (mute_rise[chain]),
          .m_probation    (probation[chain]),
          .m_rollback_req (m_rollback_req[chain]),
          .m_rollback_gen (m_rollback_gen[`GD_BANK_GEN_W*chain+:`GD_BANK_GEN_W]),
          .m_judge        (m_judge[chain]),
          .m_judge_gen    (m_judge_gen[`GD_BANK_GEN_W*chain+:`GD_BANK_GEN_W]),
          .m_flag         (m_flag[chain]),
          .m_release      (m_release[chain]),
          .m_fault_clear  (m_fault_clear[chain]),
          .m_rb_refused   (rb_refused),
          .m_stale        (stale),
          .m_renewed      (renewed),
          .m_result       (result),
          .m_err_stored   (err_stored[`GD_ERR_W*chain+:`GD_ERR_W]),
          .m_err_last     (err_last),
          .m_clip_count   (clip_count),
          .m_sat_count    (sat_count),
          .m_ovf_count    (ovf_count),
          .m_power        (power),
          .m_updates      (updates),
          .m_obs          (obs_count)
      );

      assign status = {
        s_ch_gen[`GD_BANK_GEN_W*chain+:`GD_BANK_GEN_W],
        renewed,
        result,
        stale,
        rb_refused,
        s_roles[`GD_ROLES_W*chain+:`GD_ROLES_W],
        s_judged[chain],
        s_role_valid[3*chain+:3],
        s_shadow_state[2*chain+:2],
        s_rb_pending[chain],
        s_in_flight[chain],
        probation[chain],
        s_faulted[chain],
        mute[chain],
        s_dpd_live[chain]
      };

      // words 3 to 10 of the chain block
      assign stat_view[32*STAT_WORDS*chain+:32*STAT_WORDS] = {
        obs_count,
        updates,
        power,
        ovf_count,
        sat_count,
        clip_count,
        err_last,
        err_stored[`GD_ERR_W*chain+:`GD_ERR_W],
        status
      };

      assign met_view[MET_W*chain+:MET_W] = {
        obs_count, updates, power, err_last, err_stored[`GD_ERR_W*chain+:`GD_ERR_W]
      };
    end
  endgenerate

  // chain status read and counter clear
  always @(posedge clk) begin
    if (!rst_n) begin
      stat_valid_reg <= 1'b0;
      stat_clear_reg <= 1'b0;
      stat_chain_reg <= {`GD_CHAIN_W{1'b0}};
      stat_word_reg  <= 4'd0;
    end else begin
      stat_valid_reg <= s_stat_req || s_stat_clear;
      stat_clear_reg <= s_stat_clear;
      if (s_stat_req || s_stat_clear) begin
        stat_chain_reg <= s_stat_chain;
        stat_word_reg  <= s_stat_word;
      end
    end
  end

  assign stat_slot  = stat_word_reg[2:0] - WORD_FIRST[2:0];
  assign stat_index = {stat_chain_reg, stat_slot};

  gd_guard_pick #(
      .ENTRIES   (STAT_WORDS * NUM_CHAINS),
      .WIDTH     (32),
      .INDEX_W   (STAT_INDEX_W),
      .GROUP_SIZE(64),
      .LOW_W     (6)
  ) u_stat_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(stat_valid_reg),
      .s_index(stat_index),
      .s_data (stat_view),
      .m_valid(m_stat_ack),
      .m_data (m_stat_data)
  );

  // metrics read for export
  always @(posedge clk) begin
    if (!rst_n) begin
      met_valid_reg <= 1'b0;
      met_chain_reg <= {`GD_CHAIN_W{1'b0}};
    end else begin
      met_valid_reg <= s_met_req;
      if (s_met_req) begin
        met_chain_reg <= s_met_chain;
      end
    end
  end

  gd_guard_pick #(
      .ENTRIES   (NUM_CHAINS),
      .WIDTH     (MET_W),
      .INDEX_W   (`GD_CHAIN_W),
      .GROUP_SIZE(8),
      .LOW_W     (3)
  ) u_met_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(met_valid_reg),
      .s_index(met_chain_reg),
      .s_data (met_view),
      .m_valid(m_met_ack),
      .m_data (m_met_data)
  );

  // interrupt events and fault vector
  assign withheld = s_res_valid && (s_res_code == `GD_RES_LOW_DRIVE ||
      s_res_code == `GD_RES_RANK || s_res_code == `GD_RES_BOUND);

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_event_reg <= {IRQ_W{1'b0}};
      fault_vec_reg <= {NUM_CHAINS{1'b0}};
    end else begin
      irq_event_reg                   <= {IRQ_W{1'b0}};
      irq_event_reg[`GD_IRQ_FAULT]    <= (|mute_rise) || (|s_ovr_fault);
      irq_event_reg[`GD_IRQ_ROLLBACK] <= |s_rollback_done;
      irq_event_reg[`GD_IRQ_SWAP]     <= |s_swap;
      irq_event_reg[`GD_IRQ_WITHHELD] <= withheld;
      irq_event_reg[`GD_IRQ_RENEWED]  <= |s_renew;
      fault_vec_reg                   <= mute | s_faulted;
    end
  end

  assign m_mute      = mute;
  assign m_probation = probation;
  assign m_irq_event = irq_event_reg;
  assign m_fault_vec = fault_vec_reg;

endmodule
