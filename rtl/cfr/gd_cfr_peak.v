`include "gd_defs.vh"

module gd_cfr_peak #(
    parameter FILL_W = 6
) (
    input wire clk,
    input wire rst_n,

    // stage input and cycles since reset
    input wire [`GD_IQ_W-1:0] s_data,
    input wire [  FILL_W-1:0] s_fill,

    // working settings
    input wire        s_cfr_en,
    input wire [15:0] s_thr,
    input wire [31:0] s_thr_sq,
    input wire [ 1:0] s_win,

    // peak flag and input sample at depth 5, amplitude at depth 6
    output wire                m_peak,
    output wire [`GD_IQ_W-1:0] m_data,
    output wire [`GD_IQ_W-1:0] m_amp
);

  localparam SAMPLE_W = `GD_SAMPLE_W;
  localparam POWER_W = 32;
  localparam MANT_W = `GD_RSQRT_MANT_W;
  localparam EXP_W = `GD_RSQRT_EXP_W;
  localparam SCALE_W = 16 + MANT_W;
  localparam UNITY_SHIFT = 15;
  localparam [4:0] SCALE_SHIFT = 5'd17;
  localparam [15:0] UNITY = 16'h8000;

  // pipeline depths, in cycles after s_data
  localparam [FILL_W-1:0] DEPTH_POWER = 2;
  localparam [FILL_W-1:0] DEPTH_POWER_D3 = 3;
  localparam [FILL_W-1:0] DEPTH_DECIDE = 4;
  localparam AMP_DEPTH = 5;

  localparam HALF_W = SAMPLE_W / 2;

  // The squares are taken in byte halves, x^2 = h^2 2^16 + 2 h l 2^8 + l^2 with a signed
  // upper half h and an unsigned lower half l, and the six parts are added with the power,
  // because a whole 16 by 16 square behind the top's input register misses the clock.
  wire signed [HALF_W-1:0] high_i = $signed(s_data[SAMPLE_W-1:HALF_W]);
  wire signed [HALF_W-1:0] high_q = $signed(s_data[2*SAMPLE_W-1:SAMPLE_W+HALF_W]);
  wire [HALF_W-1:0] low_i = s_data[HALF_W-1:0];
  wire [HALF_W-1:0] low_q = s_data[SAMPLE_W+HALF_W-1:SAMPLE_W];

  reg [2*HALF_W-1:0] high_sq_i_reg;
  reg [2*HALF_W-1:0] high_sq_q_reg;
  reg signed [2*HALF_W-1:0] cross_i_reg;
  reg signed [2*HALF_W-1:0] cross_q_reg;
  reg [2*HALF_W-1:0] low_sq_i_reg;
  reg [2*HALF_W-1:0] low_sq_q_reg;
  reg [POWER_W-1:0] power_reg;
  reg [POWER_W-1:0] power_d3_reg;
  reg [POWER_W-1:0] power_d4_reg;
  reg rise_d3_reg;
  reg rise_d4_reg;
  reg rise2_d3_reg;
  reg rise2_d4_reg;
  reg peak_reg;
  reg reduce_full_reg;
  reg [UNITY_SHIFT-1:0] reduce_low_reg;
  reg [SAMPLE_W-1:0] amp_i_reg;
  reg [SAMPLE_W-1:0] amp_q_reg;

  wire [MANT_W-1:0] rsqrt_mant;
  wire [EXP_W-1:0] rsqrt_exp;
  wire [`GD_IQ_W-1:0] data_late;

  // power
  wire signed [2*HALF_W-1:0] high_sq_i = high_i * high_i;
  wire signed [2*HALF_W-1:0] high_sq_q = high_q * high_q;
  wire signed [HALF_W:0] low_i_signed = $signed({1'b0, low_i});
  wire signed [HALF_W:0] low_q_signed = $signed({1'b0, low_q});
  // the cross terms fit 16 bits, |h l| <= 128 * 255
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [2*HALF_W:0] cross_i = high_i * low_i_signed;
  wire signed [2*HALF_W:0] cross_q = high_q * low_q_signed;
  /* verilator lint_on UNUSEDSIGNAL */

  // the cross terms enter sign-extended, and the sum of all six is exact modulo 2^32
  wire [POWER_W-1:0] cross_i_term = {
    {(POWER_W - 3 * HALF_W - 1) {cross_i_reg[2*HALF_W-1]}}, cross_i_reg, 9'd0
  };
  wire [POWER_W-1:0] cross_q_term = {
    {(POWER_W - 3 * HALF_W - 1) {cross_q_reg[2*HALF_W-1]}}, cross_q_reg, 9'd0
  };
  wire [POWER_W-1:0] power_sum = {high_sq_i_reg, 16'd0} + {high_sq_q_reg, 16'd0} + cross_i_term +
      cross_q_term + {16'd0, low_sq_i_reg} + {16'd0, low_sq_q_reg};

  always @(posedge clk) begin
    high_sq_i_reg <= high_sq_i;
    high_sq_q_reg <= high_sq_q;
    cross_i_reg   <= cross_i[2*HALF_W-1:0];
    cross_q_reg   <= cross_q[2*HALF_W-1:0];
    low_sq_i_reg  <= low_i * low_i;
    low_sq_q_reg  <= low_q * low_q;
    power_reg     <= power_sum;
    power_d3_reg  <= power_reg;
    power_d4_reg  <= power_d3_reg;
  end

  // Powers still holding data from before reset are read as zero, so the
  // first samples after reset see only zeros behind them.
  wire [POWER_W-1:0] power_d2 = (s_fill >= DEPTH_POWER) ? power_reg : {POWER_W{1'b0}};
  wire [POWER_W-1:0] power_d3 = (s_fill >= DEPTH_POWER_D3) ? power_d3_reg : {POWER_W{1'b0}};
  wire [POWER_W-1:0] power_d4 = (s_fill >= DEPTH_DECIDE) ? power_d4_reg : {POWER_W{1'b0}};

  // neighbor compares, made once per sample and delayed
  wire rise = power_d2 > power_d3;
  wire rise2 = power_d2 > power_d4;

  always @(posedge clk) begin
    rise_d3_reg  <= rise;
    rise_d4_reg  <= rise_d3_reg;
    rise2_d3_reg <= rise2;
    rise2_d4_reg <= rise2_d3_reg;
  end

  // peak decision for the sample at depth 4
  wire window3 = s_win != `GD_WIN_1;
  wire window5 = s_win[1];
  wire above = power_d4 > s_thr_sq;
  wire max3 = rise_d4_reg && !rise_d3_reg;
  wire max5 = rise2_d4_reg && !rise2;
  wire peak = s_cfr_en && above && (!window3 || max3) && (!window5 || max5);

  always @(posedge clk) begin
    if (!rst_n) begin
      peak_reg <= 1'b0;
    end else begin
      peak_reg <= peak;
    end
  end

  // speculative amplitude, one reciprocal square root per sample
  gd_rsqrt u_rsqrt (
      .clk    (clk),
      .s_value(power_reg),
      .m_mant (rsqrt_mant),
      .m_exp  (rsqrt_exp)
  );

  // the overflow test masks the product instead of reading the shifted one, because the
  // multiply, the shift and the test miss the clock in a row
  wire [5:0] scale_shift = {1'b0, SCALE_SHIFT} - {2'b00, rsqrt_exp};
  wire [SCALE_W-1:0] full_mask = {SCALE_W{1'b1}} << (UNITY_SHIFT + scale_shift);
  wire [SCALE_W-1:0] scale = s_thr * rsqrt_mant;
  // only the low bits of the shifted product are used, the overflow test reads the mask
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SCALE_W-1:0] scale_down = scale >> scale_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [UNITY_SHIFT-1:0] scale_low = scale_down[UNITY_SHIFT-1:0];
  wire scale_full = |(scale & full_mask);

  // the full-scale choice is made in the next stage, as a select ahead of the multiply
  always @(posedge clk) begin
    reduce_full_reg <= scale_full;
    reduce_low_reg  <= scale_low;
  end

  gd_delay #(
      .WIDTH(`GD_IQ_W),
      .DELAY(AMP_DEPTH),
      .RESET(0)
  ) u_data_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (s_data),
      .q    (data_late)
  );

  wire signed [SAMPLE_W-1:0] late_i = $signed(data_late[SAMPLE_W-1:0]);
  wire signed [SAMPLE_W-1:0] late_q = $signed(data_late[2*SAMPLE_W-1:SAMPLE_W]);
  wire [16:0] reduce_value = reduce_full_reg ? {1'b0, UNITY} : {2'b00, reduce_low_reg};
  wire signed [16:0] reduce = $signed(reduce_value);
  wire signed [2*SAMPLE_W:0] late_i_unity = $signed(
      {{2{late_i[SAMPLE_W-1]}}, late_i, {UNITY_SHIFT{1'b0}}}
  );
  wire signed [2*SAMPLE_W:0] late_q_unity = $signed(
      {{2{late_q[SAMPLE_W-1]}}, late_q, {UNITY_SHIFT{1'b0}}}
  );
  // The gain 1 - reduce is at most one, so the amplitude fits the sample width once the
  // fraction is dropped. It is taken as x - x reduce, which puts the subtraction into the
  // product's tree.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [2*SAMPLE_W:0] amp_i = late_i_unity - late_i * reduce;
  wire signed [2*SAMPLE_W:0] amp_q = late_q_unity - late_q * reduce;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    amp_i_reg <= amp_i[UNITY_SHIFT+SAMPLE_W-1:UNITY_SHIFT];
    amp_q_reg <= amp_q[UNITY_SHIFT+SAMPLE_W-1:UNITY_SHIFT];
  end

  assign m_peak = peak_reg;
  assign m_data = data_late;
  assign m_amp  = {amp_q_reg, amp_i_reg};

endmodule
