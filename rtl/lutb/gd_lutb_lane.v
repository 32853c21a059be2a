`include "gd_defs.vh"

module gd_lutb_lane #(
    parameter PROD_W = 50
) (
    input  wire                       clk,
    input  wire [`GD_COEF_CPLX_W-1:0] s_coef,
    input  wire [    `GD_POWER_W-1:0] s_power,
    input  wire [    `GD_POWER_W-1:0] s_delta,
    output wire [         PROD_W-1:0] m_value_i,
    output wire [         PROD_W-1:0] m_value_q,
    output wire [         PROD_W-1:0] m_slope_i,
    output wire [         PROD_W-1:0] m_slope_q
);

  localparam HALF_W = 16;
  localparam PART_W = HALF_W + `GD_POWER_W;

  // coefficient halves, the upper one signed
  wire signed [   HALF_W-1:0] coef_i_high = s_coef[31:16];
  wire        [   HALF_W-1:0] coef_i_low = s_coef[15:0];
  wire signed [   HALF_W-1:0] coef_q_high = s_coef[63:48];
  wire        [   HALF_W-1:0] coef_q_low = s_coef[47:32];
  wire signed [`GD_POWER_W:0] power = {1'b0, s_power};
  wire signed [`GD_POWER_W:0] delta = {1'b0, s_delta};

  // partial products
  reg signed  [   PART_W-1:0] value_i_high_reg;
  reg         [   PART_W-1:0] value_i_low_reg;
  reg signed  [   PART_W-1:0] value_q_high_reg;
  reg         [   PART_W-1:0] value_q_low_reg;
  reg signed  [   PART_W-1:0] slope_i_high_reg;
  reg         [   PART_W-1:0] slope_i_low_reg;
  reg signed  [   PART_W-1:0] slope_q_high_reg;
  reg         [   PART_W-1:0] slope_q_low_reg;

  always @(posedge clk) begin
    value_i_high_reg <= coef_i_high * power;
    value_i_low_reg  <= coef_i_low * s_power;
    value_q_high_reg <= coef_q_high * power;
    value_q_low_reg  <= coef_q_low * s_power;
    slope_i_high_reg <= coef_i_high * delta;
    slope_i_low_reg  <= coef_i_low * s_delta;
    slope_q_high_reg <= coef_q_high * delta;
    slope_q_low_reg  <= coef_q_low * s_delta;
  end

  // recombine halves
  function signed [PROD_W-1:0] recombine;
    input signed [PART_W-1:0] high;
    input [PART_W-1:0] low;
    begin
      recombine = {high, {HALF_W{1'b0}}} + {{(PROD_W - PART_W) {1'b0}}, low};
    end
  endfunction

  reg signed [PROD_W-1:0] value_i_reg;
  reg signed [PROD_W-1:0] value_q_reg;
  reg signed [PROD_W-1:0] slope_i_reg;
  reg signed [PROD_W-1:0] slope_q_reg;

  always @(posedge clk) begin
    value_i_reg <= recombine(value_i_high_reg, value_i_low_reg);
    value_q_reg <= recombine(value_q_high_reg, value_q_low_reg);
    slope_i_reg <= recombine(slope_i_high_reg, slope_i_low_reg);
    slope_q_reg <= recombine(slope_q_high_reg, slope_q_low_reg);
  end

  assign m_value_i = value_i_reg;
  assign m_value_q = value_q_reg;
  assign m_slope_i = slope_i_reg;
  assign m_slope_q = slope_q_reg;

endmodule
