`include "gd_defs.vh"

module gd_align_math #(
    parameter DELAY_W = 24,
    parameter POWER_W = 44,
    parameter CROSS_W = 45,
    parameter INV_W   = 24
) (
    input wire clk,
    input wire rst_n,

    // fractional delay from the correlation peak
    input  wire               s_frac_start,
    input  wire [        6:0] s_peak,
    input  wire [       31:0] s_left,
    input  wire [       31:0] s_center,
    input  wire [       31:0] s_right,
    output wire               m_frac_done,
    output wire [DELAY_W-1:0] m_delay,

    // gain, inverse gain, error metric and drive from the window sums
    input  wire                 s_gain_start,
    input  wire [  POWER_W-1:0] s_sxx,
    input  wire [  POWER_W-1:0] s_syy,
    input  wire [  CROSS_W-1:0] s_syx_re,
    input  wire [  CROSS_W-1:0] s_syx_im,
    output wire                 m_gain_done,
    output wire [         31:0] m_gain,
    output wire [  2*INV_W-1:0] m_inv,
    output wire [`GD_ERR_W-1:0] m_err,
    output wire [         31:0] m_drive
);

  localparam FRAC_W = 16;
  localparam WIDE_W = 48;
  localparam MANT_W = 24;
  localparam OP_W = 25;
  localparam PRODUCT_W = 2 * OP_W;
  localparam ROUND_W = PRODUCT_W + 1;
  localparam EXP_W = 9;
  localparam COUNT_W = 6;
  localparam GAIN_W = 16;
  localparam LAG_W = 8;

  // constants
  localparam [LAG_W-1:0] LAG_CENTER = 8'd64;
  localparam [6:0] PEAK_LAST = 7'd127;
  localparam signed [OP_W-1:0] DRIVE_SCALE = 25'sd17476;
  localparam signed [EXP_W-1:0] EXP_MANT = 9'sd24;
  localparam signed [EXP_W-1:0] RS_GAIN = 9'sd56;
  localparam signed [EXP_W-1:0] RS_INV = 9'sd30;
  localparam signed [EXP_W-1:0] RS_DRIVE = 9'sd26;
  localparam signed [EXP_W-1:0] RS_QUOTIENT = 9'sd23;
  localparam signed [EXP_W-1:0] RS_FRAC = 9'sd31;
  localparam signed [EXP_W-1:0] RS_EXACT = 9'sd0;
  localparam OP_LATENCY = 7;
  localparam WAIT_W = 3;
  localparam [WAIT_W-1:0] WAIT_OP = OP_LATENCY;

  // states
  localparam STATE_W = 5;
  localparam [STATE_W-1:0] STATE_IDLE = 5'd0;
  localparam [STATE_W-1:0] STATE_FRAC_SUM = 5'd1;
  localparam [STATE_W-1:0] STATE_FRAC_DEN = 5'd2;
  localparam [STATE_W-1:0] STATE_FRAC_CHECK = 5'd3;
  localparam [STATE_W-1:0] STATE_FRAC_RECIP = 5'd4;
  localparam [STATE_W-1:0] STATE_FRAC_DELTA = 5'd5;
  localparam [STATE_W-1:0] STATE_FRAC_LAG = 5'd6;
  localparam [STATE_W-1:0] STATE_COUNT = 5'd7;
  localparam [STATE_W-1:0] STATE_NORM = 5'd8;
  localparam [STATE_W-1:0] STATE_CHECK = 5'd9;
  localparam [STATE_W-1:0] STATE_RECIP_X = 5'd10;
  localparam [STATE_W-1:0] STATE_GAIN_I = 5'd11;
  localparam [STATE_W-1:0] STATE_GAIN_Q = 5'd12;
  localparam [STATE_W-1:0] STATE_SQUARE_I = 5'd13;
  localparam [STATE_W-1:0] STATE_SQUARE_Q = 5'd14;
  localparam [STATE_W-1:0] STATE_MAG = 5'd15;
  localparam [STATE_W-1:0] STATE_RECIP_M = 5'd16;
  localparam [STATE_W-1:0] STATE_QUOT_I = 5'd17;
  localparam [STATE_W-1:0] STATE_INV_I = 5'd18;
  localparam [STATE_W-1:0] STATE_QUOT_Q = 5'd19;
  localparam [STATE_W-1:0] STATE_INV_Q = 5'd20;
  localparam [STATE_W-1:0] STATE_DRIVE = 5'd24;
  localparam [STATE_W-1:0] STATE_GAIN_DONE = 5'd25;
  localparam [STATE_W-1:0] STATE_MAG_LOW = 5'd26;
  localparam [STATE_W-1:0] STATE_MAG_HIGH = 5'd27;

  function [COUNT_W-1:0] leading_zeros;
    input [WIDE_W-1:0] value;
    integer bit_index;
    reg found;
    begin
      leading_zeros = {COUNT_W{1'b0}};
      found = 1'b0;
      for (bit_index = WIDE_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (value[bit_index]) begin
          found = 1'b1;
        end else if (!found) begin
          leading_zeros = leading_zeros + 1'b1;
        end
      end
    end
  endfunction

  function [COUNT_W-1:0] leading_signs;
    input [WIDE_W-1:0] value;
    integer bit_index;
    reg found;
    begin
      leading_signs = {COUNT_W{1'b0}};
      found = 1'b0;
      for (bit_index = WIDE_W - 2; bit_index >= 0; bit_index = bit_index - 1) begin
        if (value[bit_index] != value[WIDE_W-1]) begin
          found = 1'b1;
        end else if (!found) begin
          leading_signs = leading_signs + 1'b1;
        end
      end
    end
  endfunction

  // signed clamp of a rounded result to width bits
  function signed [ROUND_W-1:0] clamp;
    input signed [ROUND_W-1:0] value;
    input over_pos;
    input over_neg;
    input integer width;
    reg signed [ROUND_W-1:0] high;
    reg signed [ROUND_W-1:0] low;
    begin
      high = (51'sd1 <<< (width - 1)) - 51'sd1;
      low  = -(51'sd1 <<< (width - 1));
      if (over_pos || (value > high)) begin
        clamp = high;
      end else if (over_neg || (value < low)) begin
        clamp = low;
      end else begin
        clamp = value;
      end
    end
  endfunction

  reg         [  STATE_W-1:0] state_reg;
  reg         [  STATE_W-1:0] state_next;
  reg                         busy_reg;
  reg                         busy_next;
  reg         [   WAIT_W-1:0] wait_reg;
  reg         [   WAIT_W-1:0] wait_next;
  reg                         frac_done_reg;
  reg                         frac_done_next;
  reg                         gain_done_reg;
  reg                         gain_done_next;

  // shared multiply and rounding shift
  reg signed  [     OP_W-1:0] op_a_next;
  reg signed  [     OP_W-1:0] op_b_next;
  reg signed  [    EXP_W-1:0] op_rs_next;
  reg signed  [     OP_W-1:0] op_a_reg;
  reg signed  [     OP_W-1:0] op_b_reg;
  reg signed  [    EXP_W-1:0] op_rs_reg;
  reg signed  [    EXP_W-1:0] rs1_reg;
  reg signed  [    EXP_W-1:0] rs2_reg;
  reg signed  [    EXP_W-1:0] rs3_reg;
  reg signed  [    EXP_W-1:0] rs4_reg;
  reg signed  [  ROUND_W-1:0] pre_reg;
  reg                         pre_pos_reg;
  reg                         pre_neg_reg;
  reg signed  [  ROUND_W-1:0] result_reg;
  reg                         result_pos_reg;
  reg                         result_neg_reg;
  wire signed [PRODUCT_W-1:0] product;

  gd_align_math_mul #(
      .A_W(OP_W),
      .B_W(OP_W)
  ) u_mul (
      .clk      (clk),
      .s_a      (op_a_reg),
      .s_b      (op_b_reg),
      .m_product(product)
  );

  wire signed [ROUND_W-1:0] product_wide = {product[PRODUCT_W-1], product};
  wire                      product_zero = product == {PRODUCT_W{1'b0}};
  wire signed [  EXP_W-1:0] rs_less = rs4_reg - 9'sd1;
  wire        [        5:0] rs_shift = (rs_less > 9'sd50) ? 6'd50 : rs_less[5:0];
  wire signed [ROUND_W-1:0] pre_half = pre_reg >>> 1;
  wire signed [ROUND_W-1:0] pre_carry = {{(ROUND_W - 1) {1'b0}}, pre_reg[0]};

  // negative shifts only arise when the result is far out of range, so they saturate
  always @(posedge clk) begin
    op_a_reg  <= op_a_next;
    op_b_reg  <= op_b_next;
    op_rs_reg <= op_rs_next;
    rs1_reg   <= op_rs_reg;
    rs2_reg   <= rs1_reg;
    rs3_reg   <= rs2_reg;
    rs4_reg   <= rs3_reg;
    if (rs4_reg[EXP_W-1]) begin
      pre_reg     <= {ROUND_W{1'b0}};
      pre_pos_reg <= !product_zero && !product[PRODUCT_W-1];
      pre_neg_reg <= product[PRODUCT_W-1];
    end else if (rs4_reg == RS_EXACT) begin
      pre_reg     <= {product, 1'b0};
      pre_pos_reg <= 1'b0;
      pre_neg_reg <= 1'b0;
    end else begin
      pre_reg     <= product_wide >>> rs_shift;
      pre_pos_reg <= 1'b0;
      pre_neg_reg <= 1'b0;
    end
    result_reg     <= pre_half + pre_carry;
    result_pos_reg <= pre_pos_reg;
    result_neg_reg <= pre_neg_reg;
  end

  // shared reciprocal
  reg               recip_valid_reg;
  reg               recip_valid_next;
  reg  [WIDE_W-1:0] recip_value_reg;
  reg  [WIDE_W-1:0] recip_value_next;
  wire              recip_ready;
  wire              recip_done;
  wire [       5:0] recip_shift;
  wire [MANT_W-1:0] recip_mant;

  gd_recip_seq u_recip (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(recip_valid_reg),
      .s_ready(recip_ready),
      .s_value(recip_value_reg),
      .m_valid(recip_done),
      .m_shift(recip_shift),
      .m_recip(recip_mant)
  );

  // operands of the fractional fit
  reg [6:0] peak_reg;
  reg [31:0] left_reg;
  reg [31:0] center_reg;
  reg [31:0] right_reg;
  reg signed [34:0] num_reg;
  reg signed [34:0] half_reg;
  reg [35:0] den_reg;
  reg [5:0] shift_reg;
  reg [MANT_W-1:0] recip_reg;
  reg signed [FRAC_W:0] delta_reg;
  reg [DELAY_W-1:0] delay_reg;

  // operands of the gain step
  reg [POWER_W-1:0] sxx_reg;
  reg [CROSS_W-1:0] syx_re_reg;
  reg [CROSS_W-1:0] syx_im_reg;
  reg [COUNT_W-1:0] sxx_zeros_reg;
  reg [COUNT_W-1:0] syx_signs_reg;
  reg [MANT_W-1:0] sxx_mant_reg;
  reg signed [MANT_W-1:0] syx_re_mant_reg;
  reg signed [MANT_W-1:0] syx_im_mant_reg;
  reg signed [EXP_W-1:0] sxx_exp_reg;
  reg signed [EXP_W-1:0] syx_exp_reg;
  reg [5:0] shift_x_reg;
  reg [MANT_W-1:0] recip_x_reg;
  reg [5:0] shift_m_reg;
  reg [MANT_W-1:0] recip_m_reg;
  reg [WIDE_W-1:0] square_i_reg;
  reg [WIDE_W-1:0] square_q_reg;
  reg [WIDE_W-1:0] mag_reg;
  reg mag_carry_reg;
  reg signed [OP_W-1:0] quotient_reg;
  reg [GAIN_W-1:0] gain_i_reg;
  reg [GAIN_W-1:0] gain_q_reg;
  reg [INV_W-1:0] inv_i_reg;
  reg [INV_W-1:0] inv_q_reg;
  reg metric_ready_reg;
  reg [31:0] drive_reg;

  // widened views
  wire [WIDE_W-1:0] sxx_wide = {{(WIDE_W - POWER_W) {1'b0}}, sxx_reg};
  wire [WIDE_W-1:0] syx_re_wide = {{(WIDE_W - CROSS_W) {syx_re_reg[CROSS_W-1]}}, syx_re_reg};
  wire [WIDE_W-1:0] syx_im_wide = {{(WIDE_W - CROSS_W) {syx_im_reg[CROSS_W-1]}}, syx_im_reg};
  wire [COUNT_W-1:0] re_signs = leading_signs(syx_re_wide);
  wire [COUNT_W-1:0] im_signs = leading_signs(syx_im_wide);

  // mantissas keep the upper half of the normalized value
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WIDE_W-1:0] sxx_norm = sxx_wide << sxx_zeros_reg;
  wire [WIDE_W-1:0] syx_re_norm = syx_re_wide << syx_signs_reg;
  wire [WIDE_W-1:0] syx_im_norm = syx_im_wide << syx_signs_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  wire signed [EXP_W-1:0] sxx_zeros_exp = {{(EXP_W - COUNT_W) {1'b0}}, sxx_zeros_reg};
  wire signed [EXP_W-1:0] syx_signs_exp = {{(EXP_W - COUNT_W) {1'b0}}, syx_signs_reg};
  wire signed [EXP_W-1:0] shift_x_exp = {{(EXP_W - 6) {1'b0}}, shift_x_reg};
  wire signed [EXP_W-1:0] shift_m_exp = {{(EXP_W - 6) {1'b0}}, shift_m_reg};
  wire signed [OP_W-1:0] sxx_op = {1'b0, sxx_mant_reg};
  wire signed [OP_W-1:0] re_op = {syx_re_mant_reg[MANT_W-1], syx_re_mant_reg};
  wire signed [OP_W-1:0] im_op = {syx_im_mant_reg[MANT_W-1], syx_im_mant_reg};
  wire signed [OP_W-1:0] im_neg_op = -im_op;
  wire signed [OP_W-1:0] recip_x_op = {1'b0, recip_x_reg};
  wire signed [OP_W-1:0] recip_m_op = {1'b0, recip_m_reg};

  // fractional fit operands
  wire signed [34:0] left_wide = {3'b000, left_reg};
  wire signed [34:0] center_wide = {3'b000, center_reg};
  wire signed [34:0] right_wide = {3'b000, right_reg};
  wire signed [WIDE_W-1:0] num_wide = {{(WIDE_W - 35) {num_reg[34]}}, num_reg};
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [WIDE_W-1:0] num_norm = num_wide <<< shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [OP_W-1:0] num_op = num_norm[WIDE_W-1:WIDE_W-OP_W];
  // each use keeps the low bits of a clamped value
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ROUND_W-1:0] delta_clamped = clamp(
      result_reg, result_pos_reg, result_neg_reg, FRAC_W + 1
  );
  wire [LAG_W-1:0] lag = {1'b0, peak_reg} - LAG_CENTER;
  wire edge_peak = (peak_reg == 7'd0) || (peak_reg == PEAK_LAST);

  // rounded results of the gain step
  wire signed [ROUND_W-1:0] gain_clamped = clamp(
      result_reg, result_pos_reg, result_neg_reg, GAIN_W
  );
  wire signed [ROUND_W-1:0] inv_clamped = clamp(result_reg, result_pos_reg, result_neg_reg, INV_W);
  wire signed [ROUND_W-1:0] quot_clamped = clamp(result_reg, result_pos_reg, result_neg_reg, OP_W);
  wire signed [ROUND_W-1:0] drive_clamped = clamp(result_reg, result_pos_reg, result_neg_reg, 33);
  /* verilator lint_on UNUSEDSIGNAL */

  // error code, formed beside the gain from the exact sums
  wire metric_done;

  gd_align_metric #(
      .POWER_W(POWER_W),
      .CROSS_W(CROSS_W)
  ) u_metric (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_start ((state_reg == STATE_IDLE) && !s_frac_start && s_gain_start),
      .s_sxx   (s_sxx),
      .s_syy   (s_syy),
      .s_syx_re(s_syx_re),
      .s_syx_im(s_syx_im),
      .m_done  (metric_done),
      .m_code  (m_err)
  );

  always @(*) begin
    state_next       = state_reg;
    busy_next        = busy_reg;
    wait_next        = wait_reg;
    frac_done_next   = 1'b0;
    gain_done_next   = 1'b0;
    op_a_next        = op_a_reg;
    op_b_next        = op_b_reg;
    op_rs_next       = op_rs_reg;
    recip_valid_next = recip_valid_reg && !recip_ready;
    recip_value_next = recip_value_reg;

    // every op state issues once and takes the rounded result OP_LATENCY cycles later
    if (busy_reg) begin
      wait_next = wait_reg - 1'b1;
    end

    case (state_reg)
      STATE_IDLE: begin
        if (s_frac_start) begin
          state_next = STATE_FRAC_SUM;
        end else if (s_gain_start) begin
          state_next = STATE_COUNT;
        end
      end

      // fractional delay
      STATE_FRAC_SUM: begin
        state_next = STATE_FRAC_DEN;
      end

      STATE_FRAC_DEN: begin
        state_next = STATE_FRAC_CHECK;
      end

      STATE_FRAC_CHECK: begin
        if (edge_peak || (den_reg == 36'd0)) begin
          state_next = STATE_FRAC_LAG;
        end else begin
          state_next       = STATE_FRAC_RECIP;
          recip_valid_next = 1'b1;
          recip_value_next = {{(WIDE_W - 36) {1'b0}}, den_reg};
        end
      end

      STATE_FRAC_RECIP: begin
        if (recip_done) begin
          state_next = STATE_FRAC_DELTA;
        end
      end

      STATE_FRAC_DELTA: begin
        if (!busy_reg) begin
          busy_next  = 1'b1;
          wait_next  = WAIT_OP;
          op_a_next  = num_op;
          op_b_next  = {1'b0, recip_reg};
          op_rs_next = RS_FRAC;
        end else if (wait_reg == 1) begin
          busy_next  = 1'b0;
          state_next = STATE_FRAC_LAG;
        end
      end

      STATE_FRAC_LAG: begin
        state_next     = STATE_IDLE;
        frac_done_next = 1'b1;
      end

      // normalize the sums to 24-bit mantissas
      STATE_COUNT: begin
        state_next = STATE_NORM;
      end

      STATE_NORM: begin
        state_next = STATE_CHECK;
      end

      STATE_CHECK: begin
        if ((sxx_reg == {POWER_W{1'b0}}) ||
            ((syx_re_mant_reg == {MANT_W{1'b0}}) && (syx_im_mant_reg == {MANT_W{1'b0}}))) begin
          state_next = STATE_DRIVE;
        end else begin
          state_next       = STATE_RECIP_X;
          recip_valid_next = 1'b1;
          recip_value_next = sxx_wide;
        end
      end

      // gain = syx / sxx
      STATE_RECIP_X: begin
        if (recip_done) begin
          state_next = STATE_GAIN_I;
        end
      end

      STATE_GAIN_I, STATE_GAIN_Q: begin
        if (!busy_reg) begin
          busy_next  = 1'b1;
          wait_next  = WAIT_OP;
          op_a_next  = (state_reg == STATE_GAIN_I) ? re_op : im_op;
          op_b_next  = recip_x_op;
          op_rs_next = RS_GAIN - syx_exp_reg - shift_x_exp;
        end else if (wait_reg == 1) begin
          busy_next  = 1'b0;
          state_next = (state_reg == STATE_GAIN_I) ? STATE_GAIN_Q : STATE_SQUARE_I;
        end
      end

      // |syx|^2 in mantissa units
      STATE_SQUARE_I, STATE_SQUARE_Q: begin
        if (!busy_reg) begin
          busy_next  = 1'b1;
          wait_next  = WAIT_OP;
          op_a_next  = (state_reg == STATE_SQUARE_I) ? re_op : im_op;
          op_b_next  = (state_reg == STATE_SQUARE_I) ? re_op : im_op;
          op_rs_next = RS_EXACT;
        end else if (wait_reg == 1) begin
          busy_next  = 1'b0;
          state_next = (state_reg == STATE_SQUARE_I) ? STATE_SQUARE_Q : STATE_MAG_LOW;
        end
      end

      // |syx|^2 summed in two halves

      STATE_MAG_LOW: begin

        state_next = STATE_MAG_HIGH;

      end


      STATE_MAG_HIGH: begin

        state_next = STATE_MAG;

      end


      STATE_MAG: begin
        state_next       = STATE_RECIP_M;
        recip_valid_next = 1'b1;
      end

      // inverse gain = sxx conj(syx) / |syx|^2
      STATE_RECIP_M: begin
        if (recip_done) begin
          state_next = STATE_QUOT_I;
        end
      end

      STATE_QUOT_I, STATE_QUOT_Q: begin
        if (!busy_reg) begin
          busy_next  = 1'b1;
          wait_next  = WAIT_OP;
          op_a_next  = sxx_op;
          op_b_next  = (state_reg == STATE_QUOT_I) ? re_op : im_neg_op;
          op_rs_next = RS_QUOTIENT;
        end else if (wait_reg == 1) begin
          busy_next  = 1'b0;
          state_next = (state_reg == STATE_QUOT_I) ? STATE_INV_I : STATE_INV_Q;
        end
      end

      STATE_INV_I, STATE_INV_Q: begin
        if (!busy_reg) begin
          busy_next  = 1'b1;
          wait_next  = WAIT_OP;
          op_a_next  = quotient_reg;
          op_b_next  = recip_m_op;
          op_rs_next = RS_INV - sxx_exp_reg + syx_exp_reg - shift_m_exp;
        end else if (wait_reg == 1) begin
          busy_next  = 1'b0;
          state_next = (state_reg == STATE_INV_I) ? STATE_QUOT_Q : STATE_DRIVE;
        end
      end

      // mean |x|^2 as sxx * 17476 / 2^26, which is sxx / 3840 low by 1.6e-5
      STATE_DRIVE: begin
        if (!busy_reg) begin
          busy_next  = 1'b1;
          wait_next  = WAIT_OP;
          op_a_next  = sxx_op;
          op_b_next  = DRIVE_SCALE;
          op_rs_next = RS_DRIVE - sxx_exp_reg;
        end else if (wait_reg == 1) begin
          busy_next  = 1'b0;
          state_next = STATE_GAIN_DONE;
        end
      end

      STATE_GAIN_DONE: begin
        if (metric_ready_reg || metric_done) begin
          state_next     = STATE_IDLE;
          gain_done_next = 1'b1;
        end
      end

      default: begin
        state_next = STATE_IDLE;
      end
    endcase

    if (state_reg == STATE_MAG) begin
      recip_value_next = mag_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= STATE_IDLE;
      busy_reg         <= 1'b0;
      wait_reg         <= {WAIT_W{1'b0}};
      frac_done_reg    <= 1'b0;
      gain_done_reg    <= 1'b0;
      recip_valid_reg  <= 1'b0;
      metric_ready_reg <= 1'b0;
    end else begin
      state_reg       <= state_next;
      busy_reg        <= busy_next;
      wait_reg        <= wait_next;
      frac_done_reg   <= frac_done_next;
      gain_done_reg   <= gain_done_next;
      recip_valid_reg <= recip_valid_next;
      if ((state_reg == STATE_IDLE) && s_gain_start) begin
        metric_ready_reg <= 1'b0;
      end else if (metric_done) begin
        metric_ready_reg <= 1'b1;
      end
    end
  end

  // results are reset, the working registers are loaded before use
  always @(posedge clk) begin
    if (!rst_n) begin
      delay_reg  <= {DELAY_W{1'b0}};
      gain_i_reg <= {GAIN_W{1'b0}};
      gain_q_reg <= {GAIN_W{1'b0}};
      inv_i_reg  <= {INV_W{1'b0}};
      inv_q_reg  <= {INV_W{1'b0}};
      drive_reg  <= 32'd0;
    end else begin
      recip_value_reg <= recip_value_next;

      if ((state_reg == STATE_IDLE) && s_frac_start) begin
        peak_reg   <= s_peak;
        left_reg   <= s_left;
        center_reg <= s_center;
        right_reg  <= s_right;
        delta_reg  <= {(FRAC_W + 1) {1'b0}};
      end

      if (state_reg == STATE_FRAC_SUM) begin
        num_reg  <= right_wide - left_wide;
        half_reg <= (center_wide <<< 1) - left_wide;
      end

      if (state_reg == STATE_FRAC_DEN) begin
        den_reg <= {half_reg - right_wide, 1'b0};
      end

      if (recip_done) begin
        shift_reg <= recip_shift;
        recip_reg <= recip_mant;
      end

      if ((state_reg == STATE_FRAC_DELTA) && busy_reg && (wait_reg == 1)) begin
        delta_reg <= delta_clamped[FRAC_W:0];
      end

      if (state_reg == STATE_FRAC_LAG) begin
        delay_reg <= {lag, {FRAC_W{1'b0}}} + {{(DELAY_W - FRAC_W - 1) {delta_reg[FRAC_W]}}, delta_reg};
      end

      // gain step
      if ((state_reg == STATE_IDLE) && s_gain_start) begin
        sxx_reg    <= s_sxx;
        syx_re_reg <= s_syx_re;
        syx_im_reg <= s_syx_im;
        gain_i_reg <= {GAIN_W{1'b0}};
        gain_q_reg <= {GAIN_W{1'b0}};
        inv_i_reg  <= {INV_W{1'b0}};
        inv_q_reg  <= {INV_W{1'b0}};
      end

      if (state_reg == STATE_COUNT) begin
        sxx_zeros_reg <= leading_zeros(sxx_wide);
        syx_signs_reg <= (re_signs < im_signs) ? re_signs : im_signs;
      end

      if (state_reg == STATE_NORM) begin
        sxx_mant_reg    <= sxx_norm[WIDE_W-1:WIDE_W-MANT_W];
        syx_re_mant_reg <= syx_re_norm[WIDE_W-1:WIDE_W-MANT_W];
        syx_im_mant_reg <= syx_im_norm[WIDE_W-1:WIDE_W-MANT_W];
        sxx_exp_reg     <= EXP_MANT - sxx_zeros_exp;
        syx_exp_reg     <= EXP_MANT - syx_signs_exp;
      end

      if ((state_reg == STATE_RECIP_X) && recip_done) begin
        shift_x_reg <= recip_shift;
        recip_x_reg <= recip_mant;
      end
      if ((state_reg == STATE_RECIP_M) && recip_done) begin
        shift_m_reg <= recip_shift;
        recip_m_reg <= recip_mant;
      end

      if (state_reg == STATE_MAG_LOW) begin

        {mag_carry_reg, mag_reg[MANT_W-1:0]} <= {1'b0, square_i_reg[MANT_W-1:0]} +

            {1'b0, square_q_reg[MANT_W-1:0]};

      end

      if (state_reg == STATE_MAG_HIGH) begin

        mag_reg[WIDE_W-1:MANT_W] <= square_i_reg[WIDE_W-1:MANT_W] + square_q_reg[WIDE_W-1:MANT_W] +

            {{(WIDE_W - MANT_W - 1) {1'b0}}, mag_carry_reg};

      end


      if (busy_reg && (wait_reg == 1)) begin
        case (state_reg)
          STATE_GAIN_I:   gain_i_reg <= gain_clamped[GAIN_W-1:0];
          STATE_GAIN_Q:   gain_q_reg <= gain_clamped[GAIN_W-1:0];
          STATE_SQUARE_I: square_i_reg <= result_reg[WIDE_W-1:0];
          STATE_SQUARE_Q: square_q_reg <= result_reg[WIDE_W-1:0];
          STATE_QUOT_I:   quotient_reg <= quot_clamped[OP_W-1:0];
          STATE_QUOT_Q:   quotient_reg <= quot_clamped[OP_W-1:0];
          STATE_INV_I:    inv_i_reg <= inv_clamped[INV_W-1:0];
          STATE_INV_Q:    inv_q_reg <= inv_clamped[INV_W-1:0];
          STATE_DRIVE: drive_reg <= drive_clamped[31:0];
          default: begin
          end
        endcase
      end
    end
  end

  assign m_frac_done = frac_done_reg;
  assign m_delay     = delay_reg;
  assign m_gain_done = gain_done_reg;
  assign m_gain      = {gain_q_reg, gain_i_reg};
  assign m_inv       = {inv_q_reg, inv_i_reg};
  assign m_drive     = drive_reg;

endmodule
