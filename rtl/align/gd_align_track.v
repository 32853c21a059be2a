`include "gd_defs.vh"

module gd_align_track #(
    parameter NUM_CHAINS = `GD_NUM_CHAINS,
    parameter DELAY_W    = 24
) (
    input wire clk,
    input wire rst_n,

    // restarts
    input wire                   s_cmd_valid,
    input wire [`GD_CHAIN_W-1:0] s_cmd_chain,
    input wire                   s_cmd_init,
    input wire [ NUM_CHAINS-1:0] s_active_valid,

    // delay of one capture, fresh and tracked
    input  wire                   s_valid,
    input  wire [`GD_CHAIN_W-1:0] s_chain,
    input  wire [    DELAY_W-1:0] s_delay,
    output wire                   m_valid,
    output wire [    DELAY_W-1:0] m_delay
);

  localparam DIFF_W = DELAY_W + 1;
  localparam STEPS = 4;

  // half a sample in Q8.16, and a gain of 1/4 toward each fresh estimate
  localparam [DIFF_W-1:0] TRACK_RANGE = 25'h0_8000;
  localparam TRACK_SHIFT = 2;

  reg [NUM_CHAINS-1:0] known_reg;
  reg [DELAY_W-1:0] estimate_reg[0:NUM_CHAINS-1];
  reg [STEPS-1:0] step_reg;
  reg [`GD_CHAIN_W-1:0] chain_reg;
  reg [DELAY_W-1:0] fresh_reg;
  reg [DELAY_W-1:0] kept_reg;
  reg kept_known_reg;
  reg signed [DIFF_W-1:0] diff_reg;
  reg [DELAY_W-1:0] delay_reg;

  reg restarted_reg;
  reg [DELAY_W-1:0] kept_now;
  reg kept_known_now;
  reg restart_now;
  reg [NUM_CHAINS-1:0] restart;
  integer index;

  wire signed [DIFF_W-1:0] fresh_wide = {fresh_reg[DELAY_W-1], fresh_reg};
  wire signed [DIFF_W-1:0] kept_wide = {kept_reg[DELAY_W-1], kept_reg};
  wire [DIFF_W-1:0] diff_size = diff_reg[DIFF_W-1] ? -diff_reg : diff_reg;
  wire signed [DIFF_W-1:0] step = diff_reg >>> TRACK_SHIFT;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DIFF_W-1:0] tracked = kept_wide + step;
  /* verilator lint_on UNUSEDSIGNAL */
  wire follow = kept_known_reg && !restarted_reg && !restart_now && (diff_size <= TRACK_RANGE);
  wire [DELAY_W-1:0] chosen = follow ? tracked[DELAY_W-1:0] : fresh_reg;

  always @(*) begin
    for (index = 0; index < NUM_CHAINS; index = index + 1) begin
      restart[index] = !s_active_valid[index] ||
          (s_cmd_valid && s_cmd_init && (s_cmd_chain == index[`GD_CHAIN_W-1:0]));
    end
  end

  always @(*) begin
    kept_now       = {DELAY_W{1'b0}};
    kept_known_now = 1'b0;
    restart_now    = 1'b0;
    for (index = 0; index < NUM_CHAINS; index = index + 1) begin
      if (chain_reg == index[`GD_CHAIN_W-1:0]) begin
        kept_now       = estimate_reg[index];
        kept_known_now = known_reg[index];
        restart_now    = restart[index];
      end
    end
  end

  // one step a cycle: read, difference, choice
  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= {STEPS{1'b0}};
    end else begin
      step_reg <= {step_reg[STEPS-2:0], s_valid};
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      chain_reg <= s_chain;
      fresh_reg <= s_delay;
    end
    if (step_reg[0]) begin
      kept_reg       <= kept_now;
      kept_known_reg <= kept_known_now;
    end
    if (s_valid) begin
      restarted_reg <= 1'b0;
    end else if (restart_now) begin
      restarted_reg <= 1'b1;
    end
    if (step_reg[1]) begin
      diff_reg <= fresh_wide - kept_wide;
    end
    if (step_reg[2]) begin
      delay_reg <= chosen;
      for (index = 0; index < NUM_CHAINS; index = index + 1) begin
        if (chain_reg == index[`GD_CHAIN_W-1:0]) begin
          estimate_reg[index] <= chosen;
        end
      end
    end
  end

  // a restart in the cycle of the write wins
  always @(posedge clk) begin
    if (!rst_n) begin
      known_reg <= {NUM_CHAINS{1'b0}};
    end else begin
      for (index = 0; index < NUM_CHAINS; index = index + 1) begin
        if (restart[index]) begin
          known_reg[index] <= 1'b0;
        end else if (step_reg[2] && (chain_reg == index[`GD_CHAIN_W-1:0])) begin
          known_reg[index] <= 1'b1;
        end
      end
    end
  end

  assign m_valid = step_reg[3];
  assign m_delay = delay_reg;

endmodule
