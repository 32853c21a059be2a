`include "gd_defs.vh"

module gd_top_loop #(
    parameter NUM_CHAINS = `GD_NUM_CHAINS,
    parameter NUM_OBS    = `GD_NUM_OBS
) (
    input wire clk,
    input wire rst_n,

    // observation receivers and switches
    input  wire [   `GD_IQ_W*NUM_OBS-1:0] s_obs_data,
    output wire [`GD_CHAIN_W*NUM_OBS-1:0] m_obs_sel,
    output wire [            NUM_OBS-1:0] m_obs_en,
    input  wire                           s_dl_gate,

    // settings
    input wire                    s_obs_enable,
    input wire [             4:0] s_obs_share,
    input wire [             3:0] s_obs_ovr_limit,
    input wire [            15:0] s_obs_settle,
    input wire [             7:0] s_obs_cdelay,
    input wire [            15:0] s_clip_level,
    input wire [  NUM_CHAINS-1:0] s_ch_enable,
    input wire [  NUM_CHAINS-1:0] s_ch_dpd_en,
    input wire [  NUM_CHAINS-1:0] s_ch_adapt_en,
    input wire [6*NUM_CHAINS-1:0] s_ch_nbr_a,
    input wire [6*NUM_CHAINS-1:0] s_ch_nbr_b,

    // chain array
    input wire [               NUM_CHAINS-1:0] s_cfr_en,
    input wire [               NUM_CHAINS-1:0] s_enable_out,
    input wire                                 s_commit_env,
    input wire [      `GD_IQ_W*NUM_CHAINS-1:0] s_act_x,
    input wire [      `GD_IQ_W*NUM_CHAINS-1:0] s_act_a,
    input wire [      `GD_IQ_W*NUM_CHAINS-1:0] s_act_b,
    input wire [      `GD_IQ_W*NUM_CHAINS-1:0] s_act_y,
    input wire [               NUM_CHAINS-1:0] s_act_clip,
    input wire [               NUM_CHAINS-1:0] s_swap,
    input wire [               NUM_CHAINS-1:0] s_rollback_done,
    // only the active bank's valid bit of each chain is used
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [             3*NUM_CHAINS-1:0] s_role_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`GD_BANK_GEN_W*NUM_CHAINS-1:0] s_bank_gen,

    // guard
    input  wire [NUM_CHAINS-1:0] s_mute,
    input  wire [NUM_CHAINS-1:0] s_fault_vec,
    input  wire [NUM_CHAINS-1:0] s_guard_flag,
    input  wire [NUM_CHAINS-1:0] s_guard_release,
    input  wire [NUM_CHAINS-1:0] s_fault_clear,
    output wire [NUM_CHAINS-1:0] m_dpd_live,
    output wire [NUM_CHAINS-1:0] m_in_flight,
    output wire [NUM_CHAINS-1:0] m_faulted,

    // chains whose step is building or ready
    input wire [NUM_CHAINS-1:0] s_step_block,

    // software commands
    input wire                   s_cmd_valid,
    input wire [`GD_CHAIN_W-1:0] s_cmd_chain,
    // only the init and force bits are read here, the guard passes on the clears it takes
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [            3:0] s_cmd_bits,
    /* verilator lint_on UNUSEDSIGNAL */

    // solver and builder outcomes
    input wire                   s_res_valid,
    input wire [`GD_CHAIN_W-1:0] s_res_chain,
    input wire [            2:0] s_res_code,
    input wire                   s_job_valid,
    input wire [`GD_CHAIN_W-1:0] s_job_chain,
    input wire [            1:0] s_job_kind,
    input wire                   s_job_ok,

    // observation events
    output wire [            NUM_OBS-1:0] m_cap_start,
    output wire [`GD_CHAIN_W*NUM_OBS-1:0] m_cap_chain,
    output wire [            NUM_OBS-1:0] m_cap_done,
    output wire [            NUM_OBS-1:0] m_obs_abort,
    output wire [            NUM_OBS-1:0] m_obs_ovr_fault,
    output wire [            NUM_OBS-1:0] m_obs_renew,
    output wire [            NUM_OBS-1:0] m_obs_renew_ovr,
    output wire [`GD_CHAIN_W*NUM_OBS-1:0] m_obs_chain,

    // verdict requests
    output wire [               NUM_OBS-1:0] m_vrd_valid,
    output wire [   `GD_CHAIN_W*NUM_OBS-1:0] m_vrd_chain,
    output wire [`GD_BANK_GEN_W*NUM_OBS-1:0] m_vrd_gen,
    output wire [     `GD_ERR_W*NUM_OBS-1:0] m_vrd_err,
    input  wire [               NUM_OBS-1:0] s_vrd_ack,
    input  wire [               NUM_OBS-1:0] s_vrd_go,

    // solver stream
    output wire [               NUM_OBS-1:0] m_sv_valid,
    input  wire [               NUM_OBS-1:0] s_sv_ready,
    output wire [      `GD_IQ_W*NUM_OBS-1:0] m_sv_x,
    output wire [               NUM_OBS-1:0] m_sv_clip,
    output wire [      `GD_IQ_W*NUM_OBS-1:0] m_sv_a,
    output wire [      `GD_IQ_W*NUM_OBS-1:0] m_sv_b,
    output wire [      `GD_IQ_W*NUM_OBS-1:0] m_sv_e,
    output wire [               NUM_OBS-1:0] m_sv_last,
    output wire [   `GD_CHAIN_W*NUM_OBS-1:0] m_sv_chain,
    output wire [`GD_BANK_GEN_W*NUM_OBS-1:0] m_sv_gen,
    output wire [             2*NUM_OBS-1:0] m_sv_nbr_live,
    output wire [     `GD_ENV_W*NUM_OBS-1:0] m_sv_env_max,
    output wire [            32*NUM_OBS-1:0] m_sv_drive,
    output wire [   4*`GD_EXP_W*NUM_OBS-1:0] m_sv_exp,

    // capture export
    input  wire [           NUM_OBS-1:0] s_exp_lock,
    output wire [           NUM_OBS-1:0] m_exp_granted,
    input  wire                          s_exp_rd_en,
    input  wire [      `GD_CAP_ADDR_W:0] s_exp_addr,
    output wire [4*`GD_IQ_W*NUM_OBS-1:0] m_exp_data
);

  localparam N = NUM_CHAINS;
  localparam IQ = `GD_IQ_W;
  localparam GEN_W = `GD_BANK_GEN_W;
  localparam CHAIN_W = `GD_CHAIN_W;
  localparam OBS_SPAN = NUM_CHAINS / NUM_OBS;
  localparam IDX_W = (N > 1) ? $clog2(N) : 1;

  // last stage of the reset tree for the loop state, each unit has its own
  wire reset_n;

  gd_reset_stage u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .m_rst_n(reset_n)
  );

  // per chain state for the loop
  reg [N-1:0] live_all_reg;
  reg [N-1:0] nbr_a_live_reg;
  reg [N-1:0] nbr_b_live_reg;
  reg [N-1:0] elig_reg;
  wire [N-1:0] active_valid;
  wire [N-1:0] dpd_live;
  integer state_chain;

  genvar live_chain;
  generate
    for (live_chain = 0; live_chain < N; live_chain = live_chain + 1) begin : g_live
      assign active_valid[live_chain] = s_role_valid[3*live_chain];
    end
  endgenerate

  assign dpd_live = active_valid & s_ch_dpd_en;

  always @(posedge clk) begin
    if (!reset_n) begin
      live_all_reg   <= {N{1'b0}};
      nbr_a_live_reg <= {N{1'b0}};
      nbr_b_live_reg <= {N{1'b0}};
      elig_reg       <= {N{1'b0}};
    end else begin
      live_all_reg <= s_enable_out & ~s_mute;
      for (state_chain = 0; state_chain < N; state_chain = state_chain + 1) begin
        nbr_a_live_reg[state_chain] <= live_all_reg[s_ch_nbr_a[6*state_chain+:IDX_W]];
        nbr_b_live_reg[state_chain] <= live_all_reg[s_ch_nbr_b[6*state_chain+:IDX_W]];
      end
      elig_reg <= s_ch_enable & s_ch_dpd_en & s_ch_adapt_en & dpd_live & ~s_mute & ~s_fault_vec &
          ~s_step_block;
    end
  end

  assign m_dpd_live = dpd_live;

  // held requests are cancelled when the chain is disabled, muted or loses its active bank
  reg  [N-1:0] enable_last_reg;
  reg  [N-1:0] dpd_last_reg;
  reg  [N-1:0] adapt_last_reg;
  reg  [N-1:0] valid_last_reg;
  reg  [N-1:0] mute_last_reg;
  wire [N-1:0] cancel_vec;

  always @(posedge clk) begin
    if (!reset_n) begin
      enable_last_reg <= {N{1'b0}};
      dpd_last_reg    <= {N{1'b0}};
      adapt_last_reg  <= {N{1'b0}};
      valid_last_reg  <= {N{1'b0}};
      mute_last_reg   <= {N{1'b0}};
    end else begin
      enable_last_reg <= s_ch_enable;
      dpd_last_reg    <= s_ch_dpd_en;
      adapt_last_reg  <= s_ch_adapt_en;
      valid_last_reg  <= active_valid;
      mute_last_reg   <= s_mute;
    end
  end

  assign cancel_vec = (enable_last_reg & ~s_ch_enable) | (dpd_last_reg & ~s_ch_dpd_en) |
      (adapt_last_reg & ~s_ch_adapt_en) | (valid_last_reg & ~active_valid) |
      (s_mute & ~mute_last_reg);

  // force commands decoded per chain
  reg [N-1:0] force_vec;
  integer cmd_index;

  always @(*) begin
    force_vec = {N{1'b0}};
    for (cmd_index = 0; cmd_index < N; cmd_index = cmd_index + 1) begin
      if (s_cmd_valid && s_cmd_chain == cmd_index[CHAIN_W-1:0]) begin
        force_vec[cmd_index] = s_cmd_bits[2];
      end
    end
  end

  // A swap or rollback ends an observation only once its verdict has failed or its update is
  // computed. One that comes earlier leaves the capture stale, and the guard ends it then.
  reg [N-1:0] decided_reg;
  reg [N-1:0] decided_hit;
  reg [N-1:0] refused_hit;
  reg [N-1:0] loop_release_reg;
  integer dec_index;
  integer dec_obs;
  integer rel_index;

  always @(*) begin
    for (dec_index = 0; dec_index < N; dec_index = dec_index + 1) begin
      refused_hit[dec_index] = 1'b0;
      for (dec_obs = 0; dec_obs < NUM_OBS; dec_obs = dec_obs + 1) begin
        if (s_vrd_ack[dec_obs] && !s_vrd_go[dec_obs] &&
            m_vrd_chain[CHAIN_W*dec_obs+:CHAIN_W] == dec_index[CHAIN_W-1:0]) begin
          refused_hit[dec_index] = 1'b1;
        end
      end
      decided_hit[dec_index] = refused_hit[dec_index] ||
          (s_res_valid && s_res_chain == dec_index[CHAIN_W-1:0] && s_res_code == `GD_RES_UPDATED);
    end
  end

  always @(posedge clk) begin
    if (!reset_n) begin
      decided_reg <= {N{1'b0}};
    end else begin
      decided_reg <= (decided_reg | decided_hit) & ~loop_release_reg;
    end
  end

  always @(posedge clk) begin
    if (!reset_n) begin
      loop_release_reg <= {N{1'b0}};
    end else begin
      for (rel_index = 0; rel_index < N; rel_index = rel_index + 1) begin
        loop_release_reg[rel_index] <=
            ((s_swap[rel_index] | s_rollback_done[rel_index]) & decided_reg[rel_index]) |
            s_guard_release[rel_index] |
            (s_res_valid && s_res_chain == rel_index[CHAIN_W-1:0] &&
             s_res_code != `GD_RES_UPDATED) |
            (s_job_valid && s_job_chain == rel_index[CHAIN_W-1:0] && !s_job_ok &&
             s_job_kind == `GD_JOB_UPDATE);
      end
    end
  end

  // observation pipelines
  wire [NUM_OBS-1:0] obs_pick;

  // A guard flag outside flight is a recheck request only when it follows a rollback that has
  // taken effect, so a chain released with its rollback still pending is not rechecked on the set
  // about to be replaced.
  reg [N-1:0] rollback_seen_reg;
  reg [N-1:0] refused_seen_reg;
  wire [N-1:0] flag_vec;
  wire [N-1:0] verdict_vec;

  always @(posedge clk) begin
    if (!reset_n) begin
      rollback_seen_reg <= {N{1'b0}};
      refused_seen_reg  <= {N{1'b0}};
    end else begin
      rollback_seen_reg <= s_rollback_done;
      refused_seen_reg  <= refused_hit;
    end
  end

  // The guard flags a failed verdict in the cycle after its answer. A flag that comes with a
  // rollback taking effect is that rollback's, even when a failed verdict falls in the same cycle,
  // because the verdict judged the set that the rollback removes.
  assign verdict_vec = s_guard_flag & m_in_flight & refused_seen_reg & ~rollback_seen_reg;
  assign flag_vec = s_guard_flag & (m_in_flight | rollback_seen_reg) & ~verdict_vec;

  wire [N*NUM_OBS-1:0] in_flight_part;
  wire [N*NUM_OBS-1:0] faulted_part;

  // envelope limit of the solver basis
  reg [31:0] clip_square_reg;
  always @(posedge clk) begin
    clip_square_reg <= s_clip_level * s_clip_level;
  end

  genvar obs;
  generate
    for (obs = 0; obs < NUM_OBS; obs = obs + 1) begin : g_obs
      wire [CHAIN_W-1:0] sel;
      wire cap_start;
      wire [CHAIN_W-1:0] cap_chain;
      wire cap_abort;
      wire cap_free;
      wire [IQ-1:0] ref_x;
      wire [IQ-1:0] ref_y;
      wire [IQ-1:0] ref_a;
      wire [IQ-1:0] ref_b;
      wire ref_clip;
      wire sel_live;
      wire [1:0] sel_nbr_live;
      wire sel_roles_change;
      wire [GEN_W-1:0] sel_gen;
      reg [1:0] start_nbr_live_reg;
      reg cap_running_reg;
      reg cap_live_reg;
      reg cap_commit_reg;
      reg cap_roles_reg;

      wire capmux_reset_n;

      gd_reset_stage u_reset_capmux (
          .clk    (clk),
          .rst_n  (rst_n),
          .m_rst_n(capmux_reset_n)
      );

      gd_top_capmux #(
          .NUM_CHAINS(NUM_CHAINS)
      ) u_capmux (
          .clk           (clk),
          .rst_n         (capmux_reset_n),
          .s_sel         (sel),
          .s_x           (s_act_x),
          .s_a           (s_act_a),
          .s_b           (s_act_b),
          .s_y           (s_act_y),
          .s_clip        (s_act_clip),
          .s_live        (live_all_reg),
          .s_nbr_a_live  (nbr_a_live_reg),
          .s_nbr_b_live  (nbr_b_live_reg),
          .s_roles_change(s_swap | s_rollback_done),
          .s_gen         (s_bank_gen),
          .m_ref_x       (ref_x),
          .m_ref_y       (ref_y),
          .m_ref_a       (ref_a),
          .m_ref_b       (ref_b),
          .m_ref_clip    (ref_clip),
          .m_live        (sel_live),
          .m_nbr_live    (sel_nbr_live),
          .m_roles_change(sel_roles_change),
          .m_gen         (sel_gen)
      );

      // a neighbor that changes state mid-capture ends it
      always @(posedge clk) begin
        if (!reset_n) begin
          start_nbr_live_reg <= 2'b00;
          cap_running_reg <= 1'b0;
          cap_live_reg <= 1'b0;
          cap_commit_reg <= 1'b0;
          cap_roles_reg <= 1'b0;
        end else begin
          if (cap_start) begin
            start_nbr_live_reg <= sel_nbr_live;
          end
          if (cap_start) begin
            cap_running_reg <= 1'b1;
          end else if (m_cap_done[obs] || cap_abort) begin
            cap_running_reg <= 1'b0;
          end
          cap_live_reg <= sel_live &&
              (cap_start || !cap_running_reg || sel_nbr_live == start_nbr_live_reg);
          cap_commit_reg <= s_commit_env;
          cap_roles_reg <= sel_roles_change;
        end
      end

      wire obs_reset_n;

      gd_reset_stage u_reset_obs (
          .clk    (clk),
          .rst_n  (rst_n),
          .m_rst_n(obs_reset_n)
      );

      gd_obs #(
          .NUM_CHAINS(NUM_CHAINS),
          .BASE      (obs * OBS_SPAN),
          .COUNT     (OBS_SPAN)
      ) u_obs (
          .clk               (clk),
          .rst_n             (obs_reset_n),
          .s_enable          (s_obs_enable),
          .s_share           (s_obs_share),
          .s_ovr_limit       (s_obs_ovr_limit),
          .s_settle          (s_obs_settle),
          .s_cdelay          (s_obs_cdelay),
          .s_elig            (elig_reg),
          .s_flag            (flag_vec),
          .s_recheck         (verdict_vec),
          .s_force           (force_vec),
          .s_release         (loop_release_reg),
          .s_clear_fault     (s_fault_clear),
          .s_cancel          (cancel_vec),
          .s_dl_gate         (s_dl_gate),
          .s_obs_data        (s_obs_data[IQ*obs+:IQ]),
          .s_cap_live        (cap_live_reg),
          .s_cap_commit      (cap_commit_reg),
          .s_cap_roles_change(cap_roles_reg),
          .m_obs_sel         (sel),
          .m_obs_en          (m_obs_en[obs]),
          .m_cap_start       (cap_start),
          .m_cap_chain       (cap_chain),
          .m_cap_abort       (cap_abort),
          .s_cap_free        (cap_free),
          .s_cap_done        (m_cap_done[obs]),
          .m_in_flight       (in_flight_part[N*obs+:N]),
          .m_faulted         (faulted_part[N*obs+:N]),
          .m_pick            (obs_pick[obs]),
          .m_abort           (m_obs_abort[obs]),
          .m_ovr_fault       (m_obs_ovr_fault[obs]),
          .m_renew           (m_obs_renew[obs]),
          .m_renew_ovr       (m_obs_renew_ovr[obs]),
          .m_event_chain     (m_obs_chain[CHAIN_W*obs+:CHAIN_W])
      );

      assign m_obs_sel[CHAIN_W*obs+:CHAIN_W]   = sel;
      assign m_cap_start[obs]                  = cap_start;
      assign m_cap_chain[CHAIN_W*obs+:CHAIN_W] = cap_chain;

      wire [CHAIN_W-1:0] held_chain;
      wire [GEN_W-1:0] held_gen;
      wire [1:0] held_nbr_live;
      wire [`GD_ENV_W-1:0] held_env_max;
      wire rd_en;
      wire [`GD_CAP_ADDR_W-1:0] rd_ref_addr;
      wire [`GD_CAP_ADDR_W-1:0] rd_obs_addr;
      wire [4*IQ-1:0] rd_ref;
      wire rd_clip;
      wire [IQ-1:0] rd_obs;
      wire cap_release;
      wire [7:0] lag;
      wire [31:0] gain;
      wire sel_cfr_en = s_cfr_en[sel[IDX_W-1:0]];
      wire [`GD_ENV_W-1:0] env_max = (sel_cfr_en && !clip_square_reg[31]) ?
          clip_square_reg[`GD_ENV_W-1:0] : `GD_ENV_MAX;

      wire cap_reset_n;

      gd_reset_stage u_reset_cap (
          .clk    (clk),
          .rst_n  (rst_n),
          .m_rst_n(cap_reset_n)
      );

      gd_cap u_cap (
          .clk          (clk),
          .rst_n        (cap_reset_n),
          .s_cdelay     (s_obs_cdelay),
          .s_start      (cap_start),
          .s_chain      (cap_chain),
          .s_gen        (sel_gen),
          .s_nbr_live   (sel_nbr_live),
          .s_env_max    (env_max),
          .s_abort      (cap_abort),
          .m_free       (cap_free),
          .m_done       (m_cap_done[obs]),
          .s_ref_x      (ref_x),
          .s_ref_y      (ref_y),
          .s_ref_a      (ref_a),
          .s_ref_b      (ref_b),
          .s_ref_clip   (ref_clip),
          .s_obs_data   (s_obs_data[IQ*obs+:IQ]),
          .m_chain      (held_chain),
          .m_gen        (held_gen),
          .m_nbr_live   (held_nbr_live),
          .m_env_max    (held_env_max),
          .s_rd_en      (rd_en),
          .s_rd_ref_addr(rd_ref_addr),
          .s_rd_obs_addr(rd_obs_addr),
          .m_rd_ref     (rd_ref),
          .m_rd_clip    (rd_clip),
          .m_rd_obs     (rd_obs),
          .s_release    (cap_release),
          .s_exp_lock   (s_exp_lock[obs]),
          .m_exp_granted(m_exp_granted[obs]),
          .s_exp_rd_en  (s_exp_rd_en && s_exp_lock[obs]),
          .s_exp_addr   (s_exp_addr),
          .m_exp_data   (m_exp_data[4*IQ*obs+:4*IQ])
      );

      wire align_reset_n;

      gd_reset_stage u_reset_align (
          .clk    (clk),
          .rst_n  (rst_n),
          .m_rst_n(align_reset_n)
      );

      gd_align #(
          .NUM_CHAINS(N)
      ) u_align (
          .clk           (clk),
          .rst_n         (align_reset_n),
          .s_cmd_valid   (s_cmd_valid),
          .s_cmd_chain   (s_cmd_chain),
          .s_cmd_init    (s_cmd_bits[`GD_CMD_INIT]),
          .s_active_valid(active_valid),
          .s_cap_done    (m_cap_done[obs]),
          .s_cap_chain   (held_chain),
          .s_cap_gen     (held_gen),
          .s_cap_nbr_live(held_nbr_live),
          .s_cap_env_max (held_env_max),
          .m_rd_en       (rd_en),
          .m_rd_ref_addr (rd_ref_addr),
          .m_rd_obs_addr (rd_obs_addr),
          .s_rd_ref      (rd_ref),
          .s_rd_clip     (rd_clip),
          .s_rd_obs      (rd_obs),
          .m_cap_release (cap_release),
          .m_vrd_valid   (m_vrd_valid[obs]),
          .m_vrd_chain   (m_vrd_chain[CHAIN_W*obs+:CHAIN_W]),
          .m_vrd_gen     (m_vrd_gen[GEN_W*obs+:GEN_W]),
          .m_vrd_err     (m_vrd_err[`GD_ERR_W*obs+:`GD_ERR_W]),
          .s_vrd_ack     (s_vrd_ack[obs]),
          .s_vrd_go      (s_vrd_go[obs]),
          .m_lag         (lag),
          .m_gain        (gain),
          .m_sv_valid    (m_sv_valid[obs]),
          .s_sv_ready    (s_sv_ready[obs]),
          .m_sv_x        (m_sv_x[IQ*obs+:IQ]),
          .m_sv_clip     (m_sv_clip[obs]),
          .m_sv_a        (m_sv_a[IQ*obs+:IQ]),
          .m_sv_b        (m_sv_b[IQ*obs+:IQ]),
          .m_sv_e        (m_sv_e[IQ*obs+:IQ]),
          .m_sv_last     (m_sv_last[obs]),
          .m_sv_chain    (m_sv_chain[CHAIN_W*obs+:CHAIN_W]),
          .m_sv_gen      (m_sv_gen[GEN_W*obs+:GEN_W]),
          .m_sv_nbr_live (m_sv_nbr_live[2*obs+:2]),
          .m_sv_env_max  (m_sv_env_max[`GD_ENV_W*obs+:`GD_ENV_W]),
          .m_sv_drive    (m_sv_drive[32*obs+:32]),
          .m_sv_exp      (m_sv_exp[4*`GD_EXP_W*obs+:4*`GD_EXP_W])
      );
    end
  endgenerate

  // partitions of the chain vectors are disjoint
  reg [N-1:0] in_flight_or;
  reg [N-1:0] faulted_or;
  integer part;
  always @(*) begin
    in_flight_or = {N{1'b0}};
    faulted_or   = {N{1'b0}};
    for (part = 0; part < NUM_OBS; part = part + 1) begin
      in_flight_or = in_flight_or | in_flight_part[N*part+:N];
      faulted_or   = faulted_or | faulted_part[N*part+:N];
    end
  end
  assign m_in_flight = in_flight_or;
  assign m_faulted   = faulted_or;

endmodule
