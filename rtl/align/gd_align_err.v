`include "gd_defs.vh"

module gd_align_err #(
    parameter INV_W = 24
) (
    input wire clk,

    // aligned observation, actuator input and inverse gain (Q6.17)
    input wire [`GD_IQ_W-1:0] s_y,
    input wire [`GD_IQ_W-1:0] s_x,
    input wire [ 2*INV_W-1:0] s_inv,

    // x - y / G, saturated
    output wire [`GD_IQ_W-1:0] m_err
);

  localparam INV_FRAC = 17;
  localparam SAMPLE_W = `GD_SAMPLE_W;
  localparam PRODUCT_W = SAMPLE_W + INV_W;
  localparam SUM_W = PRODUCT_W + 1;
  localparam SCALED_W = SUM_W - INV_FRAC;
  localparam DIFF_W = SCALED_W + 1;

  function signed [PRODUCT_W-1:0] multiply;
    input signed [SAMPLE_W-1:0] sample;
    input signed [INV_W-1:0] inverse;
    begin
      multiply = sample * inverse;
    end
  endfunction

  function [SUM_W-1:0] extend;
    input [PRODUCT_W-1:0] value;
    begin
      extend = {value[PRODUCT_W-1], value};
    end
  endfunction

  function [SCALED_W-1:0] scale;
    input [SUM_W-1:0] value;
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [SUM_W-1:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      rounded = $signed(value) +
          $signed({{(SUM_W - INV_FRAC) {1'b0}}, 1'b1, {(INV_FRAC - 1) {1'b0}}});
      scale = rounded[SUM_W-1:INV_FRAC];
    end
  endfunction

  function [SAMPLE_W-1:0] difference;
    input [SAMPLE_W-1:0] sample;
    input [SCALED_W-1:0] scaled;
    reg signed [DIFF_W-1:0] value;
    begin
      value = $signed({{(DIFF_W - SAMPLE_W) {sample[SAMPLE_W-1]}}, sample}) -
          $signed({scaled[SCALED_W-1], scaled});
      if (value > $signed({{(DIFF_W - SAMPLE_W + 1) {1'b0}}, {(SAMPLE_W - 1) {1'b1}}})) begin
        difference = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
      end else if (value < $signed(
              {{(DIFF_W - SAMPLE_W + 1) {1'b1}}, {(SAMPLE_W - 1) {1'b0}}}
          )) begin
        difference = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
      end else begin
        difference = value[SAMPLE_W-1:0];
      end
    end
  endfunction

  wire [ SAMPLE_W-1:0] y_i = s_y[SAMPLE_W-1:0];
  wire [ SAMPLE_W-1:0] y_q = s_y[2*SAMPLE_W-1:SAMPLE_W];
  wire [    INV_W-1:0] inv_i = s_inv[INV_W-1:0];
  wire [    INV_W-1:0] inv_q = s_inv[2*INV_W-1:INV_W];

  reg  [PRODUCT_W-1:0] ii_reg;
  reg  [PRODUCT_W-1:0] qq_reg;
  reg  [PRODUCT_W-1:0] iq_reg;
  reg  [PRODUCT_W-1:0] qi_reg;
  reg  [    SUM_W-1:0] re_reg;
  reg  [    SUM_W-1:0] im_reg;
  reg  [ SCALED_W-1:0] scaled_re_reg;
  reg  [ SCALED_W-1:0] scaled_im_reg;
  reg  [ `GD_IQ_W-1:0] x1_reg;
  reg  [ `GD_IQ_W-1:0] x2_reg;
  reg  [ `GD_IQ_W-1:0] x3_reg;
  reg  [ `GD_IQ_W-1:0] err_reg;

  // y times the inverse gain, rounded back to sample scale
  always @(posedge clk) begin
    ii_reg <= multiply(y_i, inv_i);
    qq_reg <= multiply(y_q, inv_q);
    iq_reg <= multiply(y_i, inv_q);
    qi_reg <= multiply(y_q, inv_i);
    re_reg <= extend(ii_reg) - extend(qq_reg);
    im_reg <= extend(iq_reg) + extend(qi_reg);
    scaled_re_reg <= scale(re_reg);
    scaled_im_reg <= scale(im_reg);
    x1_reg <= s_x;
    x2_reg <= x1_reg;
    x3_reg <= x2_reg;
    err_reg <= {
      difference(x3_reg[2*SAMPLE_W-1:SAMPLE_W], scaled_im_reg),
      difference(x3_reg[SAMPLE_W-1:0], scaled_re_reg)
    };
  end

  assign m_err = err_reg;

endmodule
