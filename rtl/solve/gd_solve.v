`include "gd_defs.vh"

module gd_solve #(
    parameter NUM_CHAINS = `GD_NUM_CHAINS,
    parameter NUM_OBS    = `GD_NUM_OBS
) (
    input wire clk,
    input wire rst_n,

    // settings
    input wire [                          1:0] s_mu,
    input wire [                          4:0] s_tikh,
    input wire [                          4:0] s_pivot,
    input wire [                `GD_ACQ_W-1:0] s_acq,
    input wire [                         31:0] s_min_drive,
    input wire [                         31:0] s_coef_bound,
    input wire [   `GD_SHIFT_W*NUM_CHAINS-1:0] s_ch_shift,
    input wire [`GD_BANK_GEN_W*NUM_CHAINS-1:0] s_ch_gen,

    // aligned streams, one per observation input
    input  wire [               NUM_OBS-1:0] s_sv_valid,
    output wire [               NUM_OBS-1:0] s_sv_ready,
    input  wire [      `GD_IQ_W*NUM_OBS-1:0] s_sv_x,
    input  wire [               NUM_OBS-1:0] s_sv_clip,
    input  wire [      `GD_IQ_W*NUM_OBS-1:0] s_sv_a,
    input  wire [      `GD_IQ_W*NUM_OBS-1:0] s_sv_b,
    input  wire [      `GD_IQ_W*NUM_OBS-1:0] s_sv_e,
    input  wire [               NUM_OBS-1:0] s_sv_last,
    input  wire [   `GD_CHAIN_W*NUM_OBS-1:0] s_sv_chain,
    input  wire [`GD_BANK_GEN_W*NUM_OBS-1:0] s_sv_gen,
    input  wire [             2*NUM_OBS-1:0] s_sv_nbr_live,
    input  wire [     `GD_ENV_W*NUM_OBS-1:0] s_sv_env_max,
    input  wire [            32*NUM_OBS-1:0] s_sv_drive,
    input  wire [   4*`GD_EXP_W*NUM_OBS-1:0] s_sv_exp,

    // active set read
    output wire                       m_crd_req,
    output wire [    `GD_CHAIN_W-1:0] m_crd_chain,
    input  wire                       s_crd_valid,
    input  wire [`GD_COEF_CPLX_W-1:0] s_crd_coef,
    input  wire                       s_crd_last,
    input  wire [      `GD_ACQ_W-1:0] s_crd_count,

    // update job
    output wire                       m_upd_valid,
    input  wire                       m_upd_ready,
    output wire [    `GD_CHAIN_W-1:0] m_upd_chain,
    output wire [`GD_COEF_CPLX_W-1:0] m_upd_coef,
    output wire                       m_upd_last,
    output wire [      `GD_ACQ_W-1:0] m_upd_count,
    output wire [ `GD_BANK_GEN_W-1:0] m_upd_gen,

    // result
    output wire                   m_res_valid,
    output wire [`GD_CHAIN_W-1:0] m_res_chain,
    output wire [            2:0] m_res_code,

    // occupancy
    output wire m_busy_acc,
    output wire m_busy_fact
);

  localparam NUM_COLS = 41;
  localparam NUM_COEF = 40;
  localparam MANT_W = 24;
  localparam ACC_W = 61;
  localparam FX_W = 34;
  localparam NUM_LANES = 128;
  localparam NUM_GROUPS = 8;
  localparam INDEX_W = (NUM_OBS > 1) ? $clog2(NUM_OBS) : 1;
  localparam EXP_W = `GD_EXP_W;
  localparam CHAIN_W = `GD_CHAIN_W;
  localparam GEN_W = `GD_BANK_GEN_W;
  localparam COEF_W = `GD_COEF_CPLX_W;
  localparam IDX_W = `GD_COEF_IDX_W;
  localparam ACQ_W = `GD_ACQ_W;
  localparam [2:0] DRAIN_STEP = 3'd3;

  localparam ACC_IDLE = 3'd0;
  localparam ACC_LOOKUP = 3'd1;
  localparam ACC_CHECK = 3'd2;
  localparam ACC_DISCARD = 3'd3;
  localparam ACC_RUN = 3'd4;
  localparam ACC_FLUSH = 3'd5;
  localparam ACC_DRAIN = 3'd6;

  localparam FACT_IDLE = 3'd0;
  localparam FACT_PREP = 3'd1;
  localparam FACT_CHOL = 3'd2;
  localparam FACT_UPDATE = 3'd3;
  localparam FACT_LOOKUP = 3'd4;
  localparam FACT_CHECK = 3'd5;
  localparam FACT_SEND = 3'd6;

  // column map of the basis table: data stream and order
  function integer col_stream;
    input integer col;
    begin
      if (col < 34) col_stream = 0;
      else if (col < 37) col_stream = 1;
      else if (col < 40) col_stream = 2;
      else col_stream = 3;
    end
  endfunction

  function integer col_order;
    input integer col;
    begin
      if (col < 7) col_order = col + 1;
      else if (col < 22) col_order = (col - 7) % 5 + 1;
      else if (col < 30) col_order = (col % 2 == 0) ? 3 : 5;
      else if (col < 34) col_order = 3;
      else if (col == 35 || col == 38) col_order = 3;
      else col_order = 1;
    end
  endfunction

  function [3:0] cap_exp;
    input [EXP_W-1:0] value;
    begin
      cap_exp = (value > 15) ? 4'd15 : value[3:0];
    end
  endfunction

  integer             col;

  // registered settings
  reg     [      1:0] mu_reg;
  reg     [      4:0] tikh_reg;
  reg     [      4:0] pivot_reg;
  reg     [ACQ_W-1:0] acq_reg;
  reg     [     31:0] min_drive_reg;
  reg     [     31:0] coef_bound_reg;

  always @(posedge clk) begin
    mu_reg <= s_mu;
    tikh_reg <= s_tikh;
    pivot_reg <= s_pivot;
    acq_reg <= s_acq;
    min_drive_reg <= s_min_drive;
    coef_bound_reg <= s_coef_bound;
  end

  // The solver spans much of the die, so it takes the reset before the last stage of the
  // tree and places one last stage for its own registers, each part and each lane group.
  wire reset_n;
  wire arb_reset_n;
  wire basis_reset_n;
  wire store_reset_n;
  wire prep_reset_n;
  wire chol_reset_n;
  wire update_reset_n;
  wire coef_reset_n;

  gd_reset_stage u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .m_rst_n(reset_n)
  );

  gd_reset_stage u_reset_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .m_rst_n(arb_reset_n)
  );

  gd_reset_stage u_reset_basis (
      .clk    (clk),
      .rst_n  (rst_n),
      .m_rst_n(basis_reset_n)
  );

  gd_reset_stage u_reset_store (
      .clk    (clk),
      .rst_n  (rst_n),
      .m_rst_n(store_reset_n)
  );

  gd_reset_stage u_reset_prep (
      .clk    (clk),
      .rst_n  (rst_n),
      .m_rst_n(prep_reset_n)
  );

  gd_reset_stage u_reset_chol (
      .clk    (clk),
      .rst_n  (rst_n),
      .m_rst_n(chol_reset_n)
  );

  gd_reset_stage u_reset_update (
      .clk    (clk),
      .rst_n  (rst_n),
      .m_rst_n(update_reset_n)
  );

  gd_reset_stage u_reset_coef (
      .clk    (clk),
      .rst_n  (rst_n),
      .m_rst_n(coef_reset_n)
  );

  // arbiter and accumulation side

  reg  [        2:0] acc_state_reg;
  reg  [INDEX_W-1:0] acc_input_reg;
  wire               arb_valid;
  wire [INDEX_W-1:0] arb_index;
  wire               stream_release;
  wire               acc_take;

  gd_solve_arb #(
      .NUM_OBS(NUM_OBS),
      .INDEX_W(INDEX_W)
  ) u_arb (
      .clk      (clk),
      .rst_n    (arb_reset_n),
      .s_request(s_sv_valid),
      .s_take   (acc_take),
      .m_valid  (arb_valid),
      .m_index  (arb_index),
      .s_release(stream_release)
  );

  // header of the granted stream
  reg     [    CHAIN_W-1:0] hdr_chain_reg;
  reg     [      GEN_W-1:0] hdr_gen_reg;
  reg     [            1:0] hdr_live_reg;
  reg     [  `GD_ENV_W-1:0] hdr_env_max_reg;
  reg     [           31:0] hdr_drive_reg;
  reg     [    3*EXP_W-1:0] hdr_exp_reg;
  reg     [`GD_SHIFT_W-1:0] hdr_shift_reg;
  reg     [      GEN_W-1:0] acc_cur_gen_reg;

  // granted input
  reg                       in_valid;
  reg                       in_last;
  reg     [   `GD_IQ_W-1:0] in_x;
  reg                       in_clip;
  reg     [   `GD_IQ_W-1:0] in_a;
  reg     [   `GD_IQ_W-1:0] in_b;
  reg     [   `GD_IQ_W-1:0] in_e;
  integer                   obs;

  always @(*) begin
    in_valid = 1'b0;
    in_last = 1'b0;
    in_x = {`GD_IQ_W{1'b0}};
    in_clip = 1'b0;
    in_a = {`GD_IQ_W{1'b0}};
    in_b = {`GD_IQ_W{1'b0}};
    in_e = {`GD_IQ_W{1'b0}};
    for (obs = 0; obs < NUM_OBS; obs = obs + 1) begin
      if (acc_input_reg == obs[INDEX_W-1:0]) begin
        in_valid = s_sv_valid[obs];
        in_last = s_sv_last[obs];
        in_x = s_sv_x[obs*`GD_IQ_W+:`GD_IQ_W];
        in_clip = s_sv_clip[obs];
        in_a = s_sv_a[obs*`GD_IQ_W+:`GD_IQ_W];
        in_b = s_sv_b[obs*`GD_IQ_W+:`GD_IQ_W];
        in_e = s_sv_e[obs*`GD_IQ_W+:`GD_IQ_W];
      end
    end
  end

  wire basis_ready;
  wire basis_done;
  wire [NUM_COLS*2*MANT_W-1:0] basis_col;
  wire [2:0] lane_step;
  wire lane_valid;
  wire lane_clear;
  wire [29:0] power_shift;
  reg basis_start_reg;
  reg drain_wait_reg;
  wire drain_busy;
  reg drain_seen_reg;
  wire drain_start;
  reg acc_res_valid_reg;
  reg [2:0] acc_res_code_reg;
  reg [CHAIN_W-1:0] acc_res_chain_reg;
  reg crd_req_reg;
  reg handoff_reg;
  reg [2:0] fact_state_reg;
  wire crd_done;
  wire [ACQ_W-1:0] crd_count;
  wire fact_idle = (fact_state_reg == FACT_IDLE) && !handoff_reg;

  wire discard_end = (acc_state_reg == ACC_DISCARD) && in_valid && in_last;
  wire run_end = (acc_state_reg == ACC_RUN) && in_valid && basis_ready && in_last;

  assign acc_take = (acc_state_reg == ACC_IDLE) && arb_valid && !acc_res_valid_reg;
  assign stream_release = discard_end || run_end;
  // the drain overwrites the store, so it waits until the factorization side is idle
  assign drain_start = (acc_state_reg == ACC_FLUSH) && drain_wait_reg && fact_idle &&
      crd_done && (lane_step == DRAIN_STEP);

  genvar ready_index;
  generate
    for (ready_index = 0; ready_index < NUM_OBS; ready_index = ready_index + 1) begin : g_ready
      assign s_sv_ready[ready_index] = (acc_input_reg == ready_index) &&
          (((acc_state_reg == ACC_RUN) && basis_ready) || (acc_state_reg == ACC_DISCARD));
    end
  endgenerate

  wire acc_result_taken;

  always @(posedge clk) begin
    if (!reset_n) begin
      acc_state_reg <= ACC_IDLE;
      acc_input_reg <= {INDEX_W{1'b0}};
      basis_start_reg <= 1'b0;
      drain_wait_reg <= 1'b0;
      drain_seen_reg <= 1'b0;
      acc_res_valid_reg <= 1'b0;
      crd_req_reg <= 1'b0;
      handoff_reg <= 1'b0;
    end else begin
      basis_start_reg <= 1'b0;
      crd_req_reg <= 1'b0;
      handoff_reg <= 1'b0;
      if (acc_result_taken) acc_res_valid_reg <= 1'b0;
      case (acc_state_reg)
        ACC_IDLE: begin
          if (acc_take) begin
            acc_input_reg <= arb_index;
            acc_state_reg <= ACC_LOOKUP;
          end
        end

        ACC_LOOKUP: acc_state_reg <= ACC_CHECK;

        ACC_CHECK: begin
          if (acc_cur_gen_reg != hdr_gen_reg || hdr_drive_reg < min_drive_reg) begin
            acc_res_valid_reg <= 1'b1;
            acc_res_chain_reg <= hdr_chain_reg;
            acc_res_code_reg <= (acc_cur_gen_reg != hdr_gen_reg) ? `GD_RES_STALE :
                `GD_RES_LOW_DRIVE;
            acc_state_reg <= ACC_DISCARD;
          end else begin
            crd_req_reg <= 1'b1;
            basis_start_reg <= 1'b1;
            acc_state_reg <= ACC_RUN;
          end
        end

        ACC_DISCARD: begin
          if (discard_end) acc_state_reg <= ACC_IDLE;
        end

        ACC_RUN: begin
          if (run_end) begin
            acc_state_reg  <= ACC_FLUSH;
            drain_wait_reg <= 1'b0;
          end
        end

        ACC_FLUSH: begin
          if (basis_done) drain_wait_reg <= 1'b1;
          if (drain_start) begin
            acc_state_reg  <= ACC_DRAIN;
            drain_seen_reg <= 1'b0;
          end
        end

        ACC_DRAIN: begin
          if (drain_busy) drain_seen_reg <= 1'b1;
          if (drain_seen_reg && !drain_busy) begin
            handoff_reg   <= 1'b1;
            acc_state_reg <= ACC_IDLE;
          end
        end

        default: acc_state_reg <= ACC_IDLE;
      endcase
    end
  end

  // header capture and chain lookups
  integer hdr_obs;
  integer chain;

  always @(posedge clk) begin
    for (hdr_obs = 0; hdr_obs < NUM_OBS; hdr_obs = hdr_obs + 1) begin
      if (acc_state_reg == ACC_IDLE && acc_take && arb_index == hdr_obs[INDEX_W-1:0]) begin
        hdr_chain_reg <= s_sv_chain[hdr_obs*CHAIN_W+:CHAIN_W];
        hdr_gen_reg <= s_sv_gen[hdr_obs*GEN_W+:GEN_W];
        hdr_live_reg <= s_sv_nbr_live[hdr_obs*2+:2];
        hdr_env_max_reg <= s_sv_env_max[hdr_obs*`GD_ENV_W+:`GD_ENV_W];
        hdr_drive_reg <= s_sv_drive[hdr_obs*32+:32];
        // the exponent of e is not taken, because e enters the lanes without rounding
        hdr_exp_reg <= s_sv_exp[hdr_obs*4*EXP_W+:3*EXP_W];
      end
    end
    acc_cur_gen_reg <= {GEN_W{1'b0}};
    hdr_shift_reg   <= {`GD_SHIFT_W{1'b0}};
    for (chain = 0; chain < NUM_CHAINS; chain = chain + 1) begin
      if (hdr_chain_reg == chain[CHAIN_W-1:0]) begin
        acc_cur_gen_reg <= s_ch_gen[chain*GEN_W+:GEN_W];
        hdr_shift_reg   <= s_ch_shift[chain*`GD_SHIFT_W+:`GD_SHIFT_W];
      end
    end
  end

  gd_solve_basis #(
      .NUM_COLS(NUM_COLS),
      .MANT_W  (MANT_W)
  ) u_basis (
      .clk          (clk),
      .rst_n        (basis_reset_n),
      .s_start      (basis_start_reg),
      .s_env_max    (hdr_env_max_reg),
      .s_shift      (hdr_shift_reg),
      .s_exp        (hdr_exp_reg),
      .s_valid      ((acc_state_reg == ACC_RUN) && in_valid),
      .s_ready      (basis_ready),
      .s_x          (in_x),
      .s_clip       (in_clip),
      .s_a          (in_a),
      .s_b          (in_b),
      .s_e          (in_e),
      .s_last       (in_last),
      .m_col        (basis_col),
      .m_lane_step  (lane_step),
      .m_lane_valid (lane_valid),
      .m_lane_clear (lane_clear),
      .m_done       (basis_done),
      .m_power_shift(power_shift)
  );

  wire                          store_wr_en;
  wire [                   6:0] store_wr_addr;
  wire [NUM_GROUPS*2*ACC_W-1:0] store_wr_data;

  gd_solve_lanes #(
      .NUM_LANES (NUM_LANES),
      .NUM_CHAINS(NUM_GROUPS),
      .NUM_COLS  (NUM_COLS),
      .MANT_W    (MANT_W),
      .ACC_W     (ACC_W)
  ) u_lanes (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_col        (basis_col),
      .s_step       (lane_step),
      .s_valid      (lane_valid),
      .s_clear      (lane_clear),
      .s_drain_start(drain_start),
      .m_drain_busy (drain_busy),
      .m_wr_en      (store_wr_en),
      .m_wr_addr    (store_wr_addr),
      .m_wr_data    (store_wr_data)
  );

  assign m_crd_req   = crd_req_reg;
  assign m_crd_chain = hdr_chain_reg;

  // job handed to the factorization side

  reg  [   CHAIN_W-1:0] job_chain_reg;
  reg  [     GEN_W-1:0] job_gen_reg;
  reg  [  NUM_COEF-1:0] job_keep_reg;
  reg  [NUM_COLS*6-1:0] job_col_exp_reg;
  reg  [           4:0] job_tikh_reg;
  reg  [           4:0] job_pivot_reg;
  reg  [           1:0] job_mu_shift_reg;
  reg  [     ACQ_W-1:0] job_count_reg;
  reg  [          31:0] job_bound_reg;
  reg  [     GEN_W-1:0] fact_cur_gen_reg;

  wire [           3:0] exp_stream       [0:3];
  assign exp_stream[0] = cap_exp(hdr_exp_reg[0*EXP_W+:EXP_W]);
  assign exp_stream[1] = cap_exp(hdr_exp_reg[1*EXP_W+:EXP_W]);
  assign exp_stream[2] = cap_exp(hdr_exp_reg[2*EXP_W+:EXP_W]);
  assign exp_stream[3] = 4'd0;

  always @(posedge clk) begin
    if (handoff_reg) begin
      job_chain_reg <= hdr_chain_reg;
      job_gen_reg   <= hdr_gen_reg;
      for (col = 0; col < NUM_COEF; col = col + 1) begin
        job_keep_reg[col] <= (col >= 34 && col < 37) ? hdr_live_reg[0] :
            (col >= 37) ? hdr_live_reg[1] : 1'b1;
      end
      for (col = 0; col < NUM_COLS; col = col + 1) begin
        job_col_exp_reg[col*6+:6] <= {2'b00, exp_stream[col_stream(col)]} +
            ((col_order(col) == 1) ? 6'd0 : {1'b0, power_shift[(col_order(col)-2)*5+:5]});
      end
      job_tikh_reg <= tikh_reg;
      job_pivot_reg <= pivot_reg;
      // a set still in acquisition takes the full step
      job_mu_shift_reg <= (crd_count < acq_reg) ? 2'd0 : mu_reg;
      job_count_reg <= (crd_count == `GD_ACQ_MAX) ? `GD_ACQ_MAX : crd_count + 1'b1;
      job_bound_reg <= coef_bound_reg;
    end
    fact_cur_gen_reg <= {GEN_W{1'b0}};
    for (chain = 0; chain < NUM_CHAINS; chain = chain + 1) begin
      if (job_chain_reg == chain[CHAIN_W-1:0]) fact_cur_gen_reg <= s_ch_gen[chain*GEN_W+:GEN_W];
    end
  end

  // factorization side

  wire               prep_done;
  wire               prep_rd_en;
  wire [        9:0] prep_rd_entry;
  wire               scale_valid;
  wire [        5:0] scale_index;
  wire [        7:0] scale_shift_u;
  wire [        7:0] scale_shift_r;
  wire [   FX_W-1:0] scale_diag_u;
  wire [   FX_W-1:0] scale_diag_r;
  wire [   FX_W-1:0] scale_threshold;
  wire               scale_keep;
  wire [        5:0] scale_exp;
  wire [        4:0] guard;
  wire               chol_done;
  wire               rank_fail;
  wire               chol_rd_en;
  wire [        9:0] chol_rd_entry;
  wire               solution_valid;
  wire [        5:0] solution_index;
  wire [ 2*FX_W-1:0] solution_data;
  wire               update_done;
  wire               bound_fail;
  wire               store_rd_valid;
  wire [2*ACC_W-1:0] store_rd_data;
  reg                prep_start_reg;
  reg                chol_start_reg;
  reg                update_start_reg;

  gd_solve_store #(
      .NUM_BANKS(NUM_GROUPS),
      .WORD_W   (2 * ACC_W)
  ) u_store (
      .clk       (clk),
      .rst_n     (store_reset_n),
      .s_wr_en   (store_wr_en),
      .s_wr_addr (store_wr_addr),
      .s_wr_data (store_wr_data),
      .s_rd_en   (prep_rd_en || chol_rd_en),
      .s_rd_entry(prep_rd_en ? prep_rd_entry : chol_rd_entry),
      .m_rd_valid(store_rd_valid),
      .m_rd_data (store_rd_data)
  );

  gd_solve_prep #(
      .NUM_COLS(NUM_COLS),
      .ACC_W   (ACC_W),
      .FX_W    (FX_W)
  ) u_prep (
      .clk            (clk),
      .rst_n          (prep_reset_n),
      .s_start        (prep_start_reg),
      .m_done         (prep_done),
      .s_tikh         (job_tikh_reg),
      .s_pivot        (job_pivot_reg),
      .s_keep         (job_keep_reg),
      .s_col_exp      (job_col_exp_reg),
      .m_rd_en        (prep_rd_en),
      .m_rd_entry     (prep_rd_entry),
      .s_rd_valid     (store_rd_valid && fact_state_reg == FACT_PREP),
      .s_rd_data      (store_rd_data[ACC_W-1:0]),
      .m_col_valid    (scale_valid),
      .m_col_index    (scale_index),
      .m_col_shift_u  (scale_shift_u),
      .m_col_shift_r  (scale_shift_r),
      .m_col_diag_u   (scale_diag_u),
      .m_col_diag_r   (scale_diag_r),
      .m_col_threshold(scale_threshold),
      .m_col_keep     (scale_keep),
      .m_col_exp      (scale_exp),
      .m_guard        (guard)
  );

  gd_solve_chol #(
      .NUM_COLS(NUM_COLS),
      .ACC_W   (ACC_W),
      .FX_W    (FX_W)
  ) u_chol (
      .clk            (clk),
      .rst_n          (chol_reset_n),
      .s_start        (chol_start_reg),
      .m_done         (chol_done),
      .m_rank_fail    (rank_fail),
      .s_col_valid    (scale_valid),
      .s_col_index    (scale_index),
      .s_col_shift_u  (scale_shift_u),
      .s_col_shift_r  (scale_shift_r),
      .s_col_diag_u   (scale_diag_u),
      .s_col_diag_r   (scale_diag_r),
      .s_col_threshold(scale_threshold),
      .s_col_keep     (scale_keep),
      .s_guard        (guard),
      .m_rd_en        (chol_rd_en),
      .m_rd_entry     (chol_rd_entry),
      .s_rd_valid     (store_rd_valid && fact_state_reg == FACT_CHOL),
      .s_rd_data      (store_rd_data),
      .m_y_valid      (solution_valid),
      .m_y_index      (solution_index),
      .m_y_data       (solution_data)
  );

  wire              upd_rd_en;
  wire [ IDX_W-1:0] upd_rd_addr;
  wire [COEF_W-1:0] upd_rd_data;
  wire              upd_wr_en;
  wire [ IDX_W-1:0] upd_wr_addr;
  wire [COEF_W-1:0] upd_wr_data;
  wire              send_pop;
  wire              send_last;

  gd_solve_update #(
      .NUM_COLS(NUM_COLS),
      .FX_W    (FX_W)
  ) u_update (
      .clk          (clk),
      .rst_n        (update_reset_n),
      .s_start      (update_start_reg),
      .m_done       (update_done),
      .m_bound_fail (bound_fail),
      .s_col_valid  (scale_valid),
      .s_col_index  (scale_index),
      .s_col_shift_r(scale_shift_r),
      .s_col_keep   (scale_keep),
      .s_col_exp    (scale_exp),
      .s_y_valid    (solution_valid),
      .s_y_index    (solution_index),
      .s_y_data     (solution_data),
      .s_guard      (guard),
      .s_mu_shift   (job_mu_shift_reg),
      .s_bound      (job_bound_reg),
      .m_rd_en      (upd_rd_en),
      .m_rd_addr    (upd_rd_addr),
      .s_rd_data    (upd_rd_data),
      .m_wr_en      (upd_wr_en),
      .m_wr_addr    (upd_wr_addr),
      .m_wr_data    (upd_wr_data)
  );

  // coefficient slots and the update job
  gd_solve_coef u_coef (
      .clk          (clk),
      .rst_n        (coef_reset_n),
      .s_crd_start  (crd_req_reg),
      .s_crd_valid  (s_crd_valid),
      .s_crd_coef   (s_crd_coef),
      .s_crd_last   (s_crd_last),
      .s_crd_count  (s_crd_count),
      .m_crd_done   (crd_done),
      .m_crd_count  (crd_count),
      .s_handoff    (handoff_reg),
      .s_upd_rd_en  (upd_rd_en),
      .s_upd_rd_addr(upd_rd_addr),
      .m_upd_rd_data(upd_rd_data),
      .s_upd_wr_en  (upd_wr_en),
      .s_upd_wr_addr(upd_wr_addr),
      .s_upd_wr_data(upd_wr_data),
      .s_send       (fact_state_reg == FACT_SEND),
      .m_job_valid  (m_upd_valid),
      .s_job_ready  (m_upd_ready),
      .m_job_coef   (m_upd_coef),
      .m_job_last   (m_upd_last)
  );

  assign send_pop = m_upd_valid && m_upd_ready;
  assign send_last = m_upd_last;

  assign m_upd_chain = job_chain_reg;
  assign m_upd_count = job_count_reg;
  assign m_upd_gen = job_gen_reg;

  // factorization sequence and its result
  reg       fact_res_valid;
  reg [2:0] fact_res_code;

  always @(posedge clk) begin
    if (!reset_n) begin
      fact_state_reg   <= FACT_IDLE;
      prep_start_reg   <= 1'b0;
      chol_start_reg   <= 1'b0;
      update_start_reg <= 1'b0;
    end else begin
      prep_start_reg   <= 1'b0;
      chol_start_reg   <= 1'b0;
      update_start_reg <= 1'b0;
      case (fact_state_reg)
        FACT_IDLE: begin
          if (handoff_reg) begin
            fact_state_reg <= FACT_PREP;
            prep_start_reg <= 1'b1;
          end
        end

        FACT_PREP: begin
          if (prep_done) begin
            fact_state_reg <= FACT_CHOL;
            chol_start_reg <= 1'b1;
          end
        end

        FACT_CHOL: begin
          if (chol_done) begin
            if (rank_fail) begin
              fact_state_reg <= FACT_IDLE;
            end else begin
              fact_state_reg   <= FACT_UPDATE;
              update_start_reg <= 1'b1;
            end
          end
        end

        FACT_UPDATE: begin
          if (update_done) begin
            fact_state_reg <= bound_fail ? FACT_IDLE : FACT_LOOKUP;
          end
        end

        FACT_LOOKUP: fact_state_reg <= FACT_CHECK;

        FACT_CHECK: begin
          fact_state_reg <= (fact_cur_gen_reg != job_gen_reg) ? FACT_IDLE : FACT_SEND;
        end

        FACT_SEND: begin
          if (send_pop && send_last) fact_state_reg <= FACT_IDLE;
        end

        default: fact_state_reg <= FACT_IDLE;
      endcase
    end
  end

  always @(*) begin
    fact_res_valid = 1'b0;
    fact_res_code  = `GD_RES_NONE;
    case (fact_state_reg)
      FACT_CHOL: begin
        fact_res_valid = chol_done && rank_fail;
        fact_res_code  = `GD_RES_RANK;
      end
      FACT_UPDATE: begin
        fact_res_valid = update_done && bound_fail;
        fact_res_code  = `GD_RES_BOUND;
      end
      FACT_CHECK: begin
        fact_res_valid = (fact_cur_gen_reg != job_gen_reg);
        fact_res_code  = `GD_RES_STALE;
      end
      FACT_SEND: begin
        fact_res_valid = send_pop && send_last;
        fact_res_code  = `GD_RES_UPDATED;
      end
      default: begin
        fact_res_valid = 1'b0;
        fact_res_code  = `GD_RES_NONE;
      end
    endcase
  end

  // one result port, the factorization side first
  reg               res_valid_reg;
  reg [CHAIN_W-1:0] res_chain_reg;
  reg [        2:0] res_code_reg;

  assign acc_result_taken = acc_res_valid_reg && !fact_res_valid;

  always @(posedge clk) begin
    if (!reset_n) begin
      res_valid_reg <= 1'b0;
      res_code_reg  <= `GD_RES_NONE;
    end else begin
      res_valid_reg <= fact_res_valid || acc_res_valid_reg;
      res_code_reg  <= fact_res_valid ? fact_res_code : acc_res_code_reg;
    end
    res_chain_reg <= fact_res_valid ? job_chain_reg : acc_res_chain_reg;
  end

  assign m_res_valid = res_valid_reg;
  assign m_res_chain = res_chain_reg;
  assign m_res_code  = res_code_reg;

  reg busy_acc_reg;
  reg busy_fact_reg;

  always @(posedge clk) begin
    if (!reset_n) begin
      busy_acc_reg  <= 1'b0;
      busy_fact_reg <= 1'b0;
    end else begin
      busy_acc_reg <= (acc_state_reg == ACC_RUN) || (acc_state_reg == ACC_FLUSH) ||
          (acc_state_reg == ACC_DRAIN);
      busy_fact_reg <= !fact_idle;
    end
  end

  assign m_busy_acc  = busy_acc_reg;
  assign m_busy_fact = busy_fact_reg;

endmodule
