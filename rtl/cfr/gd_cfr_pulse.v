`include "gd_defs.vh"

module gd_cfr_pulse (
    input wire clk,
    input wire rst_n,

    // commit mark as it enters the first stage
    input wire s_commit,

    // active complex tables
    input wire [`GD_CPULSE_BITS-1:0] s_pulse1,
    input wire [`GD_CPULSE_BITS-1:0] s_pulse2,

    // working complex tables of both stages, shared by a group of chains
    output wire [`GD_CPULSE_BITS-1:0] m_pulse1,
    output wire [`GD_CPULSE_BITS-1:0] m_pulse2
);

  localparam FILL_W = 3;
  localparam [FILL_W-1:0] FILL_LOADED = 3'd4;

  // cycles after the mark at which each stage switches its pulse
  localparam PHASE_PULSE1 = 36;
  localparam PHASE_PULSE2 = `GD_LAT_CFR_STAGE + PHASE_PULSE1;

  reg [         FILL_W-1:0] fill_reg;
  reg [     PHASE_PULSE2:1] mark_reg;
  reg [`GD_CPULSE_BITS-1:0] pulse1_reg;
  reg [`GD_CPULSE_BITS-1:0] pulse2_reg;

  // cycles since reset, saturating
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_reg <= {FILL_W{1'b0}};
    end else if (fill_reg != FILL_LOADED) begin
      fill_reg <= fill_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_reg <= {PHASE_PULSE2{1'b0}};
    end else begin
      mark_reg <= {mark_reg[PHASE_PULSE2-1:1], s_commit};
    end
  end

  // Every chain of a group sees the mark in the same cycle, so one copy per
  // group switches exactly where the per-stage copies did.
  wire initial_load = !rst_n || (fill_reg < FILL_LOADED);

  always @(posedge clk) begin
    if (initial_load || mark_reg[PHASE_PULSE1]) begin
      pulse1_reg <= s_pulse1;
    end
    if (initial_load || mark_reg[PHASE_PULSE2]) begin
      pulse2_reg <= s_pulse2;
    end
  end

  assign m_pulse1 = pulse1_reg;
  assign m_pulse2 = pulse2_reg;

endmodule
