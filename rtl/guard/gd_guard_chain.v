`include "gd_defs.vh"

module gd_guard_chain (
    input wire clk,
    input wire rst_n,

    // slot boundary and limits
    input wire        s_bnd,
    input wire [31:0] s_pwr_limit,
    input wire [15:0] s_sat_limit,
    input wire [15:0] s_clip_limit,

    // datapath events
    input wire        s_clip_hit,
    input wire        s_sat_hit,
    input wire [ 1:0] s_ovf,
    input wire [15:0] s_pwr,

    // bank state and events
    input wire [               2:0] s_role_valid,
    input wire [`GD_BANK_GEN_W-1:0] s_gen,
    input wire                      s_gen_step,
    input wire                      s_replaced,
    input wire                      s_rb_pending,
    input wire                      s_swap,
    input wire                      s_rollback_done,
    input wire                      s_rb_ack,
    input wire                      s_rb_refused,
    input wire                      s_stale,

    // observation events
    input wire s_obs_done,
    input wire s_obs_abort,
    input wire s_ovr_fault,
    input wire s_renew,
    input wire s_renew_ovr,

    // verdict outcome
    input wire                      s_vrd_done,
    input wire                      s_vrd_stale,
    input wire                      s_vrd_fail,
    input wire [     `GD_ERR_W-1:0] s_vrd_err,
    input wire [`GD_BANK_GEN_W-1:0] s_vrd_gen,

    // solver and builder outcomes
    input wire       s_res_valid,
    input wire [2:0] s_res_code,
    input wire       s_job_fail,
    input wire       s_job_init,

    // software commands and counter clears
    input wire       s_cmd_rollback,
    input wire       s_cmd_clear,
    input wire       s_clear,
    input wire [3:0] s_clear_word,

    // decisions
    output wire                      m_mute,
    output wire                      m_mute_rise,
    output wire                      m_probation,
    output wire                      m_rollback_req,
    output wire [`GD_BANK_GEN_W-1:0] m_rollback_gen,
    output wire                      m_judge,
    output wire [`GD_BANK_GEN_W-1:0] m_judge_gen,
    output wire                      m_flag,
    output wire                      m_release,
    output wire                      m_fault_clear,

    // readout
    output wire                 m_rb_refused,
    output wire                 m_stale,
    output wire                 m_renewed,
    output wire [          2:0] m_result,
    output wire [`GD_ERR_W-1:0] m_err_stored,
    output wire [`GD_ERR_W-1:0] m_err_last,
    output wire [         31:0] m_clip_count,
    output wire [         31:0] m_sat_count,
    output wire [         31:0] m_ovf_count,
    output wire [         31:0] m_power,
    output wire [         31:0] m_updates,
    output wire [         31:0] m_obs
);

  localparam [3:0] WORD_CH_CLIP = 4'd5;
  localparam [3:0] WORD_CH_SAT = 4'd6;
  localparam [3:0] WORD_CH_OVF = 4'd7;
  localparam [3:0] WORD_CH_UPDATES = 4'd9;
  localparam [3:0] WORD_CH_OBS = 4'd10;
  localparam SLOT_W = 17;
  localparam CLEAR_WAIT = 4;

  // input registers
  reg                       clip_in_reg;
  reg                       sat_in_reg;
  reg  [               1:0] ovf_in_reg;
  reg  [              15:0] pwr_in_reg;

  // slot accumulation
  reg  [              15:0] pwr_lo_reg;
  reg                       pwr_carry_reg;
  reg  [              15:0] pwr_hi_reg;
  reg                       pwr_full_reg;
  reg  [        SLOT_W-1:0] clip_slot_reg;
  reg  [        SLOT_W-1:0] sat_slot_reg;

  // slot check
  reg                       snap_valid_reg;
  reg  [        SLOT_W-1:0] snap_clip_reg;
  reg  [        SLOT_W-1:0] snap_sat_reg;
  reg                       check_valid_reg;
  reg                       clip_over_reg;
  reg                       sat_over_reg;
  reg  [              31:0] power_reg;

  // chain state
  reg                       mute_reg;
  reg                       mute_rise_reg;
  reg                       probation_reg;
  reg                       stored_valid_reg;
  reg                       rb_wait_reg;
  reg                       rb_refused_reg;
  reg                       rb_out_reg;
  reg  [    CLEAR_WAIT-1:0] clear_wait_reg;
  reg                       stale_reg;
  reg                       renewed_reg;
  reg                       init_built_reg;
  reg  [               2:0] result_reg;
  reg  [     `GD_ERR_W-1:0] err_stored_reg;
  reg  [     `GD_ERR_W-1:0] err_last_reg;

  // decision pulses
  reg                       rollback_req_reg;
  reg  [`GD_BANK_GEN_W-1:0] rollback_gen_reg;
  reg                       judge_reg;
  reg  [`GD_BANK_GEN_W-1:0] judge_gen_reg;
  reg                       flag_reg;
  reg                       release_reg;
  reg                       fault_clear_reg;

  // counters
  reg  [              31:0] clip_count_reg;
  reg  [              31:0] sat_count_reg;
  reg  [              31:0] ovf_count_reg;
  reg  [              15:0] swap_count_reg;
  reg  [              15:0] rollback_count_reg;
  reg  [              15:0] done_count_reg;
  reg  [              15:0] abort_count_reg;

  wire [              16:0] lo_sum;
  wire                      hi_full;
  wire [              16:0] hi_sum;
  wire [              31:0] slot_power;
  wire                      over;
  wire                      mute_set;
  wire                      mute_rollback;
  wire                      ovr_fail;
  wire                      renew_fail;
  wire                      rb_dropped;
  wire                      rollback_any;
  wire                      new_set;
  wire                      vrd_pass;
  wire                      vrd_fail;
  wire                      vrd_stale;
  wire                      invalidated;
  wire                      clear_take;
  wire                      rollback_busy;
  wire                      sticky_clear;
  wire [               1:0] ovf_sum;

  function [31:0] add32;
    input [31:0] count;
    input [1:0] step;
    reg [32:0] sum;
    begin
      sum   = {1'b0, count} + {31'd0, step};
      add32 = sum[32] ? 32'hffffffff : sum[31:0];
    end
  endfunction

  function [15:0] inc16;
    input [15:0] count;
    input step;
    begin
      inc16 = (step && count != 16'hffff) ? count + 16'd1 : count;
    end
  endfunction

  function [SLOT_W-1:0] inc_slot;
    input [SLOT_W-1:0] count;
    input step;
    begin
      inc_slot = (step && count != {SLOT_W{1'b1}}) ? count + {{(SLOT_W - 1) {1'b0}}, 1'b1} : count;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      clip_in_reg <= 1'b0;
      sat_in_reg  <= 1'b0;
      ovf_in_reg  <= 2'd0;
      pwr_in_reg  <= 16'd0;
    end else begin
      clip_in_reg <= s_clip_hit;
      sat_in_reg  <= s_sat_hit;
      ovf_in_reg  <= s_ovf;
      pwr_in_reg  <= s_pwr;
    end
  end

  // flag counts, closed by the boundary
  always @(posedge clk) begin
    if (!rst_n) begin
      clip_slot_reg  <= {SLOT_W{1'b0}};
      sat_slot_reg   <= {SLOT_W{1'b0}};
      snap_valid_reg <= 1'b0;
      snap_clip_reg  <= {SLOT_W{1'b0}};
      snap_sat_reg   <= {SLOT_W{1'b0}};
    end else begin
      snap_valid_reg <= s_bnd;
      if (s_bnd) begin
        snap_clip_reg <= clip_slot_reg;
        snap_sat_reg  <= sat_slot_reg;
        clip_slot_reg <= {{(SLOT_W - 1) {1'b0}}, clip_in_reg};
        sat_slot_reg  <= {{(SLOT_W - 1) {1'b0}}, sat_in_reg};
      end else begin
        clip_slot_reg <= inc_slot(clip_slot_reg, clip_in_reg);
        sat_slot_reg  <= inc_slot(sat_slot_reg, sat_in_reg);
      end
    end
  end

  // The power of a sample arrives two cycles after its flags, so its slot closes two
  // cycles later and takes the sample in the input register as its last. The running sum
  // carries into the upper half one cycle late to keep each add at 16 bits.
  assign lo_sum = {1'b0, pwr_lo_reg} + {1'b0, pwr_in_reg};
  assign hi_full = (pwr_hi_reg == 16'hffff) && pwr_carry_reg;
  assign hi_sum = {1'b0, pwr_hi_reg} + {16'd0, pwr_carry_reg} + {16'd0, lo_sum[16]};
  assign slot_power = (pwr_full_reg || hi_sum[16]) ? 32'hffffffff : {hi_sum[15:0], lo_sum[15:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      pwr_lo_reg    <= 16'd0;
      pwr_carry_reg <= 1'b0;
      pwr_hi_reg    <= 16'd0;
      pwr_full_reg  <= 1'b0;
      power_reg     <= 32'd0;
    end else if (snap_valid_reg) begin
      power_reg     <= slot_power;
      pwr_lo_reg    <= 16'd0;
      pwr_carry_reg <= 1'b0;
      pwr_hi_reg    <= 16'd0;
      pwr_full_reg  <= 1'b0;
    end else begin
      pwr_lo_reg    <= lo_sum[15:0];
      pwr_carry_reg <= lo_sum[16];
      if (hi_full) begin
        pwr_full_reg <= 1'b1;
      end else begin
        pwr_hi_reg <= pwr_hi_reg + {15'd0, pwr_carry_reg};
      end
    end
  end

  // limit compare
  always @(posedge clk) begin
    if (!rst_n) begin
      check_valid_reg <= 1'b0;
      clip_over_reg   <= 1'b0;
      sat_over_reg    <= 1'b0;
    end else begin
      check_valid_reg <= snap_valid_reg;
      if (snap_valid_reg) begin
        clip_over_reg <= snap_clip_reg > {1'b0, s_clip_limit};
        sat_over_reg  <= snap_sat_reg > {1'b0, s_sat_limit};
      end
    end
  end

  assign over = (power_reg > s_pwr_limit) || clip_over_reg || sat_over_reg;
  assign mute_set = check_valid_reg && over && !mute_reg;

  // A strobe over a limit requests the rollback of a chain on probation even when the chain
  // is muted already, because a set swapped in during the mute is judged only by the limits.
  assign mute_rollback = check_valid_reg && over && probation_reg;
  assign ovr_fail = s_ovr_fault && probation_reg;
  assign renew_fail = s_renew && s_renew_ovr && probation_reg;
  assign rb_dropped = s_stale && rb_out_reg;
  assign rollback_any = vrd_fail || ovr_fail || renew_fail || mute_rollback || s_cmd_rollback;
  assign vrd_stale = s_vrd_done && s_vrd_stale;
  assign vrd_fail = s_vrd_done && !s_vrd_stale && s_vrd_fail;
  assign vrd_pass = s_vrd_done && !s_vrd_stale && !s_vrd_fail;
  assign invalidated = s_gen_step && (s_role_valid == 3'b000);

  // A clear that arrives with the check requesting a mute's rollback, or while that rollback
  // waits, counts as written after the request and is ignored. The scheduler takes only the
  // clears passed on in m_fault_clear, so FAULTED and the overrange count follow the same rule.
  assign clear_take = s_cmd_clear && !rb_wait_reg && !mute_rollback;
  assign rollback_busy = rollback_any || rollback_req_reg || rb_out_reg;

  // The banks answer a rollback request in the third cycle after it is raised, so a clear
  // written with a request in flight acts in the fourth cycle after the write. It then clears
  // every answer to a request made up to the clear, and the answer to a later request that
  // arrives in that cycle still sets its bit.
  assign sticky_clear = (clear_take && !rollback_busy) || clear_wait_reg[CLEAR_WAIT-1];

  // The swap of an init's build starts a new set with no probation and no stored metric.
  // The command alone clears nothing, because the set on air stays until that swap and
  // must still be judged against its metric if the init is aborted or replaced.
  assign new_set = invalidated || (s_swap && init_built_reg);

  // mute, probation and the rollback wait
  always @(posedge clk) begin
    if (!rst_n) begin
      mute_reg       <= 1'b0;
      mute_rise_reg  <= 1'b0;
      probation_reg  <= 1'b0;
      rb_wait_reg    <= 1'b0;
      rb_refused_reg <= 1'b0;
      stale_reg      <= 1'b0;
      renewed_reg    <= 1'b0;
    end else begin
      mute_rise_reg <= mute_set;
      if (mute_set) begin
        mute_reg <= 1'b1;
      end else if (clear_take) begin
        mute_reg <= 1'b0;
      end

      // A mute's request in the cycle of a swap names the new generation, so it ends the
      // probation that the swap would start. With no stored metric there is nothing to judge
      // a swap against.
      if (new_set || mute_rollback) begin
        probation_reg <= 1'b0;
      end else if (s_swap) begin
        probation_reg <= stored_valid_reg;
      end else if (vrd_pass || vrd_fail || ovr_fail || renew_fail || s_rollback_done) begin
        probation_reg <= 1'b0;
      end

      // a refusal or a dropped request with nothing pending, or an invalidation, means no
      // rollback will come
      if (mute_rollback) begin
        rb_wait_reg <= 1'b1;
      end else if (s_rollback_done || ((s_rb_refused || rb_dropped) && !s_rb_pending) ||
                   invalidated) begin
        rb_wait_reg <= 1'b0;
      end

      if (s_rb_refused) begin
        rb_refused_reg <= 1'b1;
      end else if (sticky_clear) begin
        rb_refused_reg <= 1'b0;
      end

      if (s_stale) begin
        stale_reg <= 1'b1;
      end else if (sticky_clear) begin
        stale_reg <= 1'b0;
      end

      if (s_renew) begin
        renewed_reg <= 1'b1;
      end else if (sticky_clear) begin
        renewed_reg <= 1'b0;
      end
    end
  end

  // A rollback request is out until the banks accept, refuse or drop it. An answer in the
  // cycle of a request with none out belongs to that request.
  always @(posedge clk) begin
    if (!rst_n) begin
      rb_out_reg <= 1'b0;
    end else if (rollback_req_reg) begin
      rb_out_reg <= rb_out_reg || !(s_rb_ack || s_rb_refused || s_stale);
    end else if (s_rb_ack || s_rb_refused || s_stale) begin
      rb_out_reg <= 1'b0;
    end
  end

  // clear of the sticky bits waiting for the answer to a rollback request
  always @(posedge clk) begin
    if (!rst_n) begin
      clear_wait_reg <= {CLEAR_WAIT{1'b0}};
    end else begin
      clear_wait_reg <= {clear_wait_reg[CLEAR_WAIT-2:0], clear_take && rollback_busy};
    end
  end

  // The shadow holds an init's build from the end of its job until the build is swapped in,
  // dropped by a rollback or an invalidation, or replaced by a later build.
  always @(posedge clk) begin
    if (!rst_n) begin
      init_built_reg <= 1'b0;
    end else if (s_job_init) begin
      init_built_reg <= !s_job_fail;
    end else if (s_swap || s_rb_ack || s_rollback_done || invalidated || s_replaced) begin
      init_built_reg <= 1'b0;
    end
  end

  // decision pulses, every source meets in one rollback request
  always @(posedge clk) begin
    if (!rst_n) begin
      rollback_req_reg <= 1'b0;
      rollback_gen_reg <= {`GD_BANK_GEN_W{1'b0}};
      judge_reg        <= 1'b0;
      judge_gen_reg    <= {`GD_BANK_GEN_W{1'b0}};
      flag_reg         <= 1'b0;
      release_reg      <= 1'b0;
      fault_clear_reg  <= 1'b0;
    end else begin
      rollback_req_reg <= rollback_any;
      fault_clear_reg  <= clear_take;
      judge_reg        <= vrd_pass;
      flag_reg         <= vrd_fail || ovr_fail || renew_fail || s_rollback_done;
      release_reg      <= vrd_stale || s_rb_refused || rb_dropped;

      // a failed verdict names the capture's generation, every other source the chain's own
      if (rollback_any) begin
        rollback_gen_reg <= vrd_fail ? s_vrd_gen : s_gen;
      end
      if (vrd_pass) begin
        judge_gen_reg <= s_vrd_gen;
      end
    end
  end

  // stored and last error, last result
  always @(posedge clk) begin
    if (!rst_n) begin
      err_stored_reg   <= {`GD_ERR_W{1'b0}};
      stored_valid_reg <= 1'b0;
      err_last_reg     <= {`GD_ERR_W{1'b0}};
      result_reg       <= `GD_RES_NONE;
    end else begin
      if (new_set) begin
        stored_valid_reg <= 1'b0;
      end else if (vrd_pass) begin
        err_stored_reg   <= s_vrd_err;
        stored_valid_reg <= 1'b1;
      end
      if (vrd_pass || vrd_fail) begin
        err_last_reg <= s_vrd_err;
      end
      if (vrd_fail || ovr_fail || renew_fail) begin
        result_reg <= `GD_RES_SKIPPED;
      end else if (vrd_stale) begin
        result_reg <= `GD_RES_STALE;
      end else if (s_res_valid) begin
        result_reg <= s_res_code;
      end else if (s_job_fail || s_replaced) begin
        result_reg <= `GD_RES_SUPERSEDED;
      end
    end
  end

  // counters
  assign ovf_sum = {1'b0, ovf_in_reg[0]} + {1'b0, ovf_in_reg[1]};

  always @(posedge clk) begin
    if (!rst_n) begin
      clip_count_reg     <= 32'd0;
      sat_count_reg      <= 32'd0;
      ovf_count_reg      <= 32'd0;
      swap_count_reg     <= 16'd0;
      rollback_count_reg <= 16'd0;
      done_count_reg     <= 16'd0;
      abort_count_reg    <= 16'd0;
    end else begin
      if (s_clear && s_clear_word == WORD_CH_CLIP) begin
        clip_count_reg <= 32'd0;
      end else begin
        clip_count_reg <= add32(clip_count_reg, {1'b0, clip_in_reg});
      end

      if (s_clear && s_clear_word == WORD_CH_SAT) begin
        sat_count_reg <= 32'd0;
      end else begin
        sat_count_reg <= add32(sat_count_reg, {1'b0, sat_in_reg});
      end

      if (s_clear && s_clear_word == WORD_CH_OVF) begin
        ovf_count_reg <= 32'd0;
      end else begin
        ovf_count_reg <= add32(ovf_count_reg, ovf_sum);
      end

      if (s_clear && s_clear_word == WORD_CH_UPDATES) begin
        swap_count_reg     <= 16'd0;
        rollback_count_reg <= 16'd0;
      end else begin
        swap_count_reg     <= inc16(swap_count_reg, s_swap);
        rollback_count_reg <= inc16(rollback_count_reg, s_rollback_done);
      end

      if (s_clear && s_clear_word == WORD_CH_OBS) begin
        done_count_reg  <= 16'd0;
        abort_count_reg <= 16'd0;
      end else begin
        done_count_reg  <= inc16(done_count_reg, s_obs_done);
        abort_count_reg <= inc16(abort_count_reg, s_obs_abort);
      end
    end
  end

  assign m_mute         = mute_reg;
  assign m_mute_rise    = mute_rise_reg;
  assign m_probation    = probation_reg;
  assign m_rollback_req = rollback_req_reg;
  assign m_rollback_gen = rollback_gen_reg;
  assign m_judge        = judge_reg;
  assign m_judge_gen    = judge_gen_reg;
  assign m_flag         = flag_reg;
  assign m_release      = release_reg;
  assign m_fault_clear  = fault_clear_reg;

  assign m_rb_refused   = rb_refused_reg;
  assign m_stale        = stale_reg;
  assign m_renewed      = renewed_reg;
  assign m_result       = result_reg;
  assign m_err_stored   = err_stored_reg;
  assign m_err_last     = err_last_reg;
  assign m_clip_count   = clip_count_reg;
  assign m_sat_count    = sat_count_reg;
  assign m_ovf_count    = ovf_count_reg;
  assign m_power        = power_reg;
  assign m_updates      = {rollback_count_reg, swap_count_reg};
  assign m_obs          = {abort_count_reg, done_count_reg};

endmodule
