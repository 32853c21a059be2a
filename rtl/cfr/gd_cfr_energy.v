`include "gd_defs.vh"

module gd_cfr_energy (
    input wire clk,
    input wire rst_n,

    // claim and boundary mark of the sample at depth 5, amplitude one cycle later
    input wire                s_claim,
    input wire                s_bnd,
    input wire [`GD_IQ_W-1:0] s_amp,

    // sum of the last slot that has ended, from depth 9 of its boundary sample
    output wire [31:0] m_sum
);

  localparam SAMPLE_W = `GD_SAMPLE_W;
  localparam SQUARE_W = 2 * SAMPLE_W - 1;
  localparam ENERGY_SHIFT = 16;
  localparam ENERGY_W = 2 * SAMPLE_W - ENERGY_SHIFT;
  localparam SUM_W = 32;

  reg                claim_reg;
  reg [         2:0] bnd_reg;
  reg                square_valid_reg;
  reg [SQUARE_W-1:0] square_i_reg;
  reg [SQUARE_W-1:0] square_q_reg;
  reg [ENERGY_W-1:0] energy_reg;
  reg [   SUM_W-1:0] slot_sum_reg;
  reg [   SUM_W-1:0] snapshot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      claim_reg        <= 1'b0;
      bnd_reg          <= 3'd0;
      square_valid_reg <= 1'b0;
    end else begin
      claim_reg        <= s_claim;
      bnd_reg          <= {bnd_reg[1:0], s_bnd};
      square_valid_reg <= claim_reg;
    end
  end

  // squares, one multiply each
  wire signed [  SAMPLE_W-1:0] amp_i = $signed(s_amp[SAMPLE_W-1:0]);
  wire signed [  SAMPLE_W-1:0] amp_q = $signed(s_amp[2*SAMPLE_W-1:SAMPLE_W]);

  // a square of a 16-bit value is below 2^30 + 1, so the sign bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [2*SAMPLE_W-1:0] square_i = amp_i * amp_i;
  wire signed [2*SAMPLE_W-1:0] square_q = amp_q * amp_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    square_i_reg <= $unsigned(square_i[SQUARE_W-1:0]);
    square_q_reg <= $unsigned(square_q[SQUARE_W-1:0]);
  end

  // energy of the peak
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*SAMPLE_W-1:0] power = {1'b0, square_i_reg} + {1'b0, square_q_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n || !square_valid_reg) begin
      energy_reg <= {ENERGY_W{1'b0}};
    end else begin
      energy_reg <= power[2*SAMPLE_W-1:ENERGY_SHIFT];
    end
  end

  // slot sum, saturating, and the snapshot at the boundary
  wire [SUM_W:0] sum_next = {1'b0, slot_sum_reg} + {{(SUM_W + 1 - ENERGY_W) {1'b0}}, energy_reg};
  wire [SUM_W-1:0] sum_saturated = sum_next[SUM_W] ? {SUM_W{1'b1}} : sum_next[SUM_W-1:0];
  wire boundary = bnd_reg[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_sum_reg <= {SUM_W{1'b0}};
      snapshot_reg <= {SUM_W{1'b0}};
    end else if (boundary) begin
      slot_sum_reg <= {{(SUM_W - ENERGY_W) {1'b0}}, energy_reg};
      snapshot_reg <= slot_sum_reg;
    end else begin
      slot_sum_reg <= sum_saturated;
    end
  end

  assign m_sum = snapshot_reg;

endmodule
