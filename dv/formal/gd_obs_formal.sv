`include "gd_defs.vh"

module gd_obs_formal #(
    parameter int NUM_CHAINS = 4,
    parameter int BASE       = 0,
    parameter int COUNT      = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_enable,
    input logic [           4:0] s_share,
    input logic [           3:0] s_ovr_limit,
    input logic [          15:0] s_settle,
    input logic [           7:0] s_cdelay,
    input logic [NUM_CHAINS-1:0] s_elig,
    input logic [NUM_CHAINS-1:0] s_flag,
    input logic [NUM_CHAINS-1:0] s_force,
    input logic [NUM_CHAINS-1:0] s_release,
    input logic [NUM_CHAINS-1:0] s_clear_fault,
    input logic                  s_dl_gate,
    input logic [          31:0] s_obs_data,
    input logic                  s_cap_live,
    input logic                  s_cap_commit,
    input logic                  s_cap_roles_change,
    input logic                  s_cap_free,
    input logic                  s_cap_done
);

  localparam int SPAN_W = `GD_CAP_ADDR_W + 1;
  localparam logic [SPAN_W-1:0] SPAN_LAST = `GD_CAP_LEN - 1;

  logic [           5:0] m_obs_sel;
  logic                  m_obs_en;
  logic                  m_cap_start;
  logic [           5:0] m_cap_chain;
  logic                  m_cap_abort;
  logic [NUM_CHAINS-1:0] m_in_flight;
  logic [NUM_CHAINS-1:0] m_faulted;
  logic                  m_pick;
  logic                  m_abort;
  logic                  m_ovr_fault;
  logic                  m_renew;
  logic                  m_renew_ovr;
  logic [           5:0] m_event_chain;

  gd_obs #(
      .NUM_CHAINS(NUM_CHAINS),
      .BASE      (BASE),
      .COUNT     (COUNT)
  ) u_obs (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_enable          (s_enable),
      .s_share           (s_share),
      .s_ovr_limit       (s_ovr_limit),
      .s_settle          (s_settle),
      .s_cdelay          (s_cdelay),
      .s_elig            (s_elig),
      .s_flag            (s_flag),
      .s_force           (s_force),
      .s_release         (s_release),
      .s_clear_fault     (s_clear_fault),
      .s_dl_gate         (s_dl_gate),
      .s_obs_data        (s_obs_data),
      .s_cap_live        (s_cap_live),
      .s_cap_commit      (s_cap_commit),
      .s_cap_roles_change(s_cap_roles_change),
      .m_obs_sel         (m_obs_sel),
      .m_obs_en          (m_obs_en),
      .m_cap_start       (m_cap_start),
      .m_cap_chain       (m_cap_chain),
      .m_cap_abort       (m_cap_abort),
      .s_cap_free        (s_cap_free),
      .s_cap_done        (s_cap_done),
      .m_in_flight       (m_in_flight),
      .m_faulted         (m_faulted),
      .m_pick            (m_pick),
      .m_abort           (m_abort),
      .m_ovr_fault       (m_ovr_fault),
      .m_renew           (m_renew),
      .m_renew_ovr       (m_renew_ovr),
      .m_event_chain     (m_event_chain)
  );

  // reset in the first cycle
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  reset_first :
  assume property (@(posedge clk) !init || !rst_n);

  // previous cycle
  logic        rst_n_last = 1'b0;
  logic        en_last;
  logic [ 5:0] sel_last;
  logic        pick_last;
  logic [15:0] settle_last;

  always_ff @(posedge clk) begin
    rst_n_last  <= rst_n;
    en_last     <= m_obs_en;
    sel_last    <= m_obs_sel;
    pick_last   <= m_pick;
    settle_last <= s_settle;
  end

  wire         stepped = rst_n && rst_n_last;
  wire         rising = m_obs_en && !en_last;

  // settle time left, loaded at the rise with the value the switch saw before it
  logic [15:0] settle_left_reg;
  logic        armed_reg;

  wire  [15:0] settle_left = rising ? settle_last : settle_left_reg;
  wire         armed = m_obs_en && (rising || armed_reg);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_left_reg <= 16'd0;
      armed_reg       <= 1'b0;
    end else begin
      settle_left_reg <= (settle_left == 16'd0) ? 16'd0 : settle_left - 16'd1;
      armed_reg       <= armed && !m_cap_start;
    end
  end

  // capture span, from the start to the last observation sample at cdelay + 4095, then the wait
  // for done
  logic              span_reg;
  logic [SPAN_W-1:0] span_count_reg;
  logic [       7:0] span_delay_reg;
  logic              tail_reg;
  logic [       5:0] cap_sel_reg;

  wire               in_span = m_cap_start || (span_reg && !m_cap_abort);
  wire  [SPAN_W-1:0] span_count = m_cap_start ? {SPAN_W{1'b0}} : span_count_reg;
  wire  [       7:0] span_delay = m_cap_start ? s_cdelay : span_delay_reg;
  wire               span_end = span_count == {{(SPAN_W - 8) {1'b0}}, span_delay} + SPAN_LAST;
  wire               tail = tail_reg && !m_cap_abort;
  wire               busy = (span_reg || tail_reg) && !m_cap_abort;
  wire               capturing = in_span || tail;
  wire  [       5:0] cap_sel = m_cap_start ? m_obs_sel : cap_sel_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      span_reg       <= 1'b0;
      span_count_reg <= {SPAN_W{1'b0}};
      span_delay_reg <= 8'd0;
      tail_reg       <= 1'b0;
      cap_sel_reg    <= 6'd0;
    end else begin
      span_reg       <= in_span && !span_end;
      span_count_reg <= span_count + 1'b1;
      span_delay_reg <= span_delay;
      tail_reg       <= (in_span && span_end) || (tail && !s_cap_done);
      cap_sel_reg    <= cap_sel;
    end
  end

  // the switch
  select_moves_disabled :
  assert property (@(posedge clk) !stepped || m_obs_sel == sel_last || (!m_obs_en && !en_last));

  enable_after_pick :
  assert property (@(posedge clk) !stepped || !rising || pick_last);

  pick_while_idle :
  assert property (@(posedge clk) !rst_n || !m_pick || (!m_obs_en && !busy));

  // the capture start
  start_settled :
  assert property (@(posedge clk) !rst_n || !m_cap_start || (m_obs_en && settle_left == 16'd0));

  start_gate_open :
  assert property (@(posedge clk) !rst_n || !m_cap_start || (s_dl_gate && s_cap_free));

  start_once :
  assert property (@(posedge clk) !rst_n || !m_cap_start || !busy);

  start_when_ready :
  assert property (@(posedge clk) !rst_n || !armed || settle_left != 16'd0 || !s_dl_gate ||
      !s_cap_free || m_cap_start);

  // the switch never moves during a capture
  window_holds_enable :
  assert property (@(posedge clk) !rst_n || !capturing || m_obs_en);

  window_holds_select :
  assert property (@(posedge clk) !rst_n || !capturing || m_obs_sel == cap_sel);

  abort_closes :
  assert property (@(posedge clk) !rst_n || !m_cap_abort || !m_obs_en);

  // lemmas tie the monitors to the scheduler state, so that induction closes over the long
  // settle and capture counts
  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_SWITCH = 3'd1;
  localparam logic [2:0] STATE_SETTLE = 3'd2;
  localparam logic [2:0] STATE_CAPTURE = 3'd3;
  localparam logic [2:0] STATE_TAIL = 3'd4;

  wire [2:0] state = u_obs.state_reg;

  state_known :
  assert property (@(posedge clk) init || state <= STATE_TAIL);

  state_enable :
  assert property (@(posedge clk) init || m_obs_en == (state >= STATE_SETTLE));

  state_pick :
  assert property (@(posedge clk) init || m_pick == (state == STATE_SWITCH));

  state_abort :
  assert property (@(posedge clk) init || !m_cap_abort || state == STATE_IDLE);

  state_settle :
  assert property (@(posedge clk) init || armed == (state == STATE_SETTLE));

  settle_matches :
  assert property (@(posedge clk) init || state != STATE_SETTLE || settle_left == u_obs.settle_reg);

  state_span :
  assert property (@(posedge clk) init || (span_reg && !m_cap_abort) == (state == STATE_CAPTURE));

  span_matches :
  assert property (@(posedge clk) init || state != STATE_CAPTURE ||
      (span_count_reg == u_obs.count_reg && span_delay_reg == u_obs.cdelay_reg));

  state_tail :
  assert property (@(posedge clk) init || tail == (state == STATE_TAIL));

  select_matches :
  assert property (@(posedge clk) init || state < STATE_CAPTURE || cap_sel_reg == m_obs_sel);

endmodule
