`include "gd_defs.vh"

module gd_lutb_cancel #(
    parameter NUM_CHAINS = `GD_NUM_CHAINS
) (
    input wire clk,
    input wire rst_n,

    // builds that wait for a boundary, and the job that completed one
    input wire [ NUM_CHAINS-1:0] s_ready,
    input wire                   s_done,
    input wire [`GD_CHAIN_W-1:0] s_done_chain,
    input wire [            1:0] s_done_kind,

    // bank events of every chain
    input wire [NUM_CHAINS-1:0] s_rb_pending,
    input wire [NUM_CHAINS-1:0] s_swap,

    // report of a cancelled result, taken when the builder reports no job of its own
    output wire                   m_valid,
    output wire [`GD_CHAIN_W-1:0] m_chain,
    output wire [            1:0] m_kind,
    input  wire                   s_take
);

  localparam KIND_W = 2;

  reg     [       NUM_CHAINS-1:0] rb_last_reg;
  reg     [KIND_W*NUM_CHAINS-1:0] kind_reg;
  reg     [       NUM_CHAINS-1:0] pending_reg;
  reg     [       NUM_CHAINS-1:0] cancel_rise;
  reg     [       NUM_CHAINS-1:0] report_now;
  reg                             found;
  reg     [      `GD_CHAIN_W-1:0] report_chain;
  reg     [           KIND_W-1:0] report_kind;
  integer                         chain_index;

  // A rollback is accepted in the cycle before its pending bit rises. A result still ready then
  // was cancelled, unless a swap took it in the same boundary read. A step's result is left out,
  // because it is not a result of the loop.
  always @(*) begin
    for (chain_index = 0; chain_index < NUM_CHAINS; chain_index = chain_index + 1) begin
      cancel_rise[chain_index] = s_rb_pending[chain_index] && !rb_last_reg[chain_index] &&
          s_ready[chain_index] && !s_swap[chain_index] &&
          kind_reg[chain_index*KIND_W+:KIND_W] != `GD_JOB_STEP;
    end
  end

  // lowest chain first
  always @(*) begin
    found        = 1'b0;
    report_chain = {`GD_CHAIN_W{1'b0}};
    report_kind  = `GD_JOB_UPDATE;
    report_now   = {NUM_CHAINS{1'b0}};
    for (chain_index = NUM_CHAINS - 1; chain_index >= 0; chain_index = chain_index - 1) begin
      if (pending_reg[chain_index]) begin
        found                   = 1'b1;
        report_chain            = chain_index[`GD_CHAIN_W-1:0];
        report_kind             = kind_reg[chain_index*KIND_W+:KIND_W];
        report_now              = {NUM_CHAINS{1'b0}};
        report_now[chain_index] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rb_last_reg <= {NUM_CHAINS{1'b0}};
      pending_reg <= {NUM_CHAINS{1'b0}};
    end else begin
      rb_last_reg <= s_rb_pending;
      pending_reg <= (pending_reg & ~(s_take ? report_now : {NUM_CHAINS{1'b0}})) | cancel_rise;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      kind_reg <= {(KIND_W * NUM_CHAINS) {1'b0}};
    end else begin
      for (chain_index = 0; chain_index < NUM_CHAINS; chain_index = chain_index + 1) begin
        if (s_done && s_done_chain == chain_index[`GD_CHAIN_W-1:0]) begin
          kind_reg[chain_index*KIND_W+:KIND_W] <= s_done_kind;
        end
      end
    end
  end

  assign m_valid = found;
  assign m_chain = report_chain;
  assign m_kind  = report_kind;

endmodule
