module gd_solve_prep #(
    parameter NUM_COLS = 41,
    parameter ACC_W    = 61,
    parameter FX_W     = 34
) (
    input  wire clk,
    input  wire rst_n,
    input  wire s_start,
    output wire m_done,

    // settings of the job
    input wire [           4:0] s_tikh,
    input wire [           4:0] s_pivot,
    input wire [  NUM_COLS-2:0] s_keep,
    input wire [NUM_COLS*6-1:0] s_col_exp,

    // store read
    output wire             m_rd_en,
    output wire [      9:0] m_rd_entry,
    input  wire             s_rd_valid,
    input  wire [ACC_W-1:0] s_rd_data,

    // scaling of both factorizations, one column per cycle
    output wire            m_col_valid,
    output wire [     5:0] m_col_index,
    output wire [     7:0] m_col_shift_u,
    output wire [     7:0] m_col_shift_r,
    output wire [FX_W-1:0] m_col_diag_u,
    output wire [FX_W-1:0] m_col_diag_r,
    output wire [FX_W-1:0] m_col_threshold,
    output wire            m_col_keep,
    output wire [     5:0] m_col_exp,
    output wire [     4:0] m_guard
);

  localparam MANT_W = 34;
  localparam EXP_W = 10;
  localparam LAST_COL = NUM_COLS - 1;
  localparam SHIFT_ONE = 15;
  localparam [FX_W-1:0] FX_ONE = 34'h040000000;

  localparam STATE_IDLE = 3'd0;
  localparam STATE_READ = 3'd1;
  localparam STATE_WAIT = 3'd2;
  localparam STATE_SCALE = 3'd3;
  localparam STATE_SUM = 3'd4;
  localparam STATE_NORM = 3'd5;
  localparam STATE_WRITE = 3'd6;
  localparam STATE_DONE = 3'd7;

  // position of the leading one, or zero for zero
  function [5:0] lead_one;
    input [ACC_W-1:0] value;
    integer bit_index;
    begin
      lead_one = 6'd0;
      for (bit_index = 0; bit_index < ACC_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) lead_one = bit_index[5:0];
      end
    end
  endfunction

  // settings of the job and the store data are registered at the port, because the
  // normalization and the scaled compare take most of the cycle
  reg [4:0] tikh_reg;
  reg [4:0] pivot_reg;
  reg [NUM_COLS-2:0] keep_reg;
  reg [NUM_COLS*6-1:0] col_exp_reg;
  reg rd_valid_reg;
  reg [ACC_W-1:0] rd_data_reg;

  always @(posedge clk) begin
    if (!rst_n) rd_valid_reg <= 1'b0;
    else rd_valid_reg <= s_rd_valid;
    rd_data_reg <= s_rd_data;
    tikh_reg <= s_tikh;
    pivot_reg <= s_pivot;
    keep_reg <= s_keep;
    col_exp_reg <= s_col_exp;
  end

  reg [2:0] state_reg;
  reg [5:0] col_reg;
  reg [5:0] rd_col_reg;
  reg [9:0] rd_entry_reg;
  reg rd_en_reg;

  // index space padded to 64 columns
  wire [64*6-1:0] col_exp_pad = {{((64 - NUM_COLS) * 6) {1'b0}}, col_exp_reg};
  wire [63:0] keep_pad = {{(65 - NUM_COLS) {1'b0}}, keep_reg};

  // diagonal of every column as a float
  reg [MANT_W-1:0] diag_mant_reg[0:63];
  reg [5:0] diag_exp_reg[0:63];
  reg [MANT_W-1:0] max_mant_reg;
  reg signed [EXP_W-1:0] max_exp_reg;
  reg max_found_reg;

  // returned diagonal
  wire [ACC_W-1:0] ret_value = rd_data_reg;
  wire ret_zero = ret_value[ACC_W-1] || ret_value == {ACC_W{1'b0}};
  wire [5:0] ret_lead = lead_one(ret_value);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ACC_W-1:0] ret_norm = ret_value << (ACC_W - 1 - ret_lead);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MANT_W-1:0] ret_mant = ret_zero ? {MANT_W{1'b0}} : ret_norm[ACC_W-1:ACC_W-MANT_W];

  wire [5:0] ret_col_exp = col_exp_pad[rd_col_reg*6+:6];
  wire signed [EXP_W-1:0] ret_scaled = $signed(
      {4'd0, ret_lead}
  ) - $signed(
      {3'd0, ret_col_exp, 1'b0}
  );
  wire ret_live = rd_col_reg < LAST_COL && keep_pad[rd_col_reg];
  wire ret_bigger = !max_found_reg || ret_scaled > max_exp_reg ||
      (ret_scaled == max_exp_reg && ret_mant > max_mant_reg);

  // column being scaled
  reg signed [EXP_W-1:0] lambda_exp_reg;
  reg signed [EXP_W-1:0] sum_exp_reg;
  reg [MANT_W:0] sum_mant_reg;
  reg [MANT_W:0] addend_a_reg;
  reg [MANT_W:0] addend_b_reg;
  reg signed [7:0] shift_u_exp_reg;
  reg [FX_W-1:0] threshold_reg;
  reg threshold_round_reg;
  reg signed [EXP_W-1:0] lambda_min_reg;
  reg lambda_found_reg;

  reg out_valid_reg;
  reg [5:0] out_index_reg;
  reg signed [7:0] out_shift_u_reg;
  reg signed [7:0] out_shift_r_reg;
  reg [FX_W-1:0] out_diag_u_reg;
  reg [FX_W-1:0] out_diag_r_reg;
  reg [FX_W-1:0] out_threshold_reg;
  reg out_keep_reg;
  reg [5:0] out_exp_reg;
  reg [4:0] guard_reg;
  reg [MANT_W-1:0] op_mant_reg;
  reg [5:0] op_exp_reg;

  wire [MANT_W-1:0] cur_mant = diag_mant_reg[col_reg];
  wire [5:0] cur_exp = diag_exp_reg[col_reg];
  wire cur_zero = (cur_mant == {MANT_W{1'b0}});
  wire [5:0] cur_col_exp = col_exp_pad[col_reg*6+:6];
  wire cur_is_e = (col_reg == LAST_COL);
  wire cur_live = !cur_is_e && keep_pad[col_reg];
  wire use_lambda = !cur_is_e && max_found_reg;
  wire signed [7:0] cur_half = -$signed({3'd0, cur_exp[5:1]});

  // unregularized diagonal and rank threshold
  wire [FX_W-1:0] cur_diag_u = cur_zero ? {FX_W{1'b0}} :
      (cur_exp[0] ? cur_mant >> 2 : cur_mant >> 3);
  wire [FX_W-1:0] pivot_mask = ~({FX_W{1'b1}} << pivot_reg);

  // regularization term
  wire signed [EXP_W-1:0] lambda_exp = max_exp_reg + $signed(
      {3'd0, cur_col_exp, 1'b0}
  ) - $signed(
      {5'd0, tikh_reg}
  );

  // regularized diagonal: diag plus lambda, aligned to the larger exponent
  // the column's diagonal is taken from the registered copy, because the 41-way select in front
  // of the shift and the add did not fit one cycle
  wire op_zero = (op_mant_reg == {MANT_W{1'b0}});
  wire signed [EXP_W-1:0] op_exp_s = $signed({4'd0, op_exp_reg});
  wire signed [EXP_W-1:0] align_diff = op_exp_s - lambda_exp_reg;
  wire [MANT_W:0] lambda_aligned = (align_diff >= MANT_W) ? {(MANT_W + 1) {1'b0}} :
      {1'b0, max_mant_reg} >> align_diff;
  wire [MANT_W:0] diag_aligned = (-align_diff >= MANT_W) ? {(MANT_W + 1) {1'b0}} :
      {1'b0, op_mant_reg} >> (-align_diff);

  // normalized sum
  wire [MANT_W-1:0] norm_mant = sum_mant_reg[MANT_W] ? sum_mant_reg[MANT_W:1] :
      sum_mant_reg[MANT_W-1:0];
  wire signed [EXP_W-1:0] norm_exp = sum_mant_reg[MANT_W] ? sum_exp_reg + 1 : sum_exp_reg;
  wire signed [EXP_W-1:0] norm_half = norm_exp >>> 1;
  wire [FX_W-1:0] norm_diag = norm_exp[0] ? norm_mant >> 2 : norm_mant >> 3;
  wire signed [EXP_W-1:0] lambda_scaled = lambda_exp_reg - (norm_half <<< 1);

  wire signed [EXP_W-1:0] guard_value = 2 + ((1 - lambda_min_reg) >>> 1);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      col_reg <= 6'd0;
      rd_col_reg <= 6'd0;
      rd_entry_reg <= 10'd0;
      rd_en_reg <= 1'b0;
      out_valid_reg <= 1'b0;
      max_found_reg <= 1'b0;
      lambda_found_reg <= 1'b0;
      guard_reg <= 5'd0;
    end else begin
      rd_en_reg <= 1'b0;
      out_valid_reg <= (state_reg == STATE_WRITE);
      case (state_reg)
        STATE_IDLE: begin
          if (s_start) begin
            state_reg <= STATE_READ;
            col_reg <= 6'd0;
            rd_col_reg <= 6'd0;
            rd_entry_reg <= 10'd0;
            max_found_reg <= 1'b0;
            lambda_found_reg <= 1'b0;
          end
        end

        // diagonals in column order: entry of (j, j) is j * (j + 3) / 2
        STATE_READ: begin
          rd_en_reg <= 1'b1;
          if (rd_en_reg) rd_entry_reg <= rd_entry_reg + {4'd0, col_reg} + 10'd2;
          if (rd_en_reg && col_reg == LAST_COL - 1) state_reg <= STATE_WAIT;
          if (rd_en_reg) col_reg <= col_reg + 6'd1;
        end

        STATE_WAIT: begin
          if (rd_valid_reg && rd_col_reg == LAST_COL) begin
            state_reg <= STATE_SCALE;
            col_reg   <= 6'd0;
          end
        end

        STATE_SCALE: begin
          op_mant_reg <= cur_mant;
          op_exp_reg <= cur_exp;
          shift_u_exp_reg <= cur_half;
          threshold_reg <= cur_diag_u >> pivot_reg;
          threshold_round_reg <= |(cur_diag_u & pivot_mask);
          lambda_exp_reg <= lambda_exp;
          state_reg <= STATE_SUM;
        end

        STATE_SUM: begin
          // rounded up, so that pivot < threshold in gd_solve_post is pivot * 2^PIVOT < diagonal
          threshold_reg <= threshold_reg + {{(FX_W - 1) {1'b0}}, threshold_round_reg};
          if (!use_lambda) begin
            addend_a_reg <= {1'b0, op_mant_reg};
            addend_b_reg <= {(MANT_W + 1) {1'b0}};
            sum_exp_reg  <= op_exp_s;
          end else if (op_zero) begin
            addend_a_reg <= {1'b0, max_mant_reg};
            addend_b_reg <= {(MANT_W + 1) {1'b0}};
            sum_exp_reg  <= lambda_exp_reg;
          end else if (align_diff >= 0) begin
            addend_a_reg <= {1'b0, op_mant_reg};
            addend_b_reg <= lambda_aligned;
            sum_exp_reg  <= op_exp_s;
          end else begin
            addend_a_reg <= {1'b0, max_mant_reg};
            addend_b_reg <= diag_aligned;
            sum_exp_reg  <= lambda_exp_reg;
          end
          state_reg <= STATE_NORM;
        end

        // the aligned add gets a cycle of its own after the shift
        STATE_NORM: begin
          sum_mant_reg <= addend_a_reg + addend_b_reg;
          state_reg <= STATE_WRITE;
        end

        STATE_WRITE: begin
          out_index_reg <= col_reg;
          out_keep_reg  <= cur_live;
          out_exp_reg   <= cur_col_exp;
          if (!cur_live && !cur_is_e) begin
            out_shift_u_reg   <= SHIFT_ONE;
            out_shift_r_reg   <= SHIFT_ONE;
            out_diag_u_reg    <= FX_ONE;
            out_diag_r_reg    <= FX_ONE;
            out_threshold_reg <= {FX_W{1'b0}};
          end else begin
            out_shift_u_reg   <= cur_zero ? SHIFT_ONE : SHIFT_ONE + shift_u_exp_reg;
            out_diag_u_reg    <= cur_diag_u;
            out_threshold_reg <= threshold_reg;
            if (sum_mant_reg == {(MANT_W + 1) {1'b0}}) begin
              out_shift_r_reg <= SHIFT_ONE;
              out_diag_r_reg  <= {FX_W{1'b0}};
            end else begin
              out_shift_r_reg <= SHIFT_ONE - norm_half[7:0];
              out_diag_r_reg  <= norm_diag;
            end
            if (cur_live && use_lambda && (!lambda_found_reg || lambda_scaled < lambda_min_reg)) begin
              lambda_min_reg   <= lambda_scaled;
              lambda_found_reg <= 1'b1;
            end
          end
          if (col_reg == LAST_COL) state_reg <= STATE_DONE;
          else state_reg <= STATE_SCALE;
          col_reg <= col_reg + 6'd1;
        end

        STATE_DONE: begin
          if (!lambda_found_reg || lambda_min_reg >= 0) guard_reg <= 5'd2;
          else if (guard_value > 31) guard_reg <= 5'd31;
          else guard_reg <= guard_value[4:0];
          state_reg <= STATE_IDLE;
        end

        default: state_reg <= STATE_IDLE;
      endcase

      // returned diagonals and the largest scaled diagonal of the live columns
      if (rd_valid_reg) begin
        diag_mant_reg[rd_col_reg] <= ret_mant;
        diag_exp_reg[rd_col_reg] <= ret_lead;
        rd_col_reg <= rd_col_reg + 6'd1;
        if (ret_live && !ret_zero && ret_bigger) begin
          max_mant_reg  <= ret_mant;
          max_exp_reg   <= ret_scaled;
          max_found_reg <= 1'b1;
        end
      end
    end
  end

  reg done_reg;

  always @(posedge clk) begin
    if (!rst_n) done_reg <= 1'b0;
    else done_reg <= (state_reg == STATE_DONE);
  end

  assign m_done = done_reg;
  assign m_rd_en = rd_en_reg;
  assign m_rd_entry = rd_entry_reg;
  assign m_guard = guard_reg;

  assign m_col_valid = out_valid_reg;
  assign m_col_index = out_index_reg;
  assign m_col_shift_u = out_shift_u_reg;
  assign m_col_shift_r = out_shift_r_reg;
  assign m_col_diag_u = out_diag_u_reg;
  assign m_col_diag_r = out_diag_r_reg;
  assign m_col_threshold = out_threshold_reg;
  assign m_col_keep = out_keep_reg;
  assign m_col_exp = out_exp_reg;

endmodule
