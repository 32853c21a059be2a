`include "gd_defs.vh"

module gd_obs_sva #(
    parameter int NUM_CHAINS = 64,
    parameter int BASE       = 0,
    parameter int COUNT      = 64
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_enable,
    input logic [           4:0] s_share,
    input logic [          15:0] s_settle,
    input logic [           7:0] s_cdelay,
    input logic [NUM_CHAINS-1:0] s_elig,
    input logic [NUM_CHAINS-1:0] s_flag,
    input logic [NUM_CHAINS-1:0] s_recheck,
    input logic [NUM_CHAINS-1:0] s_force,
    input logic [NUM_CHAINS-1:0] s_release,
    input logic [NUM_CHAINS-1:0] s_cancel,
    input logic [     COUNT-1:0] flag_hold,
    input logic [     COUNT-1:0] recheck_hold,
    input logic [     COUNT-1:0] force_hold,
    input logic                  s_dl_gate,
    input logic                  s_cap_free,
    input logic                  s_cap_done,
    input logic [           5:0] m_obs_sel,
    input logic                  m_obs_en,
    input logic                  m_cap_start,
    input logic                  m_cap_abort,
    input logic [NUM_CHAINS-1:0] m_in_flight,
    input logic [NUM_CHAINS-1:0] m_faulted,
    input logic                  m_pick,
    input logic                  m_abort,
    input logic                  m_renew,
    input logic                  m_renew_ovr,
    input logic [           5:0] m_event_chain
);

  // switch and capture monitor
  logic [15:0] settle_last;
  logic        rising;
  logic [15:0] settle_left;
  logic        armed;
  logic        capturing;
  logic [ 5:0] cap_sel;

  gd_obs_monitor u_monitor (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_settle      (s_settle),
      .s_cdelay      (s_cdelay),
      .s_cap_done    (s_cap_done),
      .m_obs_sel     (m_obs_sel),
      .m_obs_en      (m_obs_en),
      .m_cap_start   (m_cap_start),
      .m_cap_abort   (m_cap_abort),
      .en_last       (),
      .settle_last   (settle_last),
      .rising        (rising),
      .settle_left   (settle_left),
      .armed         (armed),
      .span_reg      (),
      .span_count_reg(),
      .span_delay_reg(),
      .tail          (),
      .busy          (),
      .capturing     (capturing),
      .cap_sel       (cap_sel),
      .cap_sel_reg   ()
  );

  // cycles since the enable rose, and the settle time loaded for that rise
  logic [31:0] since_rise_reg;
  logic [15:0] settle_at_rise_reg;
  logic        running;

  wire  [31:0] since_rise = rising ? 32'd0 : since_rise_reg;
  wire  [15:0] settle_due = rising ? settle_last : settle_at_rise_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_rise_reg <= '0;
      settle_at_rise_reg <= '0;
      running <= 1'b0;
    end else begin
      since_rise_reg <= (since_rise == '1) ? since_rise : since_rise + 32'd1;
      settle_at_rise_reg <= settle_due;
      if (m_cap_start) begin
        running <= 1'b1;
      end else if (s_cap_done || m_cap_abort) begin
        running <= 1'b0;
      end
    end
  end

  // the switch
  select_moves_disabled :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) && $changed(
      m_obs_sel
  ) |-> !m_obs_en && !$past(
      m_obs_en
  ));

  enable_after_pick :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) && rising |-> $past(
      m_pick
  ));

  pick_while_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) m_pick |-> !m_obs_en && !running);

  // the capture start
  start_settled :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_cap_start |-> m_obs_en && since_rise >= {16'd0, settle_due});

  start_gate_open :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) m_cap_start |-> s_dl_gate && s_cap_free);

  start_once :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) m_cap_start |-> !running);

  // the switch never moves during a capture
  capture_holds_select :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) && running |-> $stable(
      m_obs_sel
  ));

  capture_holds_enable :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) running && !m_cap_abort |-> m_obs_en);

  abort_while_running :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) m_cap_abort |-> running && !m_obs_en);

  // reset
  reset_closed :
  assert property (@(posedge clk) !rst_n |=> !m_obs_en && !m_cap_abort && !m_pick);

  start_when_ready :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      armed && settle_left == '0 && s_dl_gate && s_cap_free |-> m_cap_start);

  window_holds_enable :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) capturing |-> m_obs_en);

  window_holds_select :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) capturing |-> m_obs_sel == cap_sel);

  // consecutive aborts of each chain since its last renewal or completed capture. The third
  // abort in a row renews, and only a renewal marks an overrange.
  localparam int RETRY = `GD_OBS_RETRY;
  localparam int RETRY_W = $clog2(RETRY + 2);

  logic [COUNT*RETRY_W-1:0] retries_reg;
  logic [5:0] running_chain;

  wire event_local = int'(m_event_chain) >= BASE && int'(m_event_chain) < BASE + COUNT;
  wire [RETRY_W-1:0] event_retries = event_local ?
      retries_reg[(int'(m_event_chain) - BASE)*RETRY_W+:RETRY_W] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retries_reg   <= '0;
      running_chain <= '0;
    end else begin
      if (m_cap_start) running_chain <= m_obs_sel;
      for (int chain = 0; chain < COUNT; chain++) begin
        if (m_abort && m_event_chain == 6'(BASE + chain)) begin
          retries_reg[chain*RETRY_W+:RETRY_W] <= m_renew ? '0 :
              retries_reg[chain*RETRY_W+:RETRY_W] + 1'b1;
        end else if (running && s_cap_done && !m_cap_abort && running_chain == 6'(BASE + chain)) begin
          retries_reg[chain*RETRY_W+:RETRY_W] <= '0;
        end
      end
    end
  end

  renew_at_retry_limit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_abort |-> m_renew == (event_retries == RETRY_W'(RETRY)));

  renew_with_abort :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) m_renew |-> m_abort);

  renew_ovr_with_renew :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) m_renew_ovr |-> m_renew);

  // revisit bound, judged while a chain stays eligible. The picks of other chains that are not
  // verdict rechecks stay below P = (1 + T) N + ceil(N / SHARE), N being the chains eligible at
  // some time of the wait and SHARE its smallest setting. The downlink gate needs no qualification, because a closed gate
  // only delays picks and a gate fall is an abort like any other.
  localparam int PICK_W = $clog2((RETRY + 2) * COUNT + 1) + 1;
  localparam int NUMBER_W = $clog2(COUNT + 1);
  localparam int CEIL_W = NUMBER_W + 6;

  wire [COUNT-1:0] eligible = s_elig[BASE+:COUNT] & {COUNT{s_enable}} &
      ~m_in_flight[BASE+:COUNT] & ~m_faulted[BASE+:COUNT];
  wire [4:0] share_limit = (s_share == 5'd0) ? 5'd1 : s_share;

  logic [COUNT-1:0] waiting_reg;
  logic [COUNT*COUNT-1:0] seen_reg;
  logic [COUNT*PICK_W-1:0] picks_reg;
  logic [COUNT*5-1:0] share_min_reg;

  logic [COUNT*COUNT-1:0] seen;
  logic [COUNT*PICK_W-1:0] picks;
  logic [COUNT*5-1:0] share_min;
  logic [COUNT-1:0] within_bound;

  always_comb begin
    for (int chain = 0; chain < COUNT; chain++) begin
      logic                waiting;
      logic [  PICK_W-1:0] so_far;
      logic [         4:0] share_least;
      logic [NUMBER_W-1:0] number;
      logic [  PICK_W-1:0] bound;

      waiting = waiting_reg[chain];
      seen[chain*COUNT+:COUNT] = (waiting ? seen_reg[chain*COUNT+:COUNT] : '0) | eligible;

      so_far = waiting ? picks_reg[chain*PICK_W+:PICK_W] : '0;
      if (waiting && m_pick && !pick_recheck && m_event_chain != 6'(BASE + chain) && so_far != '1)
      begin
        so_far = so_far + 1'b1;
      end
      picks[chain*PICK_W+:PICK_W] = so_far;

      share_least = share_min_reg[chain*5+:5];
      if (!waiting || share_limit < share_least) share_least = share_limit;
      share_min[chain*5+:5] = share_least;

      number = NUMBER_W'($countones(seen[chain*COUNT+:COUNT]));
      bound = PICK_W'(RETRY + 1) * PICK_W'(number) - 1'b1 +
          PICK_W'((CEIL_W'(number) + CEIL_W'(share_least) - 1'b1) / CEIL_W'(share_least));
      within_bound[chain] = !eligible[chain] || so_far <= bound;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_reg <= '0;
      seen_reg <= '0;
      picks_reg <= '0;
      share_min_reg <= '0;
    end else begin
      waiting_reg <= eligible;
      seen_reg <= seen;
      picks_reg <= picks;
      share_min_reg <= share_min;
    end
  end

  revisit_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) &within_bound)
  else $error("revisit bound passed for chains %b", ~within_bound);

  // Requests as the ports show them. A pick, an abort or an overrange fault is seen one cycle
  // after the decision, so the previous cycle's requests are corrected by them. An aborted pick
  // gives back the requests it ended, unless a cancel came while it ran or the abort faulted it.
  logic [COUNT-1:0] flag_seen_reg;
  logic [COUNT-1:0] recheck_seen_reg;
  logic [COUNT-1:0] force_seen_reg;
  logic [COUNT-1:0] captured_seen_reg;
  logic [COUNT-1:0] faulted_last_reg;
  logic taken_flag_reg;
  logic taken_recheck_reg;
  logic taken_force_reg;
  logic class_recheck_reg;
  logic [COUNT-1:0] dropped;
  logic [COUNT-1:0] picked;
  logic [COUNT-1:0] flag_back;
  logic [COUNT-1:0] force_back;
  logic [COUNT-1:0] flag_view;
  logic [COUNT-1:0] recheck_view;
  logic [COUNT-1:0] force_view;
  logic [COUNT-1:0] captured_view;
  logic [COUNT-1:0] recheck_in;
  logic [COUNT-1:0] done_now;

  wire [COUNT-1:0] faulted_now = m_faulted[BASE+:COUNT];
  wire [COUNT-1:0] cancel_now = s_cancel[BASE+:COUNT];
  wire [COUNT-1:0] fault_rise = faulted_now & ~faulted_last_reg;
  wire event_cancel = event_local && cancel_now[int'(m_event_chain)-BASE];

  // A verdict recheck goes without credit only once per completed capture of a pick of another
  // class while the chain is in flight, and an aborted one comes back as a flag.
  wire release_local = s_release[BASE+:COUNT];
  wire pick_recheck = m_pick && event_local && recheck_seen_reg[int'(m_event_chain)-BASE];

  always_comb begin
    dropped = fault_rise;
    picked = '0;
    flag_back = '0;
    force_back = '0;
    done_now = '0;
    if (m_pick && event_local) begin
      dropped[int'(m_event_chain)-BASE] = 1'b1;
      picked[int'(m_event_chain)-BASE]  = 1'b1;
    end
    if (m_abort && event_local && !fault_rise[int'(m_event_chain)-BASE]) begin
      flag_back[int'(m_event_chain)-BASE]  = taken_flag_reg || taken_recheck_reg;
      force_back[int'(m_event_chain)-BASE] = taken_force_reg;
    end
    if (running && s_cap_done && !m_cap_abort && int'(running_chain) >= BASE &&
        int'(running_chain) < BASE + COUNT) begin
      done_now[int'(running_chain)-BASE] = !class_recheck_reg && m_in_flight[running_chain];
    end
    flag_view     = (flag_seen_reg & ~dropped) | flag_back;
    recheck_view  = recheck_seen_reg & ~dropped;
    force_view    = (force_seen_reg & ~dropped) | force_back;
    captured_view = captured_seen_reg & ~picked;
    recheck_in    = s_recheck[BASE+:COUNT] & captured_view;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flag_seen_reg     <= '0;
      recheck_seen_reg  <= '0;
      force_seen_reg    <= '0;
      captured_seen_reg <= '0;
      faulted_last_reg  <= '0;
      taken_flag_reg    <= 1'b0;
      taken_recheck_reg <= 1'b0;
      taken_force_reg   <= 1'b0;
      class_recheck_reg <= 1'b0;
    end else begin
      flag_seen_reg <= (flag_view | s_flag[BASE+:COUNT] | (s_recheck[BASE+:COUNT] & ~captured_view)) &
          ~cancel_now;
      recheck_seen_reg <= (recheck_view | recheck_in) & ~cancel_now;
      force_seen_reg <= (force_view | s_force[BASE+:COUNT]) & ~cancel_now;
      captured_seen_reg <= (captured_view & ~release_local & ~recheck_in) |
          (done_now & ~release_local);
      faulted_last_reg <= faulted_now;
      if (m_pick && event_local) begin
        taken_flag_reg    <= flag_seen_reg[int'(m_event_chain)-BASE] && !event_cancel;
        taken_recheck_reg <= recheck_seen_reg[int'(m_event_chain)-BASE] && !event_cancel;
        taken_force_reg   <= force_seen_reg[int'(m_event_chain)-BASE] && !event_cancel;
        class_recheck_reg <= recheck_seen_reg[int'(m_event_chain)-BASE];
      end else if (event_cancel) begin
        taken_flag_reg    <= 1'b0;
        taken_recheck_reg <= 1'b0;
        taken_force_reg   <= 1'b0;
      end
    end
  end

  // a held request is kept until the chain is picked, faulted or the request is cancelled
  request_kept :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) |-> flag_view == flag_hold && recheck_view == recheck_hold && force_view == force_hold)
  else
    $error(
        "held requests flag %b recheck %b force %b, ports show flag %b recheck %b force %b",
        flag_hold,
        recheck_hold,
        force_hold,
        flag_view,
        recheck_view,
        force_view
    );

  // each verdict recheck pick follows a completed pick of the same chain in another class
  logic [COUNT-1:0] earned_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      earned_reg <= '0;
    end else begin
      earned_reg <= (earned_reg & ~(pick_recheck ? picked : '0)) | done_now;
    end
  end

  recheck_earned :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pick_recheck |-> (earned_reg & picked) != '0);

  // a held verdict recheck is picked within P_r = 2 picks, its own included, while no lower
  // chain of the input holds one
  logic [COUNT-1:0] verdict_waiting_reg;
  logic [COUNT-1:0] verdict_picked_reg;
  logic [COUNT-1:0] verdict_waits;
  logic [COUNT-1:0] verdict_picked;
  logic [COUNT-1:0] verdict_over;

  always_comb begin
    logic lower;
    lower = 1'b0;
    for (int chain = 0; chain < COUNT; chain++) begin
      logic other;
      verdict_waits[chain] = eligible[chain] && recheck_view[chain] && !lower;
      lower = lower || recheck_view[chain];
      other = m_pick && m_event_chain != 6'(BASE + chain);
      verdict_picked[chain] = verdict_waiting_reg[chain] && (verdict_picked_reg[chain] || other);
      verdict_over[chain] = verdict_waits[chain] && verdict_waiting_reg[chain] &&
          verdict_picked_reg[chain] && other;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict_waiting_reg <= '0;
      verdict_picked_reg  <= '0;
    end else begin
      verdict_waiting_reg <= verdict_waits;
      verdict_picked_reg  <= verdict_picked;
    end
  end

  recheck_within_two :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) verdict_over == '0)
  else $error("verdict recheck passed over twice, chains %b", verdict_over);

endmodule

bind gd_obs gd_obs_sva #(
    .NUM_CHAINS(NUM_CHAINS),
    .BASE      (BASE),
    .COUNT     (COUNT)
) u_gd_obs_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_enable     (s_enable),
    .s_share      (s_share),
    .s_settle     (s_settle),
    .s_cdelay     (s_cdelay),
    .s_elig       (s_elig),
    .s_flag       (s_flag),
    .s_recheck    (s_recheck),
    .s_force      (s_force),
    .s_release    (s_release),
    .s_cancel     (s_cancel),
    .flag_hold    (flag_hold_reg),
    .recheck_hold (recheck_hold_reg),
    .force_hold   (force_hold_reg),
    .s_dl_gate    (s_dl_gate),
    .s_cap_free   (s_cap_free),
    .s_cap_done   (s_cap_done),
    .m_obs_sel    (m_obs_sel),
    .m_obs_en     (m_obs_en),
    .m_cap_start  (m_cap_start),
    .m_cap_abort  (m_cap_abort),
    .m_in_flight  (m_in_flight),
    .m_faulted    (m_faulted),
    .m_pick       (m_pick),
    .m_abort      (m_abort),
    .m_renew      (m_renew),
    .m_renew_ovr  (m_renew_ovr),
    .m_event_chain(m_event_chain)
);
