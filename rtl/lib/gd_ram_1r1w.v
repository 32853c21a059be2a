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

  localparam FLOP_MAX_BITS = 4096;

  // block kinds as in gd_ram_1r1w_block
  localparam KIND_32X46 = 0;
  localparam KIND_64X64 = 1;
  localparam KIND_128X64 = 2;

  // depth cover: blocks of BLOCK_DEPTH words (128 or 64), then one 64- or 32-word block for
  // the rest
  localparam FULL_KIND = (BLOCK_DEPTH == 64) ? KIND_64X64 : KIND_128X64;
  localparam FULL_ADDR_W = (BLOCK_DEPTH == 64) ? 6 : 7;
  localparam FULL_BLOCKS = DEPTH / BLOCK_DEPTH;
  localparam REST = DEPTH % BLOCK_DEPTH;
  localparam NUM_BLOCKS = FULL_BLOCKS + ((REST > 0) ? 1 : 0);
  localparam PAD_ADDR_W = ((ADDR_W > FULL_ADDR_W) ? ADDR_W : FULL_ADDR_W) + 1;
  localparam LAST_KIND = (REST == 0) ? FULL_KIND :
                         (REST > 64) ? KIND_128X64 :
                         (REST > 32) ? KIND_64X64 : KIND_32X46;

  function integer kind_width;
    input integer kind;
    begin
      kind_width = (kind == KIND_32X46) ? 46 : 64;
    end
  endfunction

  function integer kind_addr_w;
    input integer kind;
    begin
      kind_addr_w = (kind == KIND_128X64) ? 7 : (kind == KIND_64X64) ? 6 : 5;
    end
  endfunction

  generate
    if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flop
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (s_wr_en) begin
          mem_reg[s_wr_addr] <= s_wr_data;
        end
        if (s_rd_en) begin
          rd_data_reg <= mem_reg[s_rd_addr];
        end
      end

      assign m_rd_data = rd_data_reg;
    end else begin : g_macro
      wire    [WIDTH*NUM_BLOCKS-1:0] block_rd_data;
      reg     [      NUM_BLOCKS-1:0] rd_select_reg;
      wire    [      NUM_BLOCKS-1:0] rd_select;
      reg     [           WIDTH-1:0] rd_data_mux;
      integer                        block_index;
      wire    [      PAD_ADDR_W-1:0] wr_addr;
      wire    [      PAD_ADDR_W-1:0] rd_addr;

      // one spare top bit keeps every block tag inside the address
      assign wr_addr = {{(PAD_ADDR_W - ADDR_W) {1'b0}}, s_wr_addr};
      assign rd_addr = {{(PAD_ADDR_W - ADDR_W) {1'b0}}, s_rd_addr};

      genvar block;
      for (block = 0; block < NUM_BLOCKS; block = block + 1) begin : g_block
        localparam KIND = (block < FULL_BLOCKS) ? FULL_KIND : LAST_KIND;
        localparam BLOCK_ADDR_W = kind_addr_w(KIND);
        localparam integer BLOCK_INDEX = (block * BLOCK_DEPTH) >> BLOCK_ADDR_W;
        localparam [PAD_ADDR_W-1:0] BLOCK_TAG = BLOCK_INDEX[PAD_ADDR_W-1:0];

        wire wr_select = (wr_addr >> BLOCK_ADDR_W) == BLOCK_TAG;
        assign rd_select[block] = (rd_addr >> BLOCK_ADDR_W) == BLOCK_TAG;

        gd_ram_1r1w_block #(
            .WIDTH (WIDTH),
            .KIND  (KIND),
            .ADDR_W(BLOCK_ADDR_W),
            .TILE_W(kind_width(KIND))
        ) u_block (
            .clk      (clk),
            .s_wr_en  (s_wr_en && wr_select),
            .s_wr_addr(wr_addr[BLOCK_ADDR_W-1:0]),
            .s_wr_data(s_wr_data),
            .s_rd_en  (s_rd_en && rd_select[block]),
            .s_rd_addr(rd_addr[BLOCK_ADDR_W-1:0]),
            .m_rd_data(block_rd_data[block*WIDTH+:WIDTH])
        );
      end

      always @(posedge clk) begin
        if (s_rd_en) begin
          rd_select_reg <= rd_select;
        end
      end

      // output select
      always @(*) begin
        rd_data_mux = {WIDTH{1'b0}};
        for (block_index = 0; block_index < NUM_BLOCKS; block_index = block_index + 1) begin
          rd_data_mux = rd_data_mux |
              (block_rd_data[block_index*WIDTH+:WIDTH] & {WIDTH{rd_select_reg[block_index]}});
        end
      end

      assign m_rd_data = rd_data_mux;
    end
  endgenerate

endmodule
