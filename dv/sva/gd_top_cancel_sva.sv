// read port of the cancellation energy sums
module gd_top_cancel_sva #(
    parameter int NUM_CHAINS = 64
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [64*NUM_CHAINS-1:0] s_sum,
    input logic [  `GD_CHAIN_W-1:0] s_chain,
    input logic [             63:0] m_sum
);

  localparam int LATENCY = `GD_CANCEL_RD_LAT;

  // cycles since reset, so the data registers have been filled
  int live;
  logic [`GD_CHAIN_W-1:0] chain_reg;
  logic [63:0] picked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= 0;
    end else if (live < LATENCY) begin
      live <= live + 1;
    end
    chain_reg <= s_chain;
  end

  always_comb begin
    picked = '0;
    for (int chain = 0; chain < NUM_CHAINS; chain++) begin
      if (chain_reg == chain) picked = s_sum[64*chain+:64];
    end
  end

  a_read :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) live == LATENCY |-> m_sum == $past(
      picked, LATENCY - 1
  ));

endmodule

bind gd_top_cancel gd_top_cancel_sva #(
    .NUM_CHAINS(NUM_CHAINS)
) u_gd_top_cancel_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_sum  (s_sum),
    .s_chain(s_chain),
    .m_sum  (m_sum)
);
