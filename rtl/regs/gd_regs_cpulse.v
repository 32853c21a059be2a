`include "gd_defs.vh"

module gd_regs_cpulse (
    input wire clk,
    input wire rst_n,

    // synthesized taps, {imaginary, real}
    input wire        s_wr_en,
    input wire [ 5:0] s_wr_tap,
    input wire [31:0] s_wr_data,

    // shadow read
    input  wire [ 5:0] s_rd_tap,
    output wire [31:0] m_rd_data,

    // commit, from the complex table with shaping on and from the real table without
    input  wire                       s_load,
    input  wire                       s_shape_en,
    input  wire [ `GD_PULSE_BITS-1:0] s_real,
    output wire [`GD_CPULSE_BITS-1:0] m_active
);

  localparam TAPS = `GD_PULSE_STORED;
  localparam TAP_W = 32;
  localparam REAL_W = `GD_PULSE_W;

  reg     [`GD_CPULSE_BITS-1:0] shadow_reg;
  reg     [`GD_CPULSE_BITS-1:0] active_reg;
  reg     [`GD_CPULSE_BITS-1:0] load_value;
  reg     [          TAP_W-1:0] rd_data;
  integer                       tap;

  always @* begin
    for (tap = 0; tap < TAPS; tap = tap + 1) begin
      load_value[tap*TAP_W+:TAP_W] = s_shape_en ? shadow_reg[tap*TAP_W+:TAP_W] :
          {{(TAP_W - REAL_W) {1'b0}}, s_real[tap*REAL_W+:REAL_W]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_reg <= {`GD_CPULSE_BITS{1'b0}};
      active_reg <= {`GD_CPULSE_BITS{1'b0}};
    end else begin
      for (tap = 0; tap < TAPS; tap = tap + 1) begin
        if (s_wr_en && s_wr_tap == tap[5:0]) begin
          shadow_reg[tap*TAP_W+:TAP_W] <= s_wr_data;
        end
      end
      if (s_load) begin
        active_reg <= load_value;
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
  assign m_active  = active_reg;

endmodule
