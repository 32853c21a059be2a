`include "gd_defs.vh"

module gd_align_stats #(
    parameter POWER_W = 44,
    parameter CROSS_W = 45,
    parameter PEAK_W  = 32
) (
    input wire clk,
    input wire rst_n,

    // aligned observation and references of the window
    input wire                s_clear,
    input wire                s_valid,
    input wire [`GD_IQ_W-1:0] s_y,
    input wire [`GD_IQ_W-1:0] s_x,
    input wire [`GD_IQ_W-1:0] s_a,
    input wire [`GD_IQ_W-1:0] s_b,

    // sums and peak powers
    output wire [POWER_W-1:0] m_syy,
    output wire [POWER_W-1:0] m_sxx,
    output wire [CROSS_W-1:0] m_syx_re,
    output wire [CROSS_W-1:0] m_syx_im,
    output wire [ PEAK_W-1:0] m_peak_y,
    output wire [ PEAK_W-1:0] m_peak_x,
    output wire [ PEAK_W-1:0] m_peak_a,
    output wire [ PEAK_W-1:0] m_peak_b
);

  localparam SAMPLE_W = `GD_SAMPLE_W;
  localparam PRODUCT_W = 2 * SAMPLE_W;
  localparam SUM_W = PRODUCT_W + 1;

  function signed [PRODUCT_W-1:0] multiply;
    input signed [SAMPLE_W-1:0] left;
    input signed [SAMPLE_W-1:0] right;
    begin
      multiply = left * right;
    end
  endfunction

  function [SUM_W-1:0] extend;
    input [PRODUCT_W-1:0] value;
    begin
      extend = {value[PRODUCT_W-1], value};
    end
  endfunction

  wire [ SAMPLE_W-1:0] y_i = s_y[SAMPLE_W-1:0];
  wire [ SAMPLE_W-1:0] y_q = s_y[2*SAMPLE_W-1:SAMPLE_W];
  wire [ SAMPLE_W-1:0] x_i = s_x[SAMPLE_W-1:0];
  wire [ SAMPLE_W-1:0] x_q = s_x[2*SAMPLE_W-1:SAMPLE_W];
  wire [ SAMPLE_W-1:0] a_i = s_a[SAMPLE_W-1:0];
  wire [ SAMPLE_W-1:0] a_q = s_a[2*SAMPLE_W-1:SAMPLE_W];
  wire [ SAMPLE_W-1:0] b_i = s_b[SAMPLE_W-1:0];
  wire [ SAMPLE_W-1:0] b_q = s_b[2*SAMPLE_W-1:SAMPLE_W];

  reg                  valid1_reg;
  reg                  valid2_reg;
  reg  [PRODUCT_W-1:0] yy_i_reg;
  reg  [PRODUCT_W-1:0] yy_q_reg;
  reg  [PRODUCT_W-1:0] xx_i_reg;
  reg  [PRODUCT_W-1:0] xx_q_reg;
  reg  [PRODUCT_W-1:0] aa_i_reg;
  reg  [PRODUCT_W-1:0] aa_q_reg;
  reg  [PRODUCT_W-1:0] bb_i_reg;
  reg  [PRODUCT_W-1:0] bb_q_reg;
  reg  [PRODUCT_W-1:0] yx_ii_reg;
  reg  [PRODUCT_W-1:0] yx_qq_reg;
  reg  [PRODUCT_W-1:0] yx_qi_reg;
  reg  [PRODUCT_W-1:0] yx_iq_reg;
  reg  [   PEAK_W-1:0] y_power_reg;
  reg  [   PEAK_W-1:0] x_power_reg;
  reg  [   PEAK_W-1:0] a_power_reg;
  reg  [   PEAK_W-1:0] b_power_reg;
  reg  [    SUM_W-1:0] cross_re_reg;
  reg  [    SUM_W-1:0] cross_im_reg;
  wire [  POWER_W-1:0] syy;
  wire [  POWER_W-1:0] sxx;
  wire [  CROSS_W-1:0] syx_re;
  wire [  CROSS_W-1:0] syx_im;
  reg  [   PEAK_W-1:0] peak_y_reg;
  reg  [   PEAK_W-1:0] peak_x_reg;
  reg  [   PEAK_W-1:0] peak_a_reg;
  reg  [   PEAK_W-1:0] peak_b_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid1_reg <= 1'b0;
      valid2_reg <= 1'b0;
    end else begin
      valid1_reg <= s_valid;
      valid2_reg <= valid1_reg;
    end
  end

  // products
  always @(posedge clk) begin
    yy_i_reg  <= multiply(y_i, y_i);
    yy_q_reg  <= multiply(y_q, y_q);
    xx_i_reg  <= multiply(x_i, x_i);
    xx_q_reg  <= multiply(x_q, x_q);
    aa_i_reg  <= multiply(a_i, a_i);
    aa_q_reg  <= multiply(a_q, a_q);
    bb_i_reg  <= multiply(b_i, b_i);
    bb_q_reg  <= multiply(b_q, b_q);
    yx_ii_reg <= multiply(y_i, x_i);
    yx_qq_reg <= multiply(y_q, x_q);
    yx_qi_reg <= multiply(y_q, x_i);
    yx_iq_reg <= multiply(y_i, x_q);
  end

  // powers and y times the conjugate of x
  always @(posedge clk) begin
    y_power_reg  <= yy_i_reg + yy_q_reg;
    x_power_reg  <= xx_i_reg + xx_q_reg;
    a_power_reg  <= aa_i_reg + aa_q_reg;
    b_power_reg  <= bb_i_reg + bb_q_reg;
    cross_re_reg <= extend(yx_ii_reg) + extend(yx_qq_reg);
    cross_im_reg <= extend(yx_qi_reg) - extend(yx_iq_reg);
  end

  // sums
  gd_align_acc #(
      .WIDTH(POWER_W),
      .LOW_W(POWER_W / 2)
  ) u_syy (
      .clk    (clk),
      .s_clear(s_clear),
      .s_shift(1'b0),
      .s_add  (valid2_reg),
      .s_value({{(POWER_W - PEAK_W) {1'b0}}, y_power_reg}),
      .m_sum  (syy)
  );

  gd_align_acc #(
      .WIDTH(POWER_W),
      .LOW_W(POWER_W / 2)
  ) u_sxx (
      .clk    (clk),
      .s_clear(s_clear),
      .s_shift(1'b0),
      .s_add  (valid2_reg),
      .s_value({{(POWER_W - PEAK_W) {1'b0}}, x_power_reg}),
      .m_sum  (sxx)
  );

  gd_align_acc #(
      .WIDTH(CROSS_W),
      .LOW_W(CROSS_W / 2)
  ) u_syx_re (
      .clk    (clk),
      .s_clear(s_clear),
      .s_shift(1'b0),
      .s_add  (valid2_reg),
      .s_value({{(CROSS_W - SUM_W) {cross_re_reg[SUM_W-1]}}, cross_re_reg}),
      .m_sum  (syx_re)
  );

  gd_align_acc #(
      .WIDTH(CROSS_W),
      .LOW_W(CROSS_W / 2)
  ) u_syx_im (
      .clk    (clk),
      .s_clear(s_clear),
      .s_shift(1'b0),
      .s_add  (valid2_reg),
      .s_value({{(CROSS_W - SUM_W) {cross_im_reg[SUM_W-1]}}, cross_im_reg}),
      .m_sum  (syx_im)
  );

  // peaks
  always @(posedge clk) begin
    if (s_clear) begin
      peak_y_reg <= {PEAK_W{1'b0}};
      peak_x_reg <= {PEAK_W{1'b0}};
      peak_a_reg <= {PEAK_W{1'b0}};
      peak_b_reg <= {PEAK_W{1'b0}};
    end else if (valid2_reg) begin
      if (y_power_reg > peak_y_reg) begin
        peak_y_reg <= y_power_reg;
      end
      if (x_power_reg > peak_x_reg) begin
        peak_x_reg <= x_power_reg;
      end
      if (a_power_reg > peak_a_reg) begin
        peak_a_reg <= a_power_reg;
      end
      if (b_power_reg > peak_b_reg) begin
        peak_b_reg <= b_power_reg;
      end
    end
  end

  assign m_syy    = syy;
  assign m_sxx    = sxx;
  assign m_syx_re = syx_re;
  assign m_syx_im = syx_im;
  assign m_peak_y = peak_y_reg;
  assign m_peak_x = peak_x_reg;
  assign m_peak_a = peak_a_reg;
  assign m_peak_b = peak_b_reg;

endmodule
