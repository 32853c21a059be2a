module gd_ram_banked #(
    parameter WIDTH       = 64,
    parameter BANKS       = 3,
    parameter BANK_W      = 2,
    parameter WORD_ADDR_W = 6
) (
    input                    clk,
    input                    s_wr_en,
    input  [     BANK_W-1:0] s_wr_bank,
    input  [WORD_ADDR_W-1:0] s_wr_addr,
    input  [      WIDTH-1:0] s_wr_data,
    input                    s_rd_en,
    input  [     BANK_W-1:0] s_rd_bank,
    input  [WORD_ADDR_W-1:0] s_rd_addr,
    output [      WIDTH-1:0] m_rd_data
);

  // no storage: a read returns its own bank, so the word names where it came from
  reg [BANK_W-1:0] bank_reg;

  always @(posedge clk) begin
    if (s_rd_en) begin
      bank_reg <= s_rd_bank;
    end
  end

  assign m_rd_data = {{(WIDTH - BANK_W) {1'b0}}, bank_reg};

endmodule
