module gd_ram_1r1w_block #(
    parameter WIDTH  = 64,
    parameter KIND   = 2,
    parameter ADDR_W = 7,
    parameter TILE_W = 64
) (
    input               clk,
    input               s_wr_en,
    input  [ADDR_W-1:0] s_wr_addr,
    input  [ WIDTH-1:0] s_wr_data,
    input               s_rd_en,
    input  [ADDR_W-1:0] s_rd_addr,
    output [ WIDTH-1:0] m_rd_data
);

  localparam KIND_32X46 = 0;
  localparam KIND_64X64 = 1;
  localparam KIND_128X64 = 2;

  localparam TILES = (WIDTH + TILE_W - 1) / TILE_W;
  localparam PAD_W = TILES * TILE_W;

  wire [PAD_W-1:0] wr_data;
  wire [PAD_W-1:0] rd_data;

  generate
    if (PAD_W > WIDTH) begin : g_pad
      assign wr_data = {{(PAD_W - WIDTH) {1'b0}}, s_wr_data};
    end else begin : g_no_pad
      assign wr_data = s_wr_data;
    end

    genvar tile;
    for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
      if (KIND == KIND_128X64) begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (s_rd_en),
            .raddr_in (s_rd_addr),
            .rdata_out(rd_data[tile*TILE_W+:TILE_W]),
            .wclk     (clk),
            .wen_in   (s_wr_en),
            .waddr_in (s_wr_addr),
            .wdata_in (wr_data[tile*TILE_W+:TILE_W]),
            .wmask_in ({TILE_W{1'b1}})
        );
      end else if (KIND == KIND_64X64) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (s_rd_en),
            .raddr_in (s_rd_addr),
            .rdata_out(rd_data[tile*TILE_W+:TILE_W]),
            .wclk     (clk),
            .wen_in   (s_wr_en),
            .waddr_in (s_wr_addr),
            .wdata_in (wr_data[tile*TILE_W+:TILE_W]),
            .wmask_in ({TILE_W{1'b1}})
        );
      end else if (KIND == KIND_32X46) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .ren_in   (s_rd_en),
            .raddr_in (s_rd_addr),
            .rdata_out(rd_data[tile*TILE_W+:TILE_W]),
            .wclk     (clk),
            .wen_in   (s_wr_en),
            .waddr_in (s_wr_addr),
            .wdata_in (wr_data[tile*TILE_W+:TILE_W]),
            .wmask_in ({TILE_W{1'b1}})
        );
      end
    end
  endgenerate

  assign m_rd_data = rd_data[WIDTH-1:0];

endmodule
