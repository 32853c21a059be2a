`include "gd_defs.vh"

module gd_top_cancel #(
    parameter NUM_CHAINS = 64
) (
    input wire clk,
    input wire rst_n,

    // sums of every chain, {stage 2, stage 1}
    input wire [64*NUM_CHAINS-1:0] s_sum,

    // read port, the sums of the chosen chain GD_CANCEL_RD_LAT cycles later
    input  wire [`GD_CHAIN_W-1:0] s_chain,
    output wire [           63:0] m_sum
);

  localparam CHAIN_W = `GD_CHAIN_W;
  localparam NUM_SLOTS = 1 << CHAIN_W;
  localparam SUM_W = 64;
  localparam RADIX = 4;
  localparam LEVEL1_W = NUM_SLOTS / RADIX;
  localparam LEVEL2_W = LEVEL1_W / RADIX;

  // chains past the build read zero
  wire [SUM_W*NUM_SLOTS-1:0] sums = {{(SUM_W * (NUM_SLOTS - NUM_CHAINS)) {1'b0}}, s_sum};

  // The index is registered once per level, and each level selects one of
  // four, so no cycle holds more than a 4:1 mux of the chain sums.
  reg [CHAIN_W-1:0] chain_reg;
  reg [CHAIN_W-3:0] chain_level1_reg;
  reg [CHAIN_W-5:0] chain_level2_reg;
  reg [SUM_W-1:0] sum_reg;
  wire [SUM_W*LEVEL1_W-1:0] level1;
  wire [SUM_W*LEVEL2_W-1:0] level2;

  always @(posedge clk) begin
    if (!rst_n) begin
      chain_reg        <= {CHAIN_W{1'b0}};
      chain_level1_reg <= {(CHAIN_W - 2) {1'b0}};
      chain_level2_reg <= {(CHAIN_W - 4) {1'b0}};
    end else begin
      chain_reg        <= s_chain;
      chain_level1_reg <= chain_reg[CHAIN_W-1:2];
      chain_level2_reg <= chain_level1_reg[CHAIN_W-3:2];
    end
  end

  genvar group;
  generate
    for (group = 0; group < LEVEL1_W; group = group + 1) begin : g_level1
      wire [SUM_W*RADIX-1:0] inputs = sums[SUM_W*RADIX*group+:SUM_W*RADIX];
      reg  [      SUM_W-1:0] pick_reg;

      always @(posedge clk) begin
        pick_reg <= inputs[SUM_W*chain_reg[1:0]+:SUM_W];
      end

      assign level1[SUM_W*group+:SUM_W] = pick_reg;
    end

    for (group = 0; group < LEVEL2_W; group = group + 1) begin : g_level2
      wire [SUM_W*RADIX-1:0] inputs = level1[SUM_W*RADIX*group+:SUM_W*RADIX];
      reg  [      SUM_W-1:0] pick_reg;

      always @(posedge clk) begin
        pick_reg <= inputs[SUM_W*chain_level1_reg[1:0]+:SUM_W];
      end

      assign level2[SUM_W*group+:SUM_W] = pick_reg;
    end
  endgenerate

  always @(posedge clk) begin
    sum_reg <= level2[SUM_W*chain_level2_reg+:SUM_W];
  end

  assign m_sum = sum_reg;

endmodule
