`include "gd_defs.vh"

module gd_act_sva (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s_env_bnd,
    input logic [      `GD_IQ_W-1:0] s_data,
    input logic                      m_rd_en,
    input logic                      m_rd_bnd,
    input logic [`GD_BANK_GEN_W-1:0] s_rd_gen,
    input logic [      `GD_IQ_W-1:0] m_data,
    input logic [`GD_BANK_GEN_W-1:0] m_gen,
    input logic                      m_sat_hit,
    input logic                      use_round
);

  localparam int LAT = `GD_LAT_ACT;
  localparam int RD_LEAD = `GD_ACT_ENV_LEAD + 1;
  localparam int GEN_DELAY = LAT - 2;

  // what the ports carried some cycles ago, index k for k + 1 cycles after the sample flags
  logic [      `GD_IQ_W-1:0] data_seen;
  logic [      `GD_IQ_W-1:0] sample_line [      LAT];
  logic [`GD_BANK_GEN_W-1:0] gen_line    [GEN_DELAY];
  logic [       RD_LEAD-1:0] bnd_line;
  logic                      used_dpd;
  logic [               3:0] since_reset;
  logic                      settled;

  always_ff @(posedge clk) begin
    data_seen <= s_data;
    sample_line[0] <= data_seen;
    for (int k = 1; k < LAT; k++) begin
      sample_line[k] <= sample_line[k-1];
    end
    gen_line[0] <= s_rd_gen;
    for (int k = 1; k < GEN_DELAY; k++) begin
      gen_line[k] <= gen_line[k-1];
    end
    bnd_line <= {bnd_line[RD_LEAD-2:0], s_env_bnd};
    used_dpd <= rst_n && use_round;
    if (!rst_n) begin
      since_reset <= '0;
    end else if (!settled) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  // properties that look back over the pipeline wait until it holds no sample from before reset
  assign settled = since_reset > LAT;

  // reads
  read_every_cycle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(rst_n) |-> m_rd_en);

  boundary_with_read :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) m_rd_bnd |-> m_rd_en);

  boundary_read_time :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && s_env_bnd |-> ##RD_LEAD m_rd_bnd);

  boundary_read_only :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) settled && m_rd_bnd |-> bnd_line[RD_LEAD-1]);

  // output
  bypass_exact :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) settled && !used_dpd |-> m_data == sample_line[LAT-1]);

  saturation_with_dpd :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) m_sat_hit |-> used_dpd);

  generation_of_read :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) settled |-> m_gen == gen_line[GEN_DELAY-1]);

endmodule

bind gd_act gd_act_sva u_gd_act_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .s_env_bnd(s_env_bnd),
    .s_data   (s_data),
    .m_rd_en  (m_rd_en),
    .m_rd_bnd (m_rd_bnd),
    .s_rd_gen (s_rd_gen),
    .m_data   (m_data),
    .m_gen    (m_gen),
    .m_sat_hit(m_sat_hit),
    .use_round(use_round)
);
