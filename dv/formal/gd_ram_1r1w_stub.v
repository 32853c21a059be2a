module gd_ram_1r1w #(
    parameter WIDTH       = 64,
    parameter DEPTH       = 192,
    parameter ADDR_W      = 8,
    parameter BLOCK_DEPTH = 128
) (
    input               clk,
    input               s_wr_en,
    input  [ADDR_W-1:0] s_wr_addr,
    input  [ WIDTH-1:0] s_wr_data,
    input               s_rd_en,
    input  [ADDR_W-1:0] s_rd_addr,
    output [ WIDTH-1:0] m_rd_data
);

  localparam BLOCK_ADDR_W = $clog2(BLOCK_DEPTH);
  localparam BLOCK_W = ADDR_W - BLOCK_ADDR_W;

  // no storage: a read returns the block of its own address, so the word names where it came from
  reg [BLOCK_W-1:0] block_reg;

  always @(posedge clk) begin
    if (s_rd_en) begin
      block_reg <= s_rd_addr[ADDR_W-1:BLOCK_ADDR_W];
    end
  end

  assign m_rd_data = {{(WIDTH - BLOCK_W) {1'b0}}, block_reg};

endmodule
