module gd_ram_banked_sva #(
    parameter int BANKS       = 3,
    parameter int BANK_W      = 2,
    parameter int WORD_ADDR_W = 6
) (
    input logic              clk,
    input logic              s_wr_en,
    input logic [BANK_W-1:0] s_wr_bank,
    input logic              s_rd_en,
    input logic [BANK_W-1:0] s_rd_bank
);

  initial begin
    if ((1 << BANK_W) < BANKS) begin
      $error("gd_ram_banked: BANK_W %0d is too narrow for %0d banks", BANK_W, BANKS);
    end
    if (WORD_ADDR_W > 6) begin
      $error("gd_ram_banked: %0d-bit word address, a bank takes at most 64 words", WORD_ADDR_W);
    end
  end

  // the wrapper has no reset, so the checks start after the first clock edge, by which a
  // reset asserted from time zero has set the logic that drives the ports
  logic started;
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // an access to a bank that does not exist would be lost, and a read of one would return zero
  a_wr_bank :
  assert property (@(posedge clk) started && s_wr_en |-> 32'(s_wr_bank) < BANKS);

  a_rd_bank :
  assert property (@(posedge clk) started && s_rd_en |-> 32'(s_rd_bank) < BANKS);

endmodule
