`include "gd_defs.vh"

module gd_regs_pulse (
    input wire clk,
    input wire rst_n,

    // shadow write and read
    input  wire                   s_wr_en,
    input  wire [            5:0] s_wr_tap,
    input  wire [`GD_PULSE_W-1:0] s_wr_data,
    input  wire [            5:0] s_rd_tap,
    output wire [`GD_PULSE_W-1:0] m_rd_data,

    // whole shadow table, loaded by the complex table at a commit
    output wire [`GD_PULSE_BITS-1:0] m_shadow
);

  localparam TAPS = `GD_PULSE_STORED;
  localparam TAP_W = `GD_PULSE_W;

  reg     [`GD_PULSE_BITS-1:0] shadow_reg;
  reg     [         TAP_W-1:0] rd_data;
  integer                      tap;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_reg <= {`GD_PULSE_BITS{1'b0}};
    end else begin
      for (tap = 0; tap < TAPS; tap = tap + 1) begin
        if (s_wr_en && s_wr_tap == tap[5:0]) begin
          shadow_reg[tap*TAP_W+:TAP_W] <= s_wr_data;
        end
      end
    end
  end

  always @* begin
    rd_data = {TAP_W{1'b0}};
    for (tap = 0; tap < TAPS; tap = tap + 1) begin
      if (s_rd_tap == tap[5:0]) begin
        rd_data = shadow_reg[tap*TAP_W+:TAP_W];
      end
    end
  end

  assign m_rd_data = rd_data;
  assign m_shadow  = shadow_reg;

endmodule
