module gd_ram_1rw #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 1024,
    parameter ADDR_W = 10
) (
    input               clk,
    input               s_en,
    input               s_we,
    input  [ADDR_W-1:0] s_addr,
    input  [ WIDTH-1:0] s_wdata,
    output [ WIDTH-1:0] m_rdata
);

  localparam FLOP_MAX_BITS = 4096;

  // macro kinds as in gd_ram_1rw_tile
  localparam KIND_64X21 = 0;
  localparam KIND_64X25 = 1;
  localparam KIND_64X28 = 2;
  localparam KIND_64X256 = 3;
  localparam KIND_128X64 = 4;
  localparam KIND_256X32 = 5;
  localparam KIND_256X34 = 6;
  localparam KIND_256X256 = 7;
  localparam KIND_2048X39 = 8;

  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        KIND_64X21, KIND_64X25, KIND_64X28, KIND_64X256: kind_depth = 64;
        KIND_128X64: kind_depth = 128;
        KIND_256X32, KIND_256X34, KIND_256X256: kind_depth = 256;
        default: kind_depth = 2048;
      endcase
    end
  endfunction

  function integer kind_width;
    input integer kind;
    begin
      case (kind)
        KIND_64X21: kind_width = 21;
        KIND_64X25: kind_width = 25;
        KIND_64X28: kind_width = 28;
        KIND_64X256: kind_width = 256;
        KIND_128X64: kind_width = 64;
        KIND_256X32: kind_width = 32;
        KIND_256X34: kind_width = 34;
        KIND_256X256: kind_width = 256;
        default: kind_width = 39;
      endcase
    end
  endfunction

  // footprint in um^2 with 5 um added on every side for halo and routing
  function integer kind_footprint;
    input integer kind;
    begin
      case (kind)
        KIND_64X21: kind_footprint = 329;
        KIND_64X25: kind_footprint = 370;
        KIND_64X28: kind_footprint = 394;
        KIND_64X256: kind_footprint = 2457;
        KIND_128X64: kind_footprint = 844;
        KIND_256X32: kind_footprint = 955;
        KIND_256X34: kind_footprint = 984;
        KIND_256X256: kind_footprint = 4066;
        default: kind_footprint = 5356;
      endcase
    end
  endfunction

  function integer kind_count;
    input integer kind;
    input integer width;
    input integer depth;
    begin
      kind_count = ((depth + kind_depth(kind) - 1) / kind_depth(kind)) *
          ((width + kind_width(kind) - 1) / kind_width(kind));
    end
  endfunction

  // smallest total footprint, ties to fewer macros
  function integer best_kind;
    input integer width;
    input integer depth;
    integer kind;
    integer area;
    integer best_area;
    begin
      best_kind = KIND_64X21;
      best_area = kind_count(KIND_64X21, width, depth) * kind_footprint(KIND_64X21);
      for (kind = KIND_64X25; kind <= KIND_2048X39; kind = kind + 1) begin
        area = kind_count(kind, width, depth) * kind_footprint(kind);
        if (area < best_area || (area == best_area && kind_count(
                kind, width, depth
            ) < kind_count(
                best_kind, width, depth
            ))) begin
          best_kind = kind;
          best_area = area;
        end
      end
    end
  endfunction

  function integer log2_ceil;
    input integer value;
    begin
      log2_ceil = 0;
      while ((1 << log2_ceil) < value) begin
        log2_ceil = log2_ceil + 1;
      end
    end
  endfunction

  localparam KIND = best_kind(WIDTH, DEPTH);
  localparam TILE_DEPTH = kind_depth(KIND);
  localparam TILE_W = kind_width(KIND);
  localparam TILE_ADDR_W = log2_ceil(TILE_DEPTH);
  localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam COLUMNS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam PAD_W = COLUMNS * TILE_W;
  localparam PAD_ADDR_W = ((ADDR_W > TILE_ADDR_W) ? ADDR_W : TILE_ADDR_W) + 1;

  // read data holds until the next access, and is not defined after a write
  generate
    if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flop
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (s_en) begin
          if (s_we) begin
            mem_reg[s_addr] <= s_wdata;
          end else if (s_addr < DEPTH) begin
            rdata_reg <= mem_reg[s_addr];
          end else begin
            rdata_reg <= {WIDTH{1'b0}};
          end
        end
      end

      assign m_rdata = rdata_reg;
    end else begin : g_macro
      wire    [PAD_ADDR_W-1:0] addr;
      wire    [     PAD_W-1:0] wdata;
      wire    [PAD_W*ROWS-1:0] row_rdata;
      wire    [      ROWS-1:0] row_select;
      reg     [      ROWS-1:0] rd_select_reg;
      reg     [     PAD_W-1:0] rdata_mux;
      integer                  row_index;

      // one spare top bit keeps every row tag inside the address
      assign addr = {{(PAD_ADDR_W - ADDR_W) {1'b0}}, s_addr};

      if (PAD_W > WIDTH) begin : g_pad_data
        assign wdata = {{(PAD_W - WIDTH) {1'b0}}, s_wdata};
      end else begin : g_data
        assign wdata = s_wdata;
      end

      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [PAD_ADDR_W-1:0] ROW_TAG = row;

        assign row_select[row] = (addr >> TILE_ADDR_W) == ROW_TAG;

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          gd_ram_1rw_tile #(
              .KIND  (KIND),
              .WIDTH (TILE_W),
              .ADDR_W(TILE_ADDR_W)
          ) u_tile (
              .clk    (clk),
              .s_en   (s_en && row_select[row]),
              .s_we   (s_we),
              .s_addr (addr[TILE_ADDR_W-1:0]),
              .s_wdata(wdata[column*TILE_W+:TILE_W]),
              .m_rdata(row_rdata[row*PAD_W+column*TILE_W+:TILE_W])
          );
        end
      end

      always @(posedge clk) begin
        if (s_en && !s_we) begin
          rd_select_reg <= row_select;
        end
      end

      // output select
      always @(*) begin
        rdata_mux = {PAD_W{1'b0}};
        for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin
          rdata_mux = rdata_mux | (row_rdata[row_index*PAD_W+:PAD_W] & {PAD_W{rd_select_reg[row_index]}});
        end
      end

      assign m_rdata = rdata_mux[WIDTH-1:0];
    end
  endgenerate

endmodule
