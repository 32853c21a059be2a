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

  logic started;

  gd_ram_start #(
      .WIDTH(1)
  ) u_start (
      .clk    (clk),
      .enables(s_en),
      .started(started)
  );

  a_addr :
  assert property (@(posedge clk) started && s_en |-> 32'(s_addr) < DEPTH);

endmodule
