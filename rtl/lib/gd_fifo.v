module gd_fifo #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 16,
    parameter LEVEL_W = 5
) (
    input                clk,
    input                rst_n,
    input                s_valid,
    output               s_ready,
    input  [  WIDTH-1:0] s_data,
    output               m_valid,
    input                m_ready,
    output [  WIDTH-1:0] m_data,
    output [LEVEL_W-1:0] level
);

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam integer FULL_COUNT = DEPTH;
  localparam [ADDR_W-1:0] LAST_ADDR = LAST_INDEX[ADDR_W-1:0];
  localparam [LEVEL_W-1:0] FULL_LEVEL = FULL_COUNT[LEVEL_W-1:0];
  localparam [LEVEL_W-1:0] LEVEL_ONE = 1;

  reg [ADDR_W-1:0] wr_ptr_reg;
  reg [ADDR_W-1:0] rd_ptr_reg;
  reg [LEVEL_W-1:0] ram_count_reg;
  reg [LEVEL_W-1:0] level_reg;
  reg s_ready_reg;
  reg rd_pending_reg;
  reg out0_valid_reg;
  reg out1_valid_reg;
  reg [WIDTH-1:0] out0_data_reg;
  reg [WIDTH-1:0] out1_data_reg;

  wire [WIDTH-1:0] ram_rd_data;

  // handshakes
  wire push = s_valid && s_ready_reg;
  wire pop = out0_valid_reg && m_ready;

  // output buffer occupancy after this edge, before any new word lands
  wire [1:0] out_kept = {1'b0, out0_valid_reg} + {1'b0, out1_valid_reg} - {1'b0, pop};

  // a push skips the RAM when nothing is queued in front of it
  wire bypass = push && ram_count_reg == {LEVEL_W{1'b0}} && !rd_pending_reg && out_kept != 2'd2;
  wire ram_wr = push && !bypass;

  // read ahead while the output buffer has room for the word in flight and this one
  wire               ram_rd = ram_count_reg != {LEVEL_W{1'b0}} &&
      ({1'b0, out_kept} + {2'b00, rd_pending_reg}) < 3'd2;

  wire land_valid = rd_pending_reg || bypass;
  wire [WIDTH-1:0] land_data = rd_pending_reg ? ram_rd_data : s_data;

  wire [LEVEL_W-1:0] level_next = level_reg + (push ? LEVEL_ONE : {LEVEL_W{1'b0}}) -
      (pop ? LEVEL_ONE : {LEVEL_W{1'b0}});

  gd_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk      (clk),
      .s_wr_en  (ram_wr),
      .s_wr_addr(wr_ptr_reg),
      .s_wr_data(s_data),
      .s_rd_en  (ram_rd),
      .s_rd_addr(rd_ptr_reg),
      .m_rd_data(ram_rd_data)
  );

  // pointers and counts
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg     <= {ADDR_W{1'b0}};
      rd_ptr_reg     <= {ADDR_W{1'b0}};
      ram_count_reg  <= {LEVEL_W{1'b0}};
      rd_pending_reg <= 1'b0;
      level_reg      <= {LEVEL_W{1'b0}};
      s_ready_reg    <= 1'b0;
    end else begin
      if (ram_wr) begin
        wr_ptr_reg <= (wr_ptr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (ram_rd) begin
        rd_ptr_reg <= (rd_ptr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : rd_ptr_reg + 1'b1;
      end
      ram_count_reg  <= ram_count_reg + (ram_wr ? LEVEL_ONE : {LEVEL_W{1'b0}}) -
          (ram_rd ? LEVEL_ONE : {LEVEL_W{1'b0}});
      rd_pending_reg <= ram_rd;
      level_reg <= level_next;
      s_ready_reg <= level_next != FULL_LEVEL;
    end
  end

  // output buffer valids
  always @(posedge clk) begin
    if (!rst_n) begin
      out0_valid_reg <= 1'b0;
      out1_valid_reg <= 1'b0;
    end else begin
      out0_valid_reg <= out_kept != 2'd0 || land_valid;
      out1_valid_reg <= out_kept == 2'd2 || (out_kept == 2'd1 && land_valid);
    end
  end

  // output buffer data, head always in out0
  always @(posedge clk) begin
    if (pop || !out0_valid_reg) begin
      out0_data_reg <= out1_valid_reg ? out1_data_reg : land_data;
    end
    if (land_valid && out_kept == 2'd1) begin
      out1_data_reg <= land_data;
    end
  end

  assign s_ready = s_ready_reg;
  assign m_valid = out0_valid_reg;
  assign m_data  = out0_data_reg;
  assign level   = level_reg;

endmodule
