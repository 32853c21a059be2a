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

  // The wrapper has no reset, so the checks start once the logic that drives the ports is known,
  // which a reset asserted from time zero gives it after it has passed the reset tree.
  logic started;
  initial started = 1'b0;
  always @(posedge clk) if (!$isunknown(s_en)) started <= 1'b1;

  a_addr :
  assert property (@(posedge clk) started && s_en |-> 32'(s_addr) < DEPTH);

endmodule
