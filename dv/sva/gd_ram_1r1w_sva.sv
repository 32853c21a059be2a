`include "gd_defs.vh"

module gd_ram_1r1w_sva #(
    parameter int DEPTH       = 192,
    parameter int ADDR_W      = 8,
    parameter int BLOCK_DEPTH = 128
) (
    input logic              clk,
    input logic              s_wr_en,
    input logic [ADDR_W-1:0] s_wr_addr,
    input logic              s_rd_en,
    input logic [ADDR_W-1:0] s_rd_addr
);

  initial begin
    if ((1 << ADDR_W) < DEPTH) begin
      $error("gd_ram_1r1w: ADDR_W %0d is too narrow for DEPTH %0d", ADDR_W, DEPTH);
    end
    if (BLOCK_DEPTH != 64 && BLOCK_DEPTH != 128) begin
      $error("gd_ram_1r1w: BLOCK_DEPTH %0d, the register files take 64 or 128", BLOCK_DEPTH);
    end
  end

  // The wrapper has no reset, so the checks start once a reset asserted from time zero has passed
  // the reset tree and set the logic that drives the ports. Counting the edges matters in a
  // two-state random start, where the ports are never unknown.
  logic started;
  int   edges;
  initial begin
    started = 1'b0;
    edges   = 0;
  end
  always @(posedge clk) begin
    if (edges <= `GD_RESET_DELAY) edges <= edges + 1;
    if (edges >= `GD_RESET_DELAY && !$isunknown({s_wr_en, s_rd_en})) started <= 1'b1;
  end

  a_wr_addr :
  assert property (@(posedge clk) started && s_wr_en |-> 32'(s_wr_addr) < DEPTH);

  a_rd_addr :
  assert property (@(posedge clk) started && s_rd_en |-> 32'(s_rd_addr) < DEPTH);

endmodule
