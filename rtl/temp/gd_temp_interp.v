`include "gd_defs.vh"

module gd_temp_interp (
    input wire clk,
    input wire rst_n,

    // step start and settings
    input wire                       s_go,
    input wire [    `GD_CHAIN_W-1:0] s_go_chain,
    input wire [     `GD_TEMP_W-1:0] s_go_temp,
    input wire [     `GD_TEMP_W-1:0] s_go_tset,
    input wire [     `GD_TEMP_W-1:0] s_base,
    input wire [`GD_TEMP_STEP_W-1:0] s_step,
    input wire [               31:0] s_bound,

    // table port
    output wire                        m_tab_req,
    output wire [     `GD_CHAIN_W-1:0] m_tab_chain,
    input  wire                        s_tab_grant,
    input  wire [ `GD_TEMP_POINTS-1:0] s_tab_points,
    output wire                        m_tab_rd_en,
    output wire [`GD_TEMP_POINT_W-1:0] m_tab_point,
    output wire [  `GD_COEF_IDX_W-1:0] m_tab_coef,
    output wire                        m_tab_end,
    input  wire [ `GD_COEF_CPLX_W-1:0] s_tab_rdata,

    // coefficient store of the builder
    output wire                       m_store_req,
    input  wire                       s_store_grant,
    output wire                       m_store_rd_en,
    output wire                       m_store_wr_en,
    output wire [ `GD_COEF_IDX_W-1:0] m_store_col,
    output wire [`GD_COEF_CPLX_W-1:0] m_store_wdata,
    input  wire [`GD_COEF_CPLX_W-1:0] s_store_rdata,

    // outcome
    output wire                  m_busy,
    output wire                  m_done,
    output wire                  m_fail,
    output wire                  m_none,
    output wire [`GD_TEMP_W-1:0] m_temp
);

  localparam TEMP_W = `GD_TEMP_W;
  localparam POINT_W = `GD_TEMP_POINT_W;
  localparam COEF_W = `GD_COEF_IDX_W;
  localparam WORD_W = `GD_COEF_CPLX_W;
  localparam FRAC_W = `GD_TEMP_FRAC_W;
  localparam [TEMP_W-1:0] TEMP_NONE = `GD_TEMP_NONE;
  localparam [COEF_W-1:0] LAST_COEF = `GD_NUM_COEF - 1;
  localparam CNT_W = COEF_W + 2;
  localparam [CNT_W-1:0] LAST_READ = {LAST_COEF, 2'b11};
  localparam DIFF_W = 33;
  localparam SLICE_W = 11;
  localparam PP_W = FRAC_W + SLICE_W;
  localparam PP_HI_W = FRAC_W + 1 + DIFF_W - 2 * SLICE_W;
  localparam PROD_W = PP_HI_W + 2 * SLICE_W;
  localparam SUM_W = 34;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_REQ = 3'd1;
  localparam [STATE_W-1:0] STATE_SETUP = 3'd2;
  localparam [STATE_W-1:0] STATE_RUN = 3'd3;
  localparam [STATE_W-1:0] STATE_TAIL = 3'd4;

  // read slots of one coefficient
  localparam [1:0] SLOT_LO = 2'd0;
  localparam [1:0] SLOT_HI = 2'd1;
  localparam [1:0] SLOT_SET_LO = 2'd2;
  localparam [1:0] SLOT_SET_HI = 2'd3;

  function [31:0] sat32;
    input signed [SUM_W+1:0] value;
    begin
      if (value > $signed(36'sh07fffffff)) begin
        sat32 = 32'h7fffffff;
      end else if (value < -$signed(36'sh080000000)) begin
        sat32 = 32'h80000000;
      end else begin
        sat32 = value[31:0];
      end
    end
  endfunction

  function above_bound;
    input [31:0] value;
    input [31:0] bound;
    reg [32:0] magnitude;
    begin
      magnitude   = value[31] ? {1'b0, ~value} + 33'd1 : {1'b0, value};
      above_bound = magnitude > {1'b0, bound};
    end
  endfunction

  reg  [        STATE_W-1:0] state_reg;
  reg  [    `GD_CHAIN_W-1:0] chain_reg;
  reg  [         TEMP_W-1:0] temp_reg;
  reg  [         TEMP_W-1:0] tset_reg;
  reg                        absolute_reg;
  reg                        grid_start_reg;
  reg                        grid_done_reg;
  reg  [`GD_TEMP_POINTS-1:0] points_reg;
  reg  [         TEMP_W-1:0] base_reg;
  reg  [`GD_TEMP_STEP_W-1:0] step_reg;
  reg  [          CNT_W-1:0] count_reg;
  reg  [         COEF_W-1:0] wr_col_reg;
  reg                        fail_reg;
  reg                        none_reg;
  reg                        done_reg;

  // lower and upper points and weights for T and T_set
  wire                       grid_valid;
  wire                       found_temp;
  wire [        POINT_W-1:0] lo_temp;
  wire [        POINT_W-1:0] hi_temp;
  wire [         FRAC_W-1:0] frac_temp;
  wire                       found_set;
  wire [        POINT_W-1:0] lo_set;
  wire [        POINT_W-1:0] hi_set;
  wire [         FRAC_W-1:0] frac_set;
  wire                       unused_grid_valid;

  gd_temp_grid u_grid_temp (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (grid_start_reg),
      .s_points(points_reg),
      .s_base  (base_reg),
      .s_step  (step_reg),
      .s_temp  (temp_reg),
      .m_valid (grid_valid),
      .m_found (found_temp),
      .m_lo    (lo_temp),
      .m_hi    (hi_temp),
      .m_frac  (frac_temp)
  );

  gd_temp_grid u_grid_set (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (grid_start_reg),
      .s_points(points_reg),
      .s_base  (base_reg),
      .s_step  (step_reg),
      .s_temp  (tset_reg),
      .m_valid (unused_grid_valid),
      .m_found (found_set),
      .m_lo    (lo_set),
      .m_hi    (hi_set),
      .m_frac  (frac_set)
  );

  wire [1:0] slot = count_reg[1:0];
  wire [COEF_W-1:0] read_coef = count_reg[CNT_W-1:2];
  wire running = state_reg == STATE_RUN;
  wire last_read = running && count_reg == LAST_READ;
  wire none_end = state_reg == STATE_SETUP && grid_done_reg && !found_temp;
  wire run_begin = state_reg == STATE_SETUP && grid_done_reg && found_temp && s_store_grant;

  reg [POINT_W-1:0] read_point;

  always @(*) begin
    case (slot)
      SLOT_LO: read_point = lo_temp;
      SLOT_HI: read_point = hi_temp;
      SLOT_SET_LO: read_point = lo_set;
      default: read_point = hi_set;
    endcase
  end

  // sequence
  wire write_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= STATE_IDLE;
      chain_reg      <= {`GD_CHAIN_W{1'b0}};
      temp_reg       <= TEMP_NONE;
      tset_reg       <= TEMP_NONE;
      absolute_reg   <= 1'b0;
      grid_start_reg <= 1'b0;
      grid_done_reg  <= 1'b0;
      points_reg     <= {`GD_TEMP_POINTS{1'b0}};
      base_reg       <= {TEMP_W{1'b0}};
      step_reg       <= {`GD_TEMP_STEP_W{1'b0}};
      count_reg      <= {CNT_W{1'b0}};
      none_reg       <= 1'b0;
      done_reg       <= 1'b0;
    end else begin
      grid_start_reg <= 1'b0;
      done_reg       <= 1'b0;
      case (state_reg)
        STATE_IDLE: begin
          if (s_go) begin
            chain_reg    <= s_go_chain;
            temp_reg     <= s_go_temp;
            tset_reg     <= s_go_tset;
            absolute_reg <= s_go_tset == TEMP_NONE;
            none_reg     <= 1'b0;
            state_reg    <= STATE_REQ;
          end
        end

        STATE_REQ: begin
          if (s_tab_grant) begin
            points_reg     <= s_tab_points;
            base_reg       <= s_base;
            step_reg       <= s_step;
            grid_start_reg <= 1'b1;
            grid_done_reg  <= 1'b0;
            state_reg      <= STATE_SETUP;
          end
        end

        STATE_SETUP: begin
          if (grid_valid) begin
            grid_done_reg <= 1'b1;
          end
          count_reg <= {CNT_W{1'b0}};
          if (none_end) begin
            none_reg  <= 1'b1;
            done_reg  <= 1'b1;
            state_reg <= STATE_IDLE;
          end else if (run_begin) begin
            state_reg <= STATE_RUN;
          end
        end

        STATE_RUN: begin
          count_reg <= count_reg + 1'b1;
          if (last_read) begin
            state_reg <= STATE_TAIL;
          end
        end

        STATE_TAIL: begin
          if (write_last) begin
            done_reg  <= 1'b1;
            state_reg <= STATE_IDLE;
          end
        end

        default: state_reg <= STATE_IDLE;
      endcase
    end
  end

  // table and store data, one cycle after each read
  reg rd_valid_reg;
  reg [1:0] rd_slot_reg;
  reg [WORD_W-1:0] lo_word_reg;
  reg [WORD_W-1:0] set_lo_word_reg;
  reg [WORD_W-1:0] active_reg;

  // e0: pair in
  reg e0_valid_reg;
  reg e0_set_reg;
  reg [WORD_W-1:0] e0_lo_reg;
  reg [WORD_W-1:0] e0_hi_reg;
  reg [FRAC_W-1:0] e0_frac_reg;

  // e1: difference
  reg e1_valid_reg;
  reg e1_set_reg;
  reg [WORD_W-1:0] e1_lo_reg;
  reg [DIFF_W-1:0] e1_diff_i_reg;
  reg [DIFF_W-1:0] e1_diff_q_reg;
  reg [FRAC_W-1:0] e1_frac_reg;

  // e2: partial products
  reg e2_valid_reg;
  reg e2_set_reg;
  reg [WORD_W-1:0] e2_lo_reg;
  reg [PP_W-1:0] e2_pp_lo_i_reg;
  reg [PP_W-1:0] e2_pp_mid_i_reg;
  reg [PP_HI_W-1:0] e2_pp_hi_i_reg;
  reg [PP_W-1:0] e2_pp_lo_q_reg;
  reg [PP_W-1:0] e2_pp_mid_q_reg;
  reg [PP_HI_W-1:0] e2_pp_hi_q_reg;

  // e3: product, rounded
  reg e3_valid_reg;
  reg e3_set_reg;
  reg [WORD_W-1:0] e3_lo_reg;
  reg [PROD_W-1:0] e3_prod_i_reg;
  reg [PROD_W-1:0] e3_prod_q_reg;

  // e4: table value
  reg e4_valid_reg;
  reg e4_set_reg;
  reg [SUM_W+1:0] e4_sum_i_reg;
  reg [SUM_W+1:0] e4_sum_q_reg;

  // e5: saturated
  reg e5_valid_reg;
  reg e5_set_reg;
  reg [WORD_W-1:0] e5_coef_reg;

  // f: new coefficient
  reg [WORD_W-1:0] table_coef_reg;
  reg [WORD_W-1:0] active_hold_reg;
  reg f1_valid_reg;
  reg [SUM_W-1:0] f1_sum_i_reg;
  reg [SUM_W-1:0] f1_sum_q_reg;
  reg f2_valid_reg;
  reg [WORD_W-1:0] f2_coef_reg;
  reg wr_valid_reg;
  reg [WORD_W-1:0] wr_data_reg;

  wire signed [DIFF_W-1:0] diff_i = $signed(
      {e0_hi_reg[31], e0_hi_reg[31:0]}
  ) - $signed(
      {e0_lo_reg[31], e0_lo_reg[31:0]}
  );
  wire signed [DIFF_W-1:0] diff_q = $signed(
      {e0_hi_reg[63], e0_hi_reg[63:32]}
  ) - $signed(
      {e0_lo_reg[63], e0_lo_reg[63:32]}
  );

  // the difference is cut in three 11-bit slices, so each multiply is 17 by 11 bits
  wire signed [PP_HI_W-1:0] pp_hi_i = $signed(
      {1'b0, e1_frac_reg}
  ) * $signed(
      e1_diff_i_reg[DIFF_W-1:2*SLICE_W]
  );
  wire signed [PP_HI_W-1:0] pp_hi_q = $signed(
      {1'b0, e1_frac_reg}
  ) * $signed(
      e1_diff_q_reg[DIFF_W-1:2*SLICE_W]
  );

  localparam [PROD_W-1:0] ROUND_HALF = 1 << 15;

  wire [PROD_W-1:0] prod_i = {e2_pp_hi_i_reg, {(2 * SLICE_W) {1'b0}}} +
      {{(PROD_W - PP_W - SLICE_W) {1'b0}}, e2_pp_mid_i_reg, {SLICE_W{1'b0}}} +
      {{(PROD_W - PP_W) {1'b0}}, e2_pp_lo_i_reg} + ROUND_HALF;
  wire [PROD_W-1:0] prod_q = {e2_pp_hi_q_reg, {(2 * SLICE_W) {1'b0}}} +
      {{(PROD_W - PP_W - SLICE_W) {1'b0}}, e2_pp_mid_q_reg, {SLICE_W{1'b0}}} +
      {{(PROD_W - PP_W) {1'b0}}, e2_pp_lo_q_reg} + ROUND_HALF;

  wire signed [SUM_W+1:0] interp_i = $signed(
      {{4{e3_lo_reg[31]}}, e3_lo_reg[31:0]}
  ) + $signed(
      {e3_prod_i_reg[PROD_W-1], e3_prod_i_reg[PROD_W-1:16]}
  );
  wire signed [SUM_W+1:0] interp_q = $signed(
      {{4{e3_lo_reg[63]}}, e3_lo_reg[63:32]}
  ) + $signed(
      {e3_prod_q_reg[PROD_W-1], e3_prod_q_reg[PROD_W-1:16]}
  );

  wire signed [SUM_W-1:0] delta_i = $signed(
      {{2{active_hold_reg[31]}}, active_hold_reg[31:0]}
  ) + $signed(
      {{2{table_coef_reg[31]}}, table_coef_reg[31:0]}
  ) - $signed(
      {{2{e5_coef_reg[31]}}, e5_coef_reg[31:0]}
  );
  wire signed [SUM_W-1:0] delta_q = $signed(
      {{2{active_hold_reg[63]}}, active_hold_reg[63:32]}
  ) + $signed(
      {{2{table_coef_reg[63]}}, table_coef_reg[63:32]}
  ) - $signed(
      {{2{e5_coef_reg[63]}}, e5_coef_reg[63:32]}
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= 1'b0;
      e0_valid_reg <= 1'b0;
      e1_valid_reg <= 1'b0;
      e2_valid_reg <= 1'b0;
      e3_valid_reg <= 1'b0;
      e4_valid_reg <= 1'b0;
      e5_valid_reg <= 1'b0;
      f1_valid_reg <= 1'b0;
      f2_valid_reg <= 1'b0;
      wr_valid_reg <= 1'b0;
    end else begin
      rd_valid_reg <= running;
      e0_valid_reg <= rd_valid_reg && rd_slot_reg[0];
      e1_valid_reg <= e0_valid_reg;
      e2_valid_reg <= e1_valid_reg;
      e3_valid_reg <= e2_valid_reg;
      e4_valid_reg <= e3_valid_reg;
      e5_valid_reg <= e4_valid_reg;
      f1_valid_reg <= e5_valid_reg && e5_set_reg;
      f2_valid_reg <= f1_valid_reg;
      wr_valid_reg <= f2_valid_reg;
    end
  end

  always @(posedge clk) begin
    rd_slot_reg <= slot;
    if (rd_valid_reg && rd_slot_reg == SLOT_LO) begin
      lo_word_reg <= s_tab_rdata;
    end
    if (rd_valid_reg && rd_slot_reg == SLOT_SET_LO) begin
      set_lo_word_reg <= s_tab_rdata;
    end
    if (rd_valid_reg && rd_slot_reg == SLOT_SET_HI) begin
      active_reg <= s_store_rdata;
    end

    e0_set_reg      <= rd_slot_reg[1];
    e0_lo_reg       <= rd_slot_reg[1] ? set_lo_word_reg : lo_word_reg;
    e0_hi_reg       <= s_tab_rdata;
    e0_frac_reg     <= rd_slot_reg[1] ? frac_set : frac_temp;

    e1_set_reg      <= e0_set_reg;
    e1_lo_reg       <= e0_lo_reg;
    e1_diff_i_reg   <= diff_i;
    e1_diff_q_reg   <= diff_q;
    e1_frac_reg     <= e0_frac_reg;

    e2_set_reg      <= e1_set_reg;
    e2_lo_reg       <= e1_lo_reg;
    e2_pp_lo_i_reg  <= e1_frac_reg * e1_diff_i_reg[SLICE_W-1:0];
    e2_pp_mid_i_reg <= e1_frac_reg * e1_diff_i_reg[2*SLICE_W-1:SLICE_W];
    e2_pp_hi_i_reg  <= pp_hi_i;
    e2_pp_lo_q_reg  <= e1_frac_reg * e1_diff_q_reg[SLICE_W-1:0];
    e2_pp_mid_q_reg <= e1_frac_reg * e1_diff_q_reg[2*SLICE_W-1:SLICE_W];
    e2_pp_hi_q_reg  <= pp_hi_q;

    e3_set_reg      <= e2_set_reg;
    e3_lo_reg       <= e2_lo_reg;
    e3_prod_i_reg   <= prod_i;
    e3_prod_q_reg   <= prod_q;

    e4_set_reg      <= e3_set_reg;
    e4_sum_i_reg    <= interp_i;
    e4_sum_q_reg    <= interp_q;

    e5_set_reg      <= e4_set_reg;
    e5_coef_reg     <= {sat32(e4_sum_q_reg), sat32(e4_sum_i_reg)};

    // the active word of a coefficient lands after its pair for T, so it is held with c(T)
    if (e5_valid_reg && !e5_set_reg) begin
      table_coef_reg  <= e5_coef_reg;
      active_hold_reg <= active_reg;
    end

    f1_sum_i_reg <= absolute_reg ? {{2{table_coef_reg[31]}}, table_coef_reg[31:0]} : delta_i;
    f1_sum_q_reg <= absolute_reg ? {{2{table_coef_reg[63]}}, table_coef_reg[63:32]} : delta_q;
    f2_coef_reg <= {
      sat32({{2{f1_sum_q_reg[SUM_W-1]}}, f1_sum_q_reg}),
      sat32({{2{f1_sum_i_reg[SUM_W-1]}}, f1_sum_i_reg})
    };
    wr_data_reg <= f2_coef_reg;
  end

  // bound check and write count
  always @(posedge clk) begin
    if (!rst_n) begin
      fail_reg   <= 1'b0;
      wr_col_reg <= {COEF_W{1'b0}};
    end else if (s_go && state_reg == STATE_IDLE) begin
      fail_reg   <= 1'b0;
      wr_col_reg <= {COEF_W{1'b0}};
    end else begin
      if (f2_valid_reg && (above_bound(
              f2_coef_reg[31:0], s_bound
          ) || above_bound(
              f2_coef_reg[63:32], s_bound
          ))) begin
        fail_reg <= 1'b1;
      end
      if (wr_valid_reg) begin
        wr_col_reg <= wr_col_reg + 1'b1;
      end
    end
  end

  assign write_last = wr_valid_reg && wr_col_reg == LAST_COEF;

  // store reads in slot 3 and writes in slot 1 of a later coefficient never meet
  assign m_tab_req = state_reg == STATE_REQ;
  assign m_tab_chain = chain_reg;
  assign m_tab_rd_en = running;
  assign m_tab_point = read_point;
  assign m_tab_coef = read_coef;
  assign m_tab_end = last_read || none_end;
  assign m_store_req = state_reg == STATE_SETUP || running || state_reg == STATE_TAIL;
  assign m_store_rd_en = running && slot == SLOT_SET_HI && !absolute_reg;
  assign m_store_wr_en = wr_valid_reg;
  assign m_store_col = wr_valid_reg ? wr_col_reg : read_coef;
  assign m_store_wdata = wr_data_reg;
  assign m_busy = state_reg != STATE_IDLE;
  assign m_done = done_reg;
  assign m_fail = fail_reg;
  assign m_none = none_reg;
  assign m_temp = temp_reg;

  wire unused_found = ^{found_set, unused_grid_valid, e3_prod_i_reg[15:0], e3_prod_q_reg[15:0]};

endmodule
