`include "gd_defs.vh"

module gd_align_metric #(
    parameter POWER_W = 44,
    parameter CROSS_W = 45
) (
    input wire clk,
    input wire rst_n,

    // exact window sums
    input wire               s_start,
    input wire [POWER_W-1:0] s_sxx,
    input wire [POWER_W-1:0] s_syy,
    input wire [CROSS_W-1:0] s_syx_re,
    input wire [CROSS_W-1:0] s_syx_im,

    // error code of 1 - |syx|^2 / (syy sxx)
    output wire                 m_done,
    output wire [`GD_ERR_W-1:0] m_code
);

  localparam CHUNK_W = 23;
  localparam CHUNKS = 4;
  localparam ACC_W = CHUNK_W * CHUNKS;
  localparam MULT_W = 46;
  localparam MANT_W = 24;
  localparam RECIP_W = 25;
  localparam ZEROS_W = 7;
  localparam SEARCH_W = 128;
  localparam EXP_W = 9;
  localparam COUNT_W = 5;
  localparam ROUND_W = 12;
  localparam FRAC_W = 11;

  // constants
  localparam integer STEPS_POWER = POWER_W / 2;
  localparam integer STEPS_SQUARE = MULT_W / 2;
  localparam integer STEPS_RECIP = RECIP_W;
  localparam integer STEPS_QUOTIENT = (RECIP_W + 1) / 2;
  localparam integer STEPS_RESOLVE = CHUNKS;
  localparam [MANT_W-1:0] RECIP_FIRST = 24'd1 << 22;
  localparam signed [EXP_W-1:0] EXP_BIAS = 9'sd32;
  localparam signed [EXP_W-1:0] EXP_TOP = 9'sd31;
  localparam [`GD_ERR_W-1:0] CODE_UNDEFINED = {`GD_ERR_W{1'b1}};
  localparam [`GD_ERR_W-1:0] CODE_ZERO = {`GD_ERR_W{1'b0}};

  // states
  localparam STATE_W = 4;
  localparam [STATE_W-1:0] STATE_IDLE = 4'd0;
  localparam [STATE_W-1:0] STATE_CHECK = 4'd1;
  localparam [STATE_W-1:0] STATE_POWER = 4'd2;
  localparam [STATE_W-1:0] STATE_POWER_SUM = 4'd3;
  localparam [STATE_W-1:0] STATE_SQUARE_RE = 4'd4;
  localparam [STATE_W-1:0] STATE_SQUARE_IM = 4'd5;
  localparam [STATE_W-1:0] STATE_DIFF_SUM = 4'd6;
  localparam [STATE_W-1:0] STATE_DIFF_CHECK = 4'd7;
  localparam [STATE_W-1:0] STATE_COUNT = 4'd8;
  localparam [STATE_W-1:0] STATE_NORM = 4'd9;
  localparam [STATE_W-1:0] STATE_RECIP = 4'd10;
  localparam [STATE_W-1:0] STATE_QUOTIENT = 4'd11;
  localparam [STATE_W-1:0] STATE_QUOTIENT_SUM = 4'd12;
  localparam [STATE_W-1:0] STATE_ROUND = 4'd13;
  localparam [STATE_W-1:0] STATE_CODE = 4'd14;

  // binary search over a left-aligned copy keeps the count to seven levels
  function [ZEROS_W-1:0] leading_zeros;
    input [ACC_W-1:0] value;
    reg [SEARCH_W-1:0] window;
    integer level;
    begin
      window = {value, {(SEARCH_W - ACC_W) {1'b0}}};
      leading_zeros = {ZEROS_W{1'b0}};
      for (level = ZEROS_W - 1; level >= 0; level = level - 1) begin
        if ((window >> (SEARCH_W - (1 << level))) == {SEARCH_W{1'b0}}) begin
          leading_zeros[level] = 1'b1;
          window = window << (1 << level);
        end
      end
    end
  endfunction

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  reg done_reg;
  reg [`GD_ERR_W-1:0] code_reg;

  // window sums
  reg [POWER_W-1:0] sxx_reg;
  reg [POWER_W-1:0] syy_reg;
  reg [CROSS_W-1:0] syx_re_reg;
  reg [CROSS_W-1:0] syx_im_reg;
  reg undefined_reg;
  reg special_reg;

  // carry-save accumulator, two multiplier bits per cycle
  reg [ACC_W-1:0] sum_reg;
  reg [ACC_W-1:0] carry_reg;
  reg [ACC_W-1:0] multiplicand_reg;
  reg [MULT_W-1:0] multiplier_reg;
  reg subtract_reg;
  reg signed_reg;
  reg chunk_carry_reg;
  reg [ACC_W-1:0] power_reg;

  // normalized operands
  reg [ZEROS_W-1:0] power_zeros_reg;
  reg [ZEROS_W-1:0] diff_zeros_reg;
  reg [MANT_W-1:0] power_mant_reg;
  reg [MANT_W-1:0] diff_mant_reg;
  reg [MANT_W-1:0] remainder_reg;
  reg [MANT_W-1:0] recip_reg;
  reg [FRAC_W-1:0] round_reg;
  reg signed [EXP_W-1:0] exp_reg;

  // partial products; the top multiplier bit of a square has negative weight
  wire last_step = count_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1};
  wire negate_low = subtract_reg;
  wire negate_high = subtract_reg ^ (signed_reg && last_step);
  wire [ACC_W-1:0] shifted = {multiplicand_reg[ACC_W-2:0], 1'b0};
  wire [        ACC_W-1:0] partial_low =
      multiplier_reg[0] ? (negate_low ? ~multiplicand_reg : multiplicand_reg) : {ACC_W{1'b0}};
  wire [        ACC_W-1:0] partial_high =
      multiplier_reg[1] ? (negate_high ? ~shifted : shifted) : {ACC_W{1'b0}};
  wire inject_low = multiplier_reg[0] && negate_low;
  wire inject_high = multiplier_reg[1] && negate_high;

  // 4:2 compression as two rows of full adders, each negation's +1 enters a free carry bit
  wire [ACC_W-1:0] first_sum = sum_reg ^ carry_reg ^ partial_low;
  wire [ACC_W-2:0] first_major = (sum_reg[ACC_W-2:0] & carry_reg[ACC_W-2:0]) |
      (sum_reg[ACC_W-2:0] & partial_low[ACC_W-2:0]) | (carry_reg[ACC_W-2:0] & partial_low[ACC_W-2:0]);
  wire [ACC_W-1:0] first_carry = {first_major, inject_low};
  wire [ACC_W-1:0] second_sum = first_sum ^ first_carry ^ partial_high;
  wire [ACC_W-2:0] second_major = (first_sum[ACC_W-2:0] & first_carry[ACC_W-2:0]) |
      (first_sum[ACC_W-2:0] & partial_high[ACC_W-2:0]) |
      (first_carry[ACC_W-2:0] & partial_high[ACC_W-2:0]);
  wire [ACC_W-1:0] second_carry = {second_major, inject_high};

  // carry-save form resolved one chunk per cycle, lowest first
  wire [        CHUNK_W:0] chunk_total =
      {1'b0, sum_reg[CHUNK_W-1:0]} + {1'b0, carry_reg[CHUNK_W-1:0]} +
      {{CHUNK_W{1'b0}}, chunk_carry_reg};

  // operand views
  wire [ACC_W-1:0] sxx_wide = {{(ACC_W - POWER_W) {1'b0}}, sxx_reg};
  wire [ACC_W-1:0] re_wide = {{(ACC_W - CROSS_W) {syx_re_reg[CROSS_W-1]}}, syx_re_reg};
  wire [ACC_W-1:0] im_wide = {{(ACC_W - CROSS_W) {syx_im_reg[CROSS_W-1]}}, syx_im_reg};
  wire [MULT_W-1:0] syy_mult = {{(MULT_W - POWER_W) {1'b0}}, syy_reg};
  wire [MULT_W-1:0] re_mult = {{(MULT_W - CROSS_W) {syx_re_reg[CROSS_W-1]}}, syx_re_reg};
  wire [MULT_W-1:0] im_mult = {{(MULT_W - CROSS_W) {syx_im_reg[CROSS_W-1]}}, syx_im_reg};
  wire diff_zero = sum_reg == {ACC_W{1'b0}};
  wire diff_negative = sum_reg[ACC_W-1];

  // normalization keeps the top 24 bits of each value
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ACC_W-1:0] power_norm = power_reg << power_zeros_reg;
  wire [ACC_W-1:0] diff_norm = sum_reg << diff_zeros_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  // reciprocal 2^47 / mp, one restoring step per cycle
  wire [RECIP_W-1:0] trial = {remainder_reg, 1'b0};
  wire [RECIP_W:0] trial_diff = {1'b0, trial} - {2'b00, power_mant_reg};
  wire recip_bit = !trial_diff[RECIP_W];

  // rounding of q to 12 bits
  wire quotient_top = sum_reg[47];
  wire [ROUND_W-1:0] round_raw = quotient_top ? sum_reg[47:36] : sum_reg[46:35];
  wire round_guard = quotient_top ? sum_reg[35] : sum_reg[34];
  wire [ROUND_W:0] round_sum = {1'b0, round_raw} + {{ROUND_W{1'b0}}, round_guard};
  wire signed [EXP_W-1:0] zeros_diff = $signed(
      {2'b00, power_zeros_reg}
  ) - $signed(
      {2'b00, diff_zeros_reg}
  );
  wire signed [EXP_W-1:0] exp_round = zeros_diff - {{(EXP_W - 1) {1'b0}}, !quotient_top} +
      {{(EXP_W - 1) {1'b0}}, round_sum[ROUND_W]};
  wire signed [EXP_W-1:0] exp_field = exp_reg + EXP_BIAS;

  always @(*) begin
    state_next = state_reg;
    count_next = count_reg;

    case (state_reg)
      STATE_IDLE: begin
        if (s_start) begin
          state_next = STATE_CHECK;
        end
      end

      STATE_CHECK: begin
        if (undefined_reg) begin
          state_next = STATE_CODE;
        end else begin
          state_next = STATE_POWER;
          count_next = STEPS_POWER[COUNT_W-1:0];
        end
      end

      // P = syy sxx
      STATE_POWER: begin
        count_next = count_reg - 1'b1;
        if (last_step) begin
          state_next = STATE_POWER_SUM;
          count_next = STEPS_RESOLVE[COUNT_W-1:0];
        end
      end

      STATE_POWER_SUM: begin
        count_next = count_reg - 1'b1;
        if (last_step) begin
          state_next = STATE_SQUARE_RE;
          count_next = STEPS_SQUARE[COUNT_W-1:0];
        end
      end

      // D = P - re^2 - im^2
      STATE_SQUARE_RE: begin
        count_next = count_reg - 1'b1;
        if (last_step) begin
          state_next = STATE_SQUARE_IM;
          count_next = STEPS_SQUARE[COUNT_W-1:0];
        end
      end

      STATE_SQUARE_IM: begin
        count_next = count_reg - 1'b1;
        if (last_step) begin
          state_next = STATE_DIFF_SUM;
          count_next = STEPS_RESOLVE[COUNT_W-1:0];
        end
      end

      STATE_DIFF_SUM: begin
        count_next = count_reg - 1'b1;
        if (last_step) begin
          state_next = STATE_DIFF_CHECK;
        end
      end

      STATE_DIFF_CHECK: begin
        if (diff_zero || diff_negative) begin
          state_next = STATE_CODE;
        end else begin
          state_next = STATE_COUNT;
        end
      end

      STATE_COUNT: begin
        state_next = STATE_NORM;
      end

      STATE_NORM: begin
        state_next = STATE_RECIP;
        count_next = STEPS_RECIP[COUNT_W-1:0];
      end

      STATE_RECIP: begin
        count_next = count_reg - 1'b1;
        if (last_step) begin
          state_next = STATE_QUOTIENT;
          count_next = STEPS_QUOTIENT[COUNT_W-1:0];
        end
      end

      // q = md r
      STATE_QUOTIENT: begin
        count_next = count_reg - 1'b1;
        if (last_step) begin
          state_next = STATE_QUOTIENT_SUM;
          count_next = STEPS_RESOLVE[COUNT_W-1:0];
        end
      end

      STATE_QUOTIENT_SUM: begin
        count_next = count_reg - 1'b1;
        if (last_step) begin
          state_next = STATE_ROUND;
        end
      end

      STATE_ROUND: begin
        state_next = STATE_CODE;
      end

      STATE_CODE: begin
        state_next = STATE_IDLE;
      end

      default: begin
        state_next = STATE_IDLE;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      count_reg <= {COUNT_W{1'b0}};
      done_reg  <= 1'b0;
      code_reg  <= CODE_UNDEFINED;
    end else begin
      state_reg <= state_next;
      count_reg <= count_next;
      done_reg  <= state_reg == STATE_CODE;

      if ((state_reg == STATE_IDLE) && s_start) begin
        code_reg <= CODE_UNDEFINED;
      end

      if ((state_reg == STATE_DIFF_CHECK) && (diff_zero || diff_negative)) begin
        code_reg <= CODE_ZERO;
      end

      if ((state_reg == STATE_CODE) && !special_reg) begin
        if (exp_field > EXP_TOP) begin
          code_reg <= CODE_UNDEFINED;
        end else if (exp_field < 0) begin
          code_reg <= CODE_ZERO;
        end else begin
          code_reg <= {exp_field[4:0], round_reg};
        end
      end
    end
  end

  // working registers are loaded before use
  always @(posedge clk) begin
    case (state_reg)
      STATE_IDLE: begin
        if (s_start) begin
          sxx_reg    <= s_sxx;
          syy_reg    <= s_syy;
          syx_re_reg <= s_syx_re;
          syx_im_reg <= s_syx_im;
        end
      end

      STATE_CHECK: begin
        special_reg      <= undefined_reg;
        multiplicand_reg <= sxx_wide;
        multiplier_reg   <= syy_mult;
        sum_reg          <= {ACC_W{1'b0}};
        carry_reg        <= {ACC_W{1'b0}};
        subtract_reg     <= 1'b0;
        signed_reg       <= 1'b0;
      end

      STATE_POWER, STATE_SQUARE_RE, STATE_SQUARE_IM, STATE_QUOTIENT: begin
        sum_reg          <= second_sum;
        carry_reg        <= second_carry;
        multiplicand_reg <= {multiplicand_reg[ACC_W-3:0], 2'b00};
        multiplier_reg   <= {2'b00, multiplier_reg[MULT_W-1:2]};
        chunk_carry_reg  <= 1'b0;
        if (last_step && (state_reg == STATE_SQUARE_RE)) begin
          multiplicand_reg <= im_wide;
          multiplier_reg   <= im_mult;
        end
      end

      STATE_POWER_SUM, STATE_DIFF_SUM, STATE_QUOTIENT_SUM: begin
        sum_reg         <= {chunk_total[CHUNK_W-1:0], sum_reg[ACC_W-1:CHUNK_W]};
        carry_reg       <= {{CHUNK_W{1'b0}}, carry_reg[ACC_W-1:CHUNK_W]};
        chunk_carry_reg <= chunk_total[CHUNK_W];
        if (last_step && (state_reg == STATE_POWER_SUM)) begin
          power_reg        <= {chunk_total[CHUNK_W-1:0], sum_reg[ACC_W-1:CHUNK_W]};
          multiplicand_reg <= re_wide;
          multiplier_reg   <= re_mult;
          subtract_reg     <= 1'b1;
          signed_reg       <= 1'b1;
        end
      end

      STATE_DIFF_CHECK: begin
        special_reg <= diff_zero || diff_negative;
      end

      STATE_COUNT: begin
        power_zeros_reg <= leading_zeros(power_reg);
        diff_zeros_reg  <= leading_zeros(sum_reg);
      end

      STATE_NORM: begin
        power_mant_reg <= power_norm[ACC_W-1-:MANT_W];
        diff_mant_reg  <= diff_norm[ACC_W-1-:MANT_W];
        remainder_reg  <= RECIP_FIRST;
      end

      STATE_RECIP: begin
        remainder_reg <= recip_bit ? trial_diff[MANT_W-1:0] : trial[MANT_W-1:0];
        recip_reg     <= {recip_reg[MANT_W-2:0], recip_bit};
        if (last_step) begin
          sum_reg          <= {ACC_W{1'b0}};
          carry_reg        <= {ACC_W{1'b0}};
          multiplicand_reg <= {{(ACC_W - MANT_W) {1'b0}}, diff_mant_reg};
          subtract_reg     <= 1'b0;
          signed_reg       <= 1'b0;
        end
      end

      STATE_ROUND: begin
        round_reg <= round_sum[ROUND_W] ? {FRAC_W{1'b0}} : round_sum[FRAC_W-1:0];
        exp_reg   <= exp_round;
      end

      default: begin
      end
    endcase

    // the multiplier takes the reciprocal as its last bit arrives
    if ((state_reg == STATE_RECIP) && last_step) begin
      multiplier_reg <= {{(MULT_W - RECIP_W) {1'b0}}, recip_reg, recip_bit};
    end

    if (state_reg == STATE_IDLE) begin
      undefined_reg <= (s_sxx == {POWER_W{1'b0}}) || (s_syy == {POWER_W{1'b0}}) ||
          ((s_syx_re == {CROSS_W{1'b0}}) && (s_syx_im == {CROSS_W{1'b0}}));
    end
  end

  assign m_done = done_reg;
  assign m_code = code_reg;

endmodule
