`include "gd_defs.vh"

module gd_bank_monitor #(
    parameter int NUM_BRANCH = `GD_NUM_BRANCH,
    parameter int ADDR_W     = `GD_BANK_ADDR_W,
    parameter int BANK_W     = `GD_BANK_W,
    parameter int GEN_W      = `GD_BANK_GEN_W
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [           BANK_W-1:0] active,
    input  logic [           BANK_W-1:0] shadow,
    input  logic [           BANK_W-1:0] last_good,
    input  logic [            GEN_W-1:0] gen,
    input  logic                         invalidate,
    input  logic                         boundary,
    input  logic                         judge_req,
    input  logic [            GEN_W-1:0] judge_tag,
    input  logic                         rollback_req,
    input  logic [            GEN_W-1:0] rollback_tag,
    input  logic                         judged,
    input  logic                         rb_pending,
    input  logic                         rd_en,
    input  logic [NUM_BRANCH*ADDR_W-1:0] rd_addr,
    input  logic [       NUM_BRANCH-1:0] wr_en,
    input  logic [           ADDR_W-1:0] wr_addr,
    output logic [           BANK_W-1:0] read_bank,
    output logic                         one_read_bank,
    output logic [           BANK_W-1:0] write_bank,
    output logic                         writing,
    output logic                         rst_n_last,
    output logic [           BANK_W-1:0] active_last,
    output logic [            GEN_W-1:0] gen_last,
    output logic [           BANK_W-1:0] read_bank_last,
    output logic                         read_last,
    output logic                         boundary_last,
    output logic                         invalidate_last,
    output logic                         judge_last,
    output logic [            GEN_W-1:0] judge_tag_last,
    output logic                         rollback_last,
    output logic [            GEN_W-1:0] rollback_tag_last,
    output logic                         judged_last,
    output logic                         rb_pending_last,
    output logic                         active_moved,
    output logic                         roles_moved,
    output logic                         gen_moved,
    output logic                         judge_missed,
    output logic                         rollback_missed
);

  localparam int IDX_W = ADDR_W - BANK_W;

  // bank of each access
  always_comb begin
    read_bank = rd_addr[ADDR_W-1:IDX_W];
    one_read_bank = 1'b1;
    for (int branch = 1; branch < NUM_BRANCH; branch++) begin
      if (rd_addr[branch*ADDR_W+IDX_W+:BANK_W] != read_bank) begin
        one_read_bank = 1'b0;
      end
    end
  end

  assign write_bank = wr_addr[ADDR_W-1:IDX_W];
  assign writing = |wr_en;

  // previous cycle
  logic [3*BANK_W-1:0] roles_last;

  always_ff @(posedge clk) begin
    rst_n_last        <= rst_n;
    roles_last        <= {active, shadow, last_good};
    active_last       <= active;
    gen_last          <= gen;
    read_bank_last    <= read_bank;
    read_last         <= rd_en;
    boundary_last     <= boundary;
    invalidate_last   <= invalidate;
    judge_last        <= judge_req;
    judge_tag_last    <= judge_tag;
    rollback_last     <= rollback_req;
    rollback_tag_last <= rollback_tag;
    judged_last       <= judged;
    rb_pending_last   <= rb_pending;
  end

  assign active_moved = active != active_last;
  assign roles_moved = {active, shadow, last_good} != roles_last;
  assign gen_moved = gen != gen_last;

  // only the generation after the events of the request's cycle takes it
  assign judge_missed = judge_last && gen != judge_tag_last;
  assign rollback_missed = rollback_last && gen != rollback_tag_last;

endmodule
