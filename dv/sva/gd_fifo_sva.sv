module gd_fifo_sva #(
    parameter int WIDTH   = 32,
    parameter int DEPTH   = 16,
    parameter int LEVEL_W = 5
) (
    input logic               clk,
    input logic               rst_n,
    input logic               s_valid,
    input logic               s_ready,
    input logic               m_valid,
    input logic               m_ready,
    input logic [  WIDTH-1:0] m_data,
    input logic [LEVEL_W-1:0] level
);

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  initial begin
    if (DEPTH < 2 || (1 << LEVEL_W) <= DEPTH) begin
      $error("gd_fifo: DEPTH %0d needs DEPTH >= 2 and LEVEL_W > log2(DEPTH), LEVEL_W is %0d",
             DEPTH, LEVEL_W);
    end
  end

  // reset
  a_reset_closed :
  assert property (@(posedge clk) !rst_n |=> !s_ready && !m_valid && level == '0);

  // level
  a_level_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) 32'(level) <= DEPTH);

  a_level_count :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n |=> level == $past(
      level
  ) + $past(
      push
  ) - $past(
      pop
  ));

  a_ready_level :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) |-> s_ready == (32'(level) != DEPTH));

  a_valid_level :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) m_valid |-> level != '0);

  // Output held under backpressure. A reset of one cycle from a register rises at the edge that
  // applies it, where the disable no longer sees it, so the antecedent takes rst_n as sampled.
  a_output_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));

  a_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {s_ready, m_valid, level}
  ));

  c_full :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) 32'(level) == DEPTH && pop);

endmodule
