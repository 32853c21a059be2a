// Every property that looks ahead also requires the unit out of reset in its first cycle,
// because a one-cycle reset is over before the look-ahead cycle and the disable never sees it.
module gd_align_metric_sva #(
    parameter int LATENCY_MAX = 140
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s_start,
    input logic        m_done,
    input logic [15:0] m_code,
    input logic [ 3:0] state_reg
);

  localparam logic [3:0] STATE_IDLE = 4'd0;

  logic busy;
  int   cycles;

  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      busy   <= 1'b0;
      cycles <= 0;
    end else if (s_start && state_reg == STATE_IDLE) begin
      busy   <= 1'b1;
      cycles <= 0;
    end else if (m_done) begin
      busy <= 1'b0;
    end else if (busy) begin
      cycles <= cycles + 1;
    end
  end

  a_start_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) s_start |-> state_reg == STATE_IDLE);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && m_done |=> !m_done);

  a_done_requested :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) m_done |-> busy);

  a_latency :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) busy |-> cycles <= LATENCY_MAX);

  a_code_steady :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && $past(
      rst_n
  ) && !busy && !$past(
      m_done
  ) && !(s_start && state_reg == STATE_IDLE) |=> $stable(
      m_code
  ));

  a_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown({m_done, m_code}));

endmodule

bind gd_align_metric gd_align_metric_sva u_gd_align_metric_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .s_start  (s_start),
    .m_done   (m_done),
    .m_code   (m_code),
    .state_reg(state_reg)
);

module gd_align_track_sva #(
    parameter int NUM_CHAINS = 64
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_cmd_valid,
    input logic [           5:0] s_cmd_chain,
    input logic                  s_cmd_init,
    input logic [NUM_CHAINS-1:0] s_active_valid,
    input logic                  s_valid,
    input logic                  m_valid,
    input logic [NUM_CHAINS-1:0] known_reg
);

  a_latency :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && s_valid |-> ##4 m_valid);

  a_init_restarts :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n && s_cmd_valid && s_cmd_init && s_cmd_chain < NUM_CHAINS |=> !known_reg[$past(
      s_cmd_chain
  )]);

  a_invalid_unknown :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (known_reg & ~$past(
      s_active_valid
  )) == '0 || !$past(
      rst_n
  ));

  a_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown({m_valid, known_reg}));

endmodule

bind gd_align_track gd_align_track_sva #(
    .NUM_CHAINS(NUM_CHAINS)
) u_gd_align_track_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_cmd_valid   (s_cmd_valid),
    .s_cmd_chain   (s_cmd_chain),
    .s_cmd_init    (s_cmd_init),
    .s_active_valid(s_active_valid),
    .s_valid       (s_valid),
    .m_valid       (m_valid),
    .known_reg     (known_reg)
);
