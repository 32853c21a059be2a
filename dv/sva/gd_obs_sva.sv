module gd_obs_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] s_settle,
    input logic        s_dl_gate,
    input logic        s_cap_free,
    input logic        s_cap_done,
    input logic [ 5:0] m_obs_sel,
    input logic        m_obs_en,
    input logic        m_cap_start,
    input logic        m_cap_abort,
    input logic        m_pick
);

  // cycles since the enable rose, and the settle time loaded for that rise
  logic        en_prev;
  logic [15:0] settle_prev;
  logic [31:0] since_rise_reg;
  logic [15:0] settle_at_rise_reg;
  logic        running;

  wire         rising = m_obs_en && !en_prev;
  wire  [31:0] since_rise = rising ? 32'd0 : since_rise_reg;
  wire  [15:0] settle_due = rising ? settle_prev : settle_at_rise_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      en_prev <= 1'b0;
      since_rise_reg <= '0;
      settle_at_rise_reg <= '0;
      running <= 1'b0;
    end else begin
      en_prev <= m_obs_en;
      since_rise_reg <= (since_rise == '1) ? since_rise : since_rise + 32'd1;
      settle_at_rise_reg <= settle_due;
      if (m_cap_start) begin
        running <= 1'b1;
      end else if (s_cap_done || m_cap_abort) begin
        running <= 1'b0;
      end
    end
    settle_prev <= s_settle;
  end

  // the switch
  select_moves_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      m_obs_sel
  ) |-> !m_obs_en && !$past(
      m_obs_en
  ));

  enable_after_pick :
  assert property (@(posedge clk) disable iff (!rst_n) rising |-> $past(m_pick));

  pick_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n) m_pick |-> !m_obs_en && !running);

  // the capture start
  start_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cap_start |-> m_obs_en && since_rise >= {16'd0, settle_due});

  start_gate_open :
  assert property (@(posedge clk) disable iff (!rst_n) m_cap_start |-> s_dl_gate && s_cap_free);

  start_once :
  assert property (@(posedge clk) disable iff (!rst_n) m_cap_start |-> !running);

  // the switch never moves during a capture
  capture_holds_select :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> $stable(m_obs_sel));

  capture_holds_enable :
  assert property (@(posedge clk) disable iff (!rst_n) running && !m_cap_abort |-> m_obs_en);

  abort_while_running :
  assert property (@(posedge clk) disable iff (!rst_n) m_cap_abort |-> running && !m_obs_en);

  // reset
  reset_closed :
  assert property (@(posedge clk) !rst_n |=> !m_obs_en && !m_cap_abort && !m_pick);

endmodule

bind gd_obs gd_obs_sva u_gd_obs_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_settle   (s_settle),
    .s_dl_gate  (s_dl_gate),
    .s_cap_free (s_cap_free),
    .s_cap_done (s_cap_done),
    .m_obs_sel  (m_obs_sel),
    .m_obs_en   (m_obs_en),
    .m_cap_start(m_cap_start),
    .m_cap_abort(m_cap_abort),
    .m_pick     (m_pick)
);
