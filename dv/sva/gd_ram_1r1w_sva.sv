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

  logic started;

  gd_ram_start #(
      .WIDTH(2)
  ) u_start (
      .clk    (clk),
      .enables({s_wr_en, s_rd_en}),
      .started(started)
  );

  a_wr_addr :
  assert property (@(posedge clk) started && s_wr_en |-> 32'(s_wr_addr) < DEPTH);

  a_rd_addr :
  assert property (@(posedge clk) started && s_rd_en |-> 32'(s_rd_addr) < DEPTH);

endmodule
