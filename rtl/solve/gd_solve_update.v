`include "gd_defs.vh"

module gd_solve_update #(
    parameter NUM_COLS = 41,
    parameter FX_W     = 34
) (
    input  wire clk,
    input  wire rst_n,
    input  wire s_start,
    output wire m_done,
    output wire m_bound_fail,

    // scaling from the preparation, one column per cycle
    input wire       s_col_valid,
    input wire [5:0] s_col_index,
    input wire [7:0] s_col_shift_r,
    input wire       s_col_keep,
    input wire [5:0] s_col_exp,

    // solution, one row per cycle
    input wire              s_y_valid,
    input wire [       5:0] s_y_index,
    input wire [2*FX_W-1:0] s_y_data,

    input wire [ 4:0] s_guard,
    input wire [ 1:0] s_mu_shift,
    input wire [31:0] s_bound,

    // active set in, new set out, same slot
    output wire                       m_rd_en,
    output wire [ `GD_COEF_IDX_W-1:0] m_rd_addr,
    input  wire [`GD_COEF_CPLX_W-1:0] s_rd_data,
    output wire                       m_wr_en,
    output wire [ `GD_COEF_IDX_W-1:0] m_wr_addr,
    output wire [`GD_COEF_CPLX_W-1:0] m_wr_data
);

  localparam NUM_COEF = NUM_COLS - 1;
  localparam CPX_W = 2 * FX_W;
  localparam SHIFT_W = 10;
  localparam DW_W = 44;
  localparam W_W = DW_W + 1;
  localparam [DW_W-1:0] DW_MAX = {1'b0, {(DW_W - 1) {1'b1}}};
  localparam [DW_W-1:0] DW_MIN = {1'b1, {(DW_W - 1) {1'b0}}};

  // y * 2^shift as a Q8.24 step, saturated
  function [DW_W-1:0] scale_step;
    input [FX_W-1:0] value;
    input signed [SHIFT_W-1:0] shift;
    reg signed [DW_W+FX_W+63:0] wide;
    begin
      if (shift > 63) begin
        wide = (value == {FX_W{1'b0}}) ? {(DW_W + FX_W + 64) {1'b0}} :
            value[FX_W-1] ? {1'b1, {(DW_W + FX_W + 63) {1'b0}}} :
            {1'b0, {(DW_W + FX_W + 63) {1'b1}}};
      end else if (shift >= 0) begin
        wide = $signed({{(DW_W + 64) {value[FX_W-1]}}, value}) <<< shift[5:0];
      end else if (shift < -63) begin
        wide = {(DW_W + FX_W + 64) {value[FX_W-1]}};
      end else begin
        wide = $signed({{(DW_W + 64) {value[FX_W-1]}}, value}) >>> (-shift);
      end
      if (wide > $signed({{(FX_W + 64) {1'b0}}, DW_MAX})) scale_step = DW_MAX;
      else if (wide < $signed({{(FX_W + 64) {1'b1}}, DW_MIN})) scale_step = DW_MIN;
      else scale_step = wide[DW_W-1:0];
    end
  endfunction

  // |value| > bound as the signs of bound - value and bound + value, one carry chain each
  // instead of a negation followed by a compare
  function above_bound;
    input signed [W_W-1:0] value;
    input [31:0] bound;
    reg signed [W_W:0] bound_wide;
    reg signed [W_W:0] below;
    reg signed [W_W:0] above;
    begin
      bound_wide  = $signed({{(W_W - 31) {1'b0}}, bound});
      below       = bound_wide - {value[W_W-1], value};
      above       = bound_wide + {value[W_W-1], value};
      above_bound = below[W_W] || above[W_W];
    end
  endfunction

  // solution and scaling of the job, kept per column
  wire [NUM_COEF*CPX_W-1:0] y_all;
  wire [NUM_COLS*8-1:0] shift_r_all;
  wire [NUM_COLS*6-1:0] col_exp_all;
  wire [NUM_COEF-1:0] keep_all;
  reg [4:0] guard_reg;
  reg [31:0] bound_reg;

  always @(posedge clk) begin
    guard_reg <= s_guard;
    bound_reg <= s_bound;
  end

  genvar col;
  generate
    for (col = 0; col < NUM_COLS; col = col + 1) begin : g_col
      reg [7:0] shift_r_reg;
      reg [5:0] col_exp_reg;

      always @(posedge clk) begin
        if (s_col_valid && s_col_index == col) begin
          shift_r_reg <= s_col_shift_r;
          col_exp_reg <= s_col_exp;
        end
      end

      assign shift_r_all[col*8+:8] = shift_r_reg;
      assign col_exp_all[col*6+:6] = col_exp_reg;

      if (col < NUM_COEF) begin : g_coef
        reg [CPX_W-1:0] y_reg;
        reg keep_reg;

        always @(posedge clk) begin
          if (s_col_valid && s_col_index == col) keep_reg <= s_col_keep;
          if (s_y_valid && s_y_index == col) y_reg <= s_y_data;
        end

        assign y_all[col*CPX_W+:CPX_W] = y_reg;
        assign keep_all[col] = keep_reg;
      end
    end
  endgenerate

  reg run_reg;
  reg [5:0] col_reg;
  reg [NUM_COEF-1:0] col_hot_reg;
  reg bound_fail_reg;

  // Column selects are AND-OR over a one-hot copy of the column, so each select bit drives
  // one column. The binary count alone would fan out to every word and miss the clock.
  reg [CPX_W-1:0] y_col;
  reg [7:0] shift_r_col;
  reg [5:0] col_exp_col;
  reg keep_col;
  integer col_index;

  always @(*) begin
    y_col = {CPX_W{1'b0}};
    shift_r_col = 8'd0;
    col_exp_col = 6'd0;
    keep_col = 1'b0;
    for (col_index = 0; col_index < NUM_COEF; col_index = col_index + 1) begin
      y_col = y_col | (y_all[col_index*CPX_W+:CPX_W] & {CPX_W{col_hot_reg[col_index]}});
      shift_r_col = shift_r_col | (shift_r_all[col_index*8+:8] & {8{col_hot_reg[col_index]}});
      col_exp_col = col_exp_col | (col_exp_all[col_index*6+:6] & {6{col_hot_reg[col_index]}});
      keep_col = keep_col | (keep_all[col_index] & col_hot_reg[col_index]);
    end
  end

  // stage 1: read the active coefficient, select y and its shift
  wire signed [SHIFT_W-1:0] shift_col = $signed({{2{shift_r_col[7]}}, shift_r_col});
  wire signed [SHIFT_W-1:0] shift_e = $signed(
      {{2{shift_r_all[NUM_COEF*8+7]}}, shift_r_all[NUM_COEF*8+:8]}
  );
  wire signed [SHIFT_W-1:0] exp_col = $signed({4'd0, col_exp_col});
  wire signed [SHIFT_W-1:0] exp_e = $signed({4'd0, col_exp_all[NUM_COEF*6+:6]});
  wire signed [SHIFT_W-1:0] step_shift = $signed(
      {5'd0, guard_reg}
  ) + shift_col + exp_col - shift_e - exp_e - $signed(
      {8'd0, s_mu_shift}
  ) - 6;

  reg s1_valid_reg;
  reg [5:0] s1_col_reg;
  reg [CPX_W-1:0] s1_y_reg;
  reg signed [SHIFT_W-1:0] s1_shift_reg;
  reg s1_keep_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
      col_reg <= 6'd0;
      col_hot_reg <= {{(NUM_COEF - 1) {1'b0}}, 1'b1};
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= run_reg;
      if (s_start) begin
        run_reg <= 1'b1;
        col_reg <= 6'd0;
        col_hot_reg <= {{(NUM_COEF - 1) {1'b0}}, 1'b1};
      end else if (run_reg) begin
        col_reg <= col_reg + 6'd1;
        col_hot_reg <= {col_hot_reg[NUM_COEF-2:0], 1'b0};
        if (col_reg == NUM_COEF - 1) run_reg <= 1'b0;
      end
    end
    s1_col_reg <= col_reg;
    s1_y_reg <= y_col;
    s1_shift_reg <= step_shift;
    s1_keep_reg <= keep_col;
  end

  // the active coefficient leaves gd_solve_coef through a register, so the column waits a
  // cycle for it
  reg wait_valid_reg;
  reg [5:0] wait_col_reg;
  reg [CPX_W-1:0] wait_y_reg;
  reg signed [SHIFT_W-1:0] wait_shift_reg;
  reg wait_keep_reg;

  always @(posedge clk) begin
    if (!rst_n) wait_valid_reg <= 1'b0;
    else wait_valid_reg <= s1_valid_reg;
    wait_col_reg <= s1_col_reg;
    wait_y_reg <= s1_y_reg;
    wait_shift_reg <= s1_shift_reg;
    wait_keep_reg <= s1_keep_reg;
  end

  // stage 2: scaled step and the active coefficient; the add has a stage of its own,
  // because the shift, its saturation and the add miss the clock in one
  reg s2_valid_reg;
  reg [5:0] s2_col_reg;
  reg [DW_W-1:0] s2_step_i_reg;
  reg [DW_W-1:0] s2_step_q_reg;
  reg [`GD_COEF_CPLX_W-1:0] s2_coef_reg;

  always @(posedge clk) begin
    if (!rst_n) s2_valid_reg <= 1'b0;
    else s2_valid_reg <= wait_valid_reg;
    s2_col_reg <= wait_col_reg;
    s2_step_i_reg <= wait_keep_reg ? scale_step(
        wait_y_reg[FX_W-1:0], wait_shift_reg
    ) : {DW_W{1'b0}};
    s2_step_q_reg <= wait_keep_reg ? scale_step(
        wait_y_reg[CPX_W-1:FX_W], wait_shift_reg
    ) : {DW_W{1'b0}};
    s2_coef_reg <= s_rd_data;
  end

  // stage 3: new coefficient
  // The add is split at bit SPLIT_W with both upper sums formed and one picked by the lower
  // carry. Built as one sum it becomes a ripple of 44 full adders that misses the clock.
  localparam SPLIT_W = 24;
  localparam HIGH_W = W_W - SPLIT_W;

  wire [W_W-1:0] coef_i_wide = {{(W_W - 32) {s2_coef_reg[31]}}, s2_coef_reg[31:0]};
  wire [W_W-1:0] coef_q_wide = {{(W_W - 32) {s2_coef_reg[63]}}, s2_coef_reg[63:32]};
  wire [W_W-1:0] step_i_wide = {s2_step_i_reg[DW_W-1], s2_step_i_reg};
  wire [W_W-1:0] step_q_wide = {s2_step_q_reg[DW_W-1], s2_step_q_reg};
  wire [SPLIT_W:0] low_i = {1'b0, coef_i_wide[SPLIT_W-1:0]} + {1'b0, step_i_wide[SPLIT_W-1:0]};
  wire [SPLIT_W:0] low_q = {1'b0, coef_q_wide[SPLIT_W-1:0]} + {1'b0, step_q_wide[SPLIT_W-1:0]};
  wire [HIGH_W-1:0] high_i = coef_i_wide[W_W-1:SPLIT_W] + step_i_wide[W_W-1:SPLIT_W];
  wire [HIGH_W-1:0] high_q = coef_q_wide[W_W-1:SPLIT_W] + step_q_wide[W_W-1:SPLIT_W];
  wire [HIGH_W-1:0] high_i_carry = coef_i_wide[W_W-1:SPLIT_W] + step_i_wide[W_W-1:SPLIT_W] + 1'b1;
  wire [HIGH_W-1:0] high_q_carry = coef_q_wide[W_W-1:SPLIT_W] + step_q_wide[W_W-1:SPLIT_W] + 1'b1;

  reg s3_valid_reg;
  reg [5:0] s3_col_reg;
  reg signed [W_W-1:0] s3_w_i_reg;
  reg signed [W_W-1:0] s3_w_q_reg;

  always @(posedge clk) begin
    if (!rst_n) s3_valid_reg <= 1'b0;
    else s3_valid_reg <= s2_valid_reg;
    s3_col_reg <= s2_col_reg;
    s3_w_i_reg <= {low_i[SPLIT_W] ? high_i_carry : high_i, low_i[SPLIT_W-1:0]};
    s3_w_q_reg <= {low_q[SPLIT_W] ? high_q_carry : high_q, low_q[SPLIT_W-1:0]};
  end

  // stage 4: bound check and write back
  reg done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bound_fail_reg <= 1'b0;
      done_reg <= 1'b0;
    end else begin
      done_reg <= s3_valid_reg && s3_col_reg == NUM_COEF - 1;
      if (s_start) bound_fail_reg <= 1'b0;
      else if (s3_valid_reg && (above_bound(
              s3_w_i_reg, bound_reg
          ) || above_bound(
              s3_w_q_reg, bound_reg
          )))
        bound_fail_reg <= 1'b1;
    end
  end

  assign m_rd_en = run_reg;
  assign m_rd_addr = col_reg;
  assign m_wr_en = s3_valid_reg;
  assign m_wr_addr = s3_col_reg;
  assign m_wr_data = {s3_w_q_reg[31:0], s3_w_i_reg[31:0]};
  assign m_done = done_reg;
  assign m_bound_fail = bound_fail_reg;

endmodule
