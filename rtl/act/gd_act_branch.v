`include "gd_defs.vh"

module gd_act_branch (
    input wire clk,

    // lut word and fraction, in the cycle after the read
    input wire [`GD_LUT_WORD_W-1:0] s_word,
    input wire [`GD_LUT_FRAC_W-1:0] s_frac,

    // branch data, one cycle later
    input wire [`GD_IQ_W-1:0] s_data,

    // partial products, registered
    output wire [`GD_SAMPLE_W+`GD_LUT_VAL_W:0] m_prod_ii,
    output wire [`GD_SAMPLE_W+`GD_LUT_VAL_W:0] m_prod_qq,
    output wire [`GD_SAMPLE_W+`GD_LUT_VAL_W:0] m_prod_iq,
    output wire [`GD_SAMPLE_W+`GD_LUT_VAL_W:0] m_prod_qi
);

  localparam VAL_W = `GD_LUT_VAL_W;
  localparam FRAC_W = `GD_LUT_FRAC_W;
  localparam GAIN_W = VAL_W + 1;
  localparam MAC_W = VAL_W + FRAC_W + 1;
  localparam PROD_W = `GD_SAMPLE_W + GAIN_W;

  // word fields
  localparam VAL_I_LSB = 0;
  localparam VAL_Q_LSB = VAL_W;
  localparam SLOPE_I_LSB = 2 * VAL_W;
  localparam SLOPE_Q_LSB = 3 * VAL_W;

  wire signed [       VAL_W-1:0] value_i;
  wire signed [       VAL_W-1:0] value_q;
  wire signed [       VAL_W-1:0] slope_i;
  wire signed [       VAL_W-1:0] slope_q;
  wire signed [        FRAC_W:0] frac;
  wire signed [       MAC_W-1:0] mac_i;
  wire signed [       MAC_W-1:0] mac_q;

  wire                           unused_mac;
  reg signed  [      GAIN_W-1:0] gain_i_reg;
  reg signed  [      GAIN_W-1:0] gain_q_reg;

  wire signed [`GD_SAMPLE_W-1:0] data_i;
  wire signed [`GD_SAMPLE_W-1:0] data_q;

  reg signed  [      PROD_W-1:0] prod_ii_reg;
  reg signed  [      PROD_W-1:0] prod_qq_reg;
  reg signed  [      PROD_W-1:0] prod_iq_reg;
  reg signed  [      PROD_W-1:0] prod_qi_reg;

  assign value_i = s_word[VAL_I_LSB+:VAL_W];
  assign value_q = s_word[VAL_Q_LSB+:VAL_W];
  assign slope_i = s_word[SLOPE_I_LSB+:VAL_W];
  assign slope_q = s_word[SLOPE_Q_LSB+:VAL_W];
  assign frac = {1'b0, s_frac};

  // interpolation
  // the value goes in above the fraction bits so the add folds into the multiplier tree
  assign mac_i = $signed({value_i, {FRAC_W{1'b0}}}) + slope_i * frac;
  assign mac_q = $signed({value_q, {FRAC_W{1'b0}}}) + slope_q * frac;

  assign unused_mac = |{mac_i[FRAC_W-1:0], mac_q[FRAC_W-1:0]};

  always @(posedge clk) begin
    gain_i_reg <= mac_i[MAC_W-1:FRAC_W];
    gain_q_reg <= mac_q[MAC_W-1:FRAC_W];
  end

  // complex multiply
  assign data_i = s_data[`GD_SAMPLE_W-1:0];
  assign data_q = s_data[`GD_IQ_W-1:`GD_SAMPLE_W];

  always @(posedge clk) begin
    prod_ii_reg <= data_i * gain_i_reg;
    prod_qq_reg <= data_q * gain_q_reg;
    prod_iq_reg <= data_i * gain_q_reg;
    prod_qi_reg <= data_q * gain_i_reg;
  end

  assign m_prod_ii = prod_ii_reg;
  assign m_prod_qq = prod_qq_reg;
  assign m_prod_iq = prod_iq_reg;
  assign m_prod_qi = prod_qi_reg;

endmodule
