module gd_ram_1r1w #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 192,
    parameter ADDR_W = 8
) (
    input               clk,
    input               s_wr_en,
    input  [ADDR_W-1:0] s_wr_addr,
    input  [ WIDTH-1:0] s_wr_data,
    input               s_rd_en,
    input  [ADDR_W-1:0] s_rd_addr,
    output [ WIDTH-1:0] m_rd_data
);

  localparam BANK_W = 2;

  // no storage: a read returns the bank of its own address, so the word names where it came from
  reg [BANK_W-1:0] bank_reg;

  always @(posedge clk) begin
    if (s_rd_en) begin
      bank_reg <= s_rd_addr[ADDR_W-1-:BANK_W];
    end
  end

  assign m_rd_data = {{(WIDTH - BANK_W) {1'b0}}, bank_reg};

endmodule
