`include "gd_defs.vh"

module gd_ram_start #(
    parameter int WIDTH = 1
) (
    input  logic             clk,
    input  logic [WIDTH-1:0] enables,
    output logic             started
);

  // The wrappers have no reset, so their checks start once a reset asserted from time zero has
  // passed the reset tree and set the logic that drives the ports. Counting the edges matters in a
  // two-state random start, where the ports are never unknown.
  int edges;

  initial begin
    started = 1'b0;
    edges   = 0;
  end

  always @(posedge clk) begin
    if (edges <= `GD_RESET_DELAY) edges <= edges + 1;
    if (edges >= `GD_RESET_DELAY && !$isunknown(enables)) started <= 1'b1;
  end

endmodule
