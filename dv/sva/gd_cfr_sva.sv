module gd_cfr_sva #(
    parameter int NUM_ALLOC = 8
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 s_notice,
    input logic [NUM_ALLOC-1:0] claim,
    input logic [NUM_ALLOC-1:0] busy,
    input logic                 overflow
);

  localparam int BUSY_CYCLES = 64;
  localparam int CLAIM_DEPTH = 5;
  localparam int NOTICE = 31;
  localparam int WINDOW = 2 * NOTICE + 1;
  localparam int SINCE_MAX = 255;

  // Cycles since the stage input carried B-31 of a commit. A peak at n is
  // decided CLAIM_DEPTH cycles after it entered.
  int since;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since <= SINCE_MAX;
    end else if (s_notice) begin
      since <= 1;
    end else if (since < SINCE_MAX) begin
      since <= since + 1;
    end
  end

  wire blackout = since >= CLAIM_DEPTH && since < CLAIM_DEPTH + WINDOW;

  a_claim_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $onehot0(claim));

  a_overflow_all_busy :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) overflow |-> claim == '0 && &busy);

  a_blackout_claim :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) blackout |-> claim == '0);

  a_blackout_overflow :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) blackout |-> !overflow);

  a_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {claim, busy, overflow}
  ));

  genvar alloc;
  generate
    for (alloc = 0; alloc < NUM_ALLOC; alloc++) begin : g_alloc
      a_claim_free :
      assert property (@(posedge clk) disable iff (rst_n !== 1'b1) claim[alloc] |-> !busy[alloc]);

      a_busy_span :
      assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
          rst_n && claim[alloc] |=> busy[alloc] [* BUSY_CYCLES - 1] ##1 !busy[alloc]);

      a_busy_from_claim :
      assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && !busy[alloc] ##1 busy[alloc] |-> $past(
          claim[alloc]
      ));

      a_lowest_free :
      assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
          claim[alloc] |-> (busy & ((NUM_ALLOC'(1) << alloc) - 1'b1)) == ((NUM_ALLOC'(1) << alloc) - 1'b1));

      c_reclaim :
      cover property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && claim[alloc] ##BUSY_CYCLES claim[alloc]);
    end
  endgenerate

  c_overflow :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) overflow);

  c_blackout_edge :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) since == CLAIM_DEPTH + WINDOW && claim != '0);

endmodule

bind gd_cfr_stage gd_cfr_sva #(
    .NUM_ALLOC(NUM_ALLOC)
) u_gd_cfr_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .s_notice(s_notice),
    .claim   (claim),
    .busy    (busy),
    .overflow(overflow)
);
