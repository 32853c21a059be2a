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

  // block kinds as in gd_ram_1r1w_block, one block per bank of at most 64 words
  localparam KIND_32X46 = 0;
  localparam KIND_64X64 = 1;
  localparam KIND = (WORD_ADDR_W > 5) ? KIND_64X64 : KIND_32X46;
  localparam TILE_W = (KIND == KIND_64X64) ? 64 : 46;

  wire    [WIDTH*BANKS-1:0] bank_rd_data;
  wire    [      BANKS-1:0] rd_hit;
  reg     [      BANKS-1:0] rd_select_reg;
  reg     [      WIDTH-1:0] rd_data_mux;
  integer                   bank_index;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK_TAG = bank;

      assign rd_hit[bank] = s_rd_en && (s_rd_bank == BANK_TAG);

      gd_ram_1r1w_block #(
          .WIDTH (WIDTH),
          .KIND  (KIND),
          .ADDR_W(WORD_ADDR_W),
          .TILE_W(TILE_W)
      ) u_block (
          .clk      (clk),
          .s_wr_en  (s_wr_en && (s_wr_bank == BANK_TAG)),
          .s_wr_addr(s_wr_addr),
          .s_wr_data(s_wr_data),
          .s_rd_en  (rd_hit[bank]),
          .s_rd_addr(s_rd_addr),
          .m_rd_data(bank_rd_data[bank*WIDTH+:WIDTH])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (s_rd_en) begin
      rd_select_reg <= rd_hit;
    end
  end

  // output select
  always @(*) begin
    rd_data_mux = {WIDTH{1'b0}};
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
      rd_data_mux = rd_data_mux |
          (bank_rd_data[bank_index*WIDTH+:WIDTH] & {WIDTH{rd_select_reg[bank_index]}});
    end
  end

  assign m_rd_data = rd_data_mux;

endmodule
