module gd_recip_seq_sva #(
    parameter int LATENCY = 26
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s_valid,
    input logic        s_ready,
    input logic [47:0] s_value,
    input logic        m_valid
);

  wire accept = s_valid && s_ready;

  a_reset_closed :
  assert property (@(posedge clk) !rst_n |=> !s_ready && !m_valid);

  a_nonzero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) accept |-> s_value != 48'd0);

  a_busy :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && accept |=> !s_ready [* (LATENCY - 1)] ##1 s_ready);

  a_latency :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && accept |-> ##LATENCY m_valid);

  a_pulse :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && m_valid |=> !m_valid);

  a_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown({s_ready, m_valid}));

endmodule
