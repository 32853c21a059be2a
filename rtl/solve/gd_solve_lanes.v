module gd_solve_lanes #(
    parameter NUM_LANES  = 128,
    parameter NUM_CHAINS = 8,
    parameter NUM_COLS   = 41,
    parameter MANT_W     = 24,
    parameter ACC_W      = 61
) (
    input wire clk,
    input wire rst_n,

    // column values and lane timing from the basis
    input wire [NUM_COLS*2*MANT_W-1:0] s_col,
    input wire [                  2:0] s_step,
    input wire                         s_valid,
    input wire                         s_clear,

    // drain into the factorization store
    input  wire                          s_drain_start,
    output wire                          m_drain_busy,
    output wire                          m_wr_en,
    output wire [                   6:0] m_wr_addr,
    output wire [NUM_CHAINS*2*ACC_W-1:0] m_wr_data
);

  localparam CHAIN_LEN = NUM_LANES / NUM_CHAINS;
  localparam DRAIN_LEN = CHAIN_LEN * 7;
  localparam CLEAR_DELAY = 3;
  localparam TAIL_W = 2 * ACC_W;
  localparam DRAIN_LAST = DRAIN_LEN - 1;

  // clear reaches the adders three cycles after operand select
  reg [CLEAR_DELAY-1:0] clear_delay_reg;

  always @(posedge clk) begin
    if (!rst_n) clear_delay_reg <= {CLEAR_DELAY{1'b0}};
    else clear_delay_reg <= {clear_delay_reg[CLEAR_DELAY-2:0], s_clear};
  end

  // drain counter
  reg        drain_reg;
  reg  [6:0] drain_count_reg;
  wire       drain = s_drain_start || drain_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_reg <= 1'b0;
      drain_count_reg <= 7'd0;
    end else if (s_drain_start) begin
      drain_reg <= 1'b1;
      drain_count_reg <= 7'd1;
    end else if (drain_reg) begin
      if ({25'd0, drain_count_reg} == DRAIN_LAST) drain_reg <= 1'b0;
      drain_count_reg <= drain_count_reg + 7'd1;
    end
  end

  wire [NUM_LANES*TAIL_W-1:0] tails;

  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      wire [TAIL_W-1:0] chain_in;

      if (lane % CHAIN_LEN == 0) begin : g_head
        assign chain_in = {TAIL_W{1'b0}};
      end else begin : g_link
        assign chain_in = tails[(lane-1)*TAIL_W+:TAIL_W];
      end

      gd_solve_lane #(
          .LANE     (lane),
          .NUM_LANES(NUM_LANES),
          .NUM_COLS (NUM_COLS),
          .MANT_W   (MANT_W),
          .ACC_W    (ACC_W)
      ) u_lane (
          .clk    (clk),
          .s_col  (s_col),
          .s_step (s_step),
          .s_valid(s_valid),
          .s_clear(clear_delay_reg[CLEAR_DELAY-1]),
          .s_drain(drain),
          .s_chain(chain_in),
          .m_tail (tails[lane*TAIL_W+:TAIL_W])
      );
    end
  endgenerate

  // store write, one word per chain per cycle
  reg                             wr_en_reg;
  reg     [                  6:0] wr_addr_reg;
  reg     [NUM_CHAINS*TAIL_W-1:0] wr_data_reg;
  integer                         chain;

  always @(posedge clk) begin
    if (!rst_n) wr_en_reg <= 1'b0;
    else wr_en_reg <= drain;
  end

  always @(posedge clk) begin
    wr_addr_reg <= s_drain_start ? 7'd0 : drain_count_reg;
    for (chain = 0; chain < NUM_CHAINS; chain = chain + 1) begin
      wr_data_reg[chain*TAIL_W+:TAIL_W] <= tails[((chain+1)*CHAIN_LEN-1)*TAIL_W+:TAIL_W];
    end
  end

  assign m_drain_busy = drain || wr_en_reg;
  assign m_wr_en = wr_en_reg;
  assign m_wr_addr = wr_addr_reg;
  assign m_wr_data = wr_data_reg;

endmodule
