`include "gd_defs.vh"

module gd_ram_1rw_sva #(
    parameter int DEPTH  = 1024,
    parameter int ADDR_W = 10
) (
    input logic              clk,
    input logic              s_en,
    input logic [ADDR_W-1:0] s_addr
);

  initial begin
    if ((1 << ADDR_W) < DEPTH) begin
      $error("gd_ram_1rw: ADDR_W %0d is too narrow for DEPTH %0d", ADDR_W, DEPTH);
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
    if (edges >= `GD_RESET_DELAY && !$isunknown(s_en)) started <= 1'b1;
  end

  a_addr :
  assert property (@(posedge clk) started && s_en |-> 32'(s_addr) < DEPTH);

endmodule
