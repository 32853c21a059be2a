`include "gd_defs.vh"

module gd_obs_formal #(
    parameter int NUM_CHAINS = 4,
    parameter int BASE       = 0,
    parameter int COUNT      = 4,
    parameter int SHARE      = 1,
    parameter int REVISIT    = 0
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
    input logic [NUM_CHAINS-1:0] s_recheck,
    input logic [NUM_CHAINS-1:0] s_force,
    input logic [NUM_CHAINS-1:0] s_release,
    input logic [NUM_CHAINS-1:0] s_clear_fault,
    input logic [NUM_CHAINS-1:0] s_cancel,
    input logic                  s_dl_gate,
    input logic [          31:0] s_obs_data,
    input logic                  s_cap_live,
    input logic                  s_cap_commit,
    input logic                  s_cap_roles_change,
    input logic                  s_cap_free,
    input logic                  s_cap_done,
    input logic [           5:0] s_watch
);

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
      .s_recheck         (s_recheck),
      .s_force           (s_force),
      .s_release         (s_release),
      .s_clear_fault     (s_clear_fault),
      .s_cancel          (s_cancel),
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

  // scheduler state, for the lemmas
  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_SWITCH = 3'd1;
  localparam logic [2:0] STATE_SETTLE = 3'd2;
  localparam logic [2:0] STATE_CAPTURE = 3'd3;
  localparam logic [2:0] STATE_TAIL = 3'd4;

  wire [2:0] state = u_obs.state_reg;

  // held requests against the requests the ports show, with the pick, abort and overrange fault
  // that change them seen a cycle after the decision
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

  wire event_local = int'(m_event_chain) >= BASE && int'(m_event_chain) < BASE + COUNT;
  wire [COUNT-1:0] cancel_now = s_cancel[BASE+:COUNT];
  wire [COUNT-1:0] release_now = s_release[BASE+:COUNT];
  wire [COUNT-1:0] fault_rise = m_faulted[BASE+:COUNT] & ~faulted_last_reg;
  wire event_cancel = event_local && cancel_now[int'(m_event_chain)-BASE];

  // a pick of class 1, the verdict recheck, as the ports and the request model show it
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
    if (u_obs.state_reg == 3'd4 && s_cap_done) begin
      done_now[u_obs.sel_reg] = !class_recheck_reg && m_in_flight[BASE+int'(u_obs.sel_reg)];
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
      captured_seen_reg <= (captured_view & ~release_now & ~recheck_in) | (done_now & ~release_now);
      faulted_last_reg <= m_faulted[BASE+:COUNT];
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

  // each verdict recheck pick follows a completed pick of the same chain in another class
  logic [COUNT-1:0] earned_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      earned_reg <= '0;
    end else begin
      earned_reg <= (earned_reg & ~(pick_recheck ? picked : '0)) | done_now;
    end
  end

  // the chain on the switch is not faulted, so a fault on it always shows as a rise
  busy_not_faulted :
  assert property (@(posedge clk) init || state == STATE_IDLE || !u_obs.faulted_reg[u_obs.sel_reg]);

  // the abort and pick events name the chain on the switch, and the requests its pick ended
  // match from the cycle after the pick shows
  event_names_sel :
  assert property (@(posedge clk) init || (m_event_chain == 6'(BASE + int'(u_obs.sel_reg)) &&
      m_obs_sel == m_event_chain));

  taken_matches :
  assert property (@(posedge clk) init || !rst_n || m_pick ||
      (taken_flag_reg == u_obs.taken_flag_reg && taken_recheck_reg == u_obs.taken_recheck_reg &&
       taken_force_reg == u_obs.taken_force_reg));

  request_kept :
  assert property (@(posedge clk) init || !rst_n ||
      (flag_view == u_obs.flag_hold_reg && recheck_view == u_obs.recheck_hold_reg &&
       force_view == u_obs.force_hold_reg));

  recheck_earned :
  assert property (@(posedge clk) init || !rst_n || !pick_recheck || (earned_reg & picked) != '0);

  // lemmas of the request model: the capture completions it sees and the class of the pick
  captured_kept :
  assert property (@(posedge clk) init || !rst_n || m_pick || captured_view == u_obs.captured_reg);

  class_matches :
  assert property (@(posedge clk) init || !rst_n || m_pick ||
      class_recheck_reg == u_obs.recheck_pick_reg);

  pick_class_matches :
  assert property (@(posedge clk) init || !rst_n || !m_pick || !event_local ||
      pick_recheck == u_obs.recheck_pick_reg);

  captured_in_flight :
  assert property (@(posedge clk) init || !rst_n || (u_obs.captured_reg & ~u_obs.in_flight_reg) == '0);

  captured_not_on_switch :
  assert property (@(posedge clk) init || !rst_n || u_obs.state_reg == 3'd0 ||
      !u_obs.captured_reg[u_obs.sel_reg]);

  earned_covers :
  assert property (@(posedge clk) init || !rst_n || (u_obs.captured_reg & ~earned_reg) == '0);

  recheck_held_earned :
  assert property (@(posedge clk) init || !rst_n || (u_obs.recheck_hold_reg & ~earned_reg) == '0);

  // the switch proof, or the revisit bound for one watched chain
  if (REVISIT == 0) begin : g_switch
    // previous cycle
    logic       rst_n_last = 1'b0;
    logic [5:0] sel_last;
    logic       pick_last;

    always_ff @(posedge clk) begin
      rst_n_last <= rst_n;
      sel_last   <= m_obs_sel;
      pick_last  <= m_pick;
    end

    // switch and capture monitor
    logic                    en_last;
    logic                    rising;
    logic [            15:0] settle_left;
    logic                    armed;
    logic                    span_reg;
    logic [`GD_CAP_ADDR_W:0] span_count_reg;
    logic [             7:0] span_delay_reg;
    logic                    tail;
    logic                    busy;
    logic                    capturing;
    logic [             5:0] cap_sel;
    logic [             5:0] cap_sel_reg;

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
        .en_last       (en_last),
        .settle_last   (),
        .rising        (rising),
        .settle_left   (settle_left),
        .armed         (armed),
        .span_reg      (span_reg),
        .span_count_reg(span_count_reg),
        .span_delay_reg(span_delay_reg),
        .tail          (tail),
        .busy          (busy),
        .capturing     (capturing),
        .cap_sel       (cap_sel),
        .cap_sel_reg   (cap_sel_reg)
    );

    wire stepped = rst_n && rst_n_last;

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
  end else if (REVISIT == 1) begin : g_revisit
    localparam int RETRY = `GD_OBS_RETRY;
    localparam int PICK_W = $clog2((RETRY + 2) * COUNT + 1);
    localparam logic [PICK_W-1:0] PICK_LAST = '1;
    localparam int NUMBER_W = $clog2(COUNT + 1);
    localparam int CEIL_W = NUMBER_W + 6;

    // the bound is stated for one share setting
    share_fixed :
    assume property (@(posedge clk) s_share == SHARE[4:0]);

    // eligible chains as the ports show them
    wire [COUNT-1:0] eligible = s_elig[BASE+:COUNT] & {COUNT{s_enable}} &
        ~m_in_flight[BASE+:COUNT] & ~m_faulted[BASE+:COUNT];
    localparam int SHARE_LIMIT = (SHARE == 0) ? 1 : SHARE;

    // one watched chain, any of the served ones and the same for the whole run
    logic [5:0] watch_reg;

    always_ff @(posedge clk) watch_reg <= s_watch;

    watch_served :
    assume property (@(posedge clk) int'(s_watch) < COUNT);

    watch_fixed :
    assume property (@(posedge clk) init || s_watch == watch_reg);

    // the watched chain's wait, from the cycle it becomes eligible to its pick. A pick shows one
    // cycle after its decision, so it counts against a chain that was eligible in the cycle before.
    logic waiting_reg;
    logic [COUNT-1:0] seen_reg;
    logic [PICK_W-1:0] picks_reg;

    wire watched = eligible[s_watch];
    wire [COUNT-1:0] seen = (waiting_reg ? seen_reg : '0) | eligible;
    wire other_pick = waiting_reg && m_pick && !pick_recheck &&
        m_event_chain != 6'(BASE + int'(s_watch));
    wire  [PICK_W-1:0] picks = (waiting_reg ? picks_reg : '0) +
        PICK_W'(other_pick && picks_reg != PICK_LAST);

    // picks of other chains stay below P = (1 + T) N + ceil(N / SHARE)
    wire [NUMBER_W-1:0] number = NUMBER_W'($countones(seen));
    wire  [  PICK_W-1:0] shared = PICK_W'((CEIL_W'(number) + CEIL_W'(SHARE_LIMIT - 1)) /
        CEIL_W'(SHARE_LIMIT));
    wire [PICK_W-1:0] bound = PICK_W'(RETRY + 1) * PICK_W'(number) + shared - 1'b1;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        waiting_reg <= 1'b0;
        seen_reg    <= '0;
        picks_reg   <= '0;
      end else begin
        waiting_reg <= watched;
        seen_reg    <= seen;
        picks_reg   <= picks;
      end
    end

    revisit_bound :
    assert property (@(posedge clk) !rst_n || !watched || picks <= bound);

    // lemmas, so that induction closes. Every pick of the wait is of an older chain, a flagged or
    // forced pick of a younger chain, or one oldest pick decided in the first cycle of the wait.
    localparam int LOCAL_W = (COUNT > 2) ? $clog2(COUNT) : 1;
    localparam int RETRY_W = $clog2(RETRY + 1);

    wire [LOCAL_W-1:0] sel = u_obs.sel_reg;
    wire renewing = u_obs.age_renew_reg;
    wire [COUNT*LOCAL_W-1:0] ranks = u_obs.rank_reg;
    wire [COUNT*RETRY_W-1:0] retries = u_obs.retry_reg;

    logic ranks_distinct;
    logic retries_in_range;

    always_comb begin
      ranks_distinct   = 1'b1;
      retries_in_range = 1'b1;
      for (int first = 0; first < COUNT; first++) begin
        if (retries[first*RETRY_W+:RETRY_W] > RETRY_W'(RETRY)) retries_in_range = 1'b0;
        for (int second = first + 1; second < COUNT; second++) begin
          if (ranks[first*LOCAL_W+:LOCAL_W] == ranks[second*LOCAL_W+:LOCAL_W])
            ranks_distinct = 1'b0;
        end
      end
    end

    ranks_permutation :
    assert property (@(posedge clk) init || ranks_distinct);

    retry_limit :
    assert property (@(posedge clk) init || retries_in_range);

    renew_while_idle :
    assert property (@(posedge clk) init || !renewing || (state == STATE_IDLE && u_obs.fresh_reg != '0));

    pick_switches :
    assert property (@(posedge clk) init || !m_pick || (state == STATE_SWITCH &&
        m_event_chain == 6'(BASE + int'(sel))));

    // picks of the wait by kind: an older chain, a flagged or forced pick of a younger chain, and
    // an oldest pick of a younger chain decided on candidates that did not yet hold the watched one
    logic               waiting_early_reg;
    logic [COUNT*2-1:0] older_reg;
    logic [        2:0] priority_count_reg;
    logic [        2:0] priority_younger_reg;
    logic [        1:0] stale_reg;
    logic [  COUNT-1:0] credit_reg;

    logic [COUNT*2-1:0] older;
    logic [        2:0] priority_count;
    logic [        2:0] priority_younger;
    logic [        1:0] stale;
    logic [  COUNT-1:0] credit;
    logic [ PICK_W-1:0] kinds;
    logic [        3:0] credits;

    wire  [LOCAL_W-1:0] watch_rank = ranks[int'(s_watch)*LOCAL_W+:LOCAL_W];
    wire  [LOCAL_W-1:0] sel_rank = ranks[int'(sel)*LOCAL_W+:LOCAL_W];
    wire  [RETRY_W-1:0] sel_retry = retries[int'(sel)*RETRY_W+:RETRY_W];
    wire                sel_older = sel_rank < watch_rank;
    wire                earns = !u_obs.priority_reg && !u_obs.recheck_pick_reg && sel_retry == '0;

    always_comb begin
      older = waiting_reg ? older_reg : '0;
      priority_count = waiting_reg ? priority_count_reg : '0;
      priority_younger = waiting_reg ? priority_younger_reg : '0;
      stale = waiting_reg ? stale_reg : '0;
      credit = waiting_reg ? credit_reg : '0;
      if (other_pick) begin
        if (sel_older) older[int'(sel)*2+:2] = older[int'(sel)*2+:2] + 1'b1;
        if (u_obs.priority_reg) priority_count = priority_count + 1'b1;
        if (u_obs.priority_reg && !sel_older) priority_younger = priority_younger + 1'b1;
        if (!u_obs.priority_reg && !sel_older) stale = stale + 1'b1;
        if (earns) credit[int'(sel)] = 1'b1;
      end
      kinds   = PICK_W'(priority_younger) + PICK_W'(stale);
      credits = '0;
      for (int chain = 0; chain < COUNT; chain++) begin
        kinds   = kinds + PICK_W'(older[chain*2+:2]);
        credits = credits + 4'(credit[chain]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        waiting_early_reg    <= 1'b0;
        older_reg            <= '0;
        priority_count_reg   <= '0;
        priority_younger_reg <= '0;
        stale_reg            <= '0;
        credit_reg           <= '0;
      end else begin
        waiting_early_reg    <= waiting_reg && watched;
        older_reg            <= older;
        priority_count_reg   <= priority_count;
        priority_younger_reg <= priority_younger;
        stale_reg            <= stale;
        credit_reg           <= credit;
      end
    end

    picks_by_kind :
    assert property (@(posedge clk) !rst_n || !watched || picks == kinds);

    priority_younger_counted :
    assert property (@(posedge clk) !rst_n || !watched || priority_younger <= priority_count);

    // an oldest pick of a younger chain comes only on the first decision of the wait
    stale_first :
    assert property (@(posedge clk) !rst_n || !other_pick || u_obs.priority_reg || sel_older ||
        !waiting_early_reg);

    stale_once :
    assert property (@(posedge clk) !rst_n || !watched || stale <= 2'd1);

    // the watched chain's own capture or renewal comes before any pick of its wait
    own_first :
    assert property (@(posedge clk) !rst_n || !watched || sel != LOCAL_W'(s_watch) ||
        (state == STATE_IDLE && !renewing) ||
        (picks == '0 && older == '0 && credit == '0 && priority_count == '0 && stale == '0));

    // the watched chain has no picks and no credit of its own
    own_none :
    assert property (@(posedge clk) !rst_n || !watched || (older[int'(s_watch)*2+:2] == '0 &&
        !credit[int'(s_watch)]));

    // an older chain is picked at most once per abort it has had and once more while it is out,
    // and earns share credit on its first pick only
    logic [COUNT-1:0] older_ok;
    logic [COUNT-1:0] credit_ok;

    always_comb begin
      for (int chain = 0; chain < COUNT; chain++) begin
        logic current;
        logic counts;
        logic [RETRY_W-1:0] chain_retry;
        chain_retry = retries[chain*RETRY_W+:RETRY_W];
        current = int'(sel) == chain && state != STATE_IDLE;
        counts = chain != int'(s_watch) && ranks[chain*LOCAL_W+:LOCAL_W] < watch_rank &&
            !(renewing && int'(sel) == chain);
        older_ok[chain] = (!counts || 3'(older[chain*2+:2]) <= 3'(chain_retry) + 3'(current)) &&
            (older[chain*2+:2] == '0 || seen[chain]);
        credit_ok[chain] = (!counts || !credit[chain] || chain_retry != '0 || current) &&
            (!credit[chain] || seen[chain]);
      end
    end

    older_bounded :
    assert property (@(posedge clk) !rst_n || !watched || &older_ok);

    credit_bounded :
    assert property (@(posedge clk) !rst_n || !watched || &credit_ok);

    credit_once :
    assert property (@(posedge clk) !rst_n || !other_pick || !earns || !credit_reg[int'(sel)]);

    // one flagged or forced pick, then one per SHARE credits
    logic [5:0] share_after;

    always_comb begin
      share_after = 6'(u_obs.share_count_reg);
      if (state == STATE_SWITCH) begin
        if (u_obs.priority_reg) share_after = '0;
        else if (!u_obs.recheck_pick_reg && sel_retry == '0 && u_obs.share_count_reg != 5'd31)
          share_after = share_after + 1'b1;
      end
    end

    share_counted :
    assert property (@(posedge clk) !rst_n || !watched || priority_count == '0 ||
        8'(priority_count - 1'b1) * 8'(SHARE_LIMIT) + 8'(share_after) <= 8'(credits));

    // a renewal ends an abort, and only a renewal on an overrange is marked
    renew_with_abort :
    assert property (@(posedge clk) !rst_n || !m_renew || m_abort);

    renew_ovr_with_renew :
    assert property (@(posedge clk) !rst_n || !m_renew_ovr || m_renew);
  end else begin : g_recheck
    localparam int RETRY = `GD_OBS_RETRY;
    localparam int PICK_W = 8;
    localparam int LOCAL_W = (COUNT > 2) ? $clog2(COUNT) : 1;
    localparam int RETRY_W = $clog2(RETRY + 1);
    localparam int SHARE_LIMIT = (SHARE == 0) ? 1 : SHARE;

    // the bound is stated for one share setting
    share_fixed :
    assume property (@(posedge clk) s_share == SHARE[4:0]);

    // one watched chain, any of the served ones and the same for the whole run
    logic [5:0] watch_reg;

    always_ff @(posedge clk) watch_reg <= s_watch;

    watch_served :
    assume property (@(posedge clk) int'(s_watch) < COUNT);

    watch_fixed :
    assume property (@(posedge clk) init || s_watch == watch_reg);

    // the watched chain waits while it is eligible and flagged and no lower chain holds a flag
    wire [COUNT-1:0] eligible = s_elig[BASE+:COUNT] & {COUNT{s_enable}} &
        ~m_in_flight[BASE+:COUNT] & ~m_faulted[BASE+:COUNT];
    wire [COUNT-1:0] flagged = u_obs.flag_req;
    wire [COUNT*LOCAL_W-1:0] ranks = u_obs.rank_reg;
    wire [COUNT*RETRY_W-1:0] retries = u_obs.retry_reg;
    wire [LOCAL_W-1:0] sel = u_obs.sel_reg;
    wire renewing = u_obs.age_renew_reg;

    logic lower;

    always_comb begin
      lower = 1'b0;
      for (int chain = 0; chain < COUNT; chain++) begin
        if (chain < int'(s_watch) && flagged[chain]) lower = 1'b1;
      end
    end

    wire watched = eligible[s_watch] && flagged[s_watch] && !lower;

    logic waiting_reg;
    logic waiting_early_reg;
    logic [PICK_W-1:0] picks_reg;
    logic [COUNT*2-1:0] picked_reg;
    logic [COUNT-1:0] credit_reg;
    logic [COUNT-1:0] carried_reg;
    logic [COUNT-1:0] first_reg;
    logic [COUNT-1:0] staled_reg;

    wire other_pick = waiting_reg && m_pick && !pick_recheck &&
        m_event_chain != 6'(BASE + int'(s_watch));
    wire [PICK_W-1:0] picks = (waiting_reg ? picks_reg : '0) + PICK_W'(other_pick);
    wire [3:0] left;
    wire [PICK_W-1:0] bound = PICK_W'(RETRY + 1) * (PICK_W'(SHARE_LIMIT) + PICK_W'(left) + 1'b1);

    // Picks of other chains that are not verdict rechecks stay within P_r - 1 = (1 + T) (SHARE +
    // L + 1), with L the chains whose abort count is not zero when the wait starts or that are
    // picked for a verdict recheck in it.
    recheck_bound :
    assert property (@(posedge clk) !rst_n || !watched || picks <= bound);

    // per chain picks of the wait, the chains whose first pick earned credit, and the chains
    // whose abort count was not zero when the wait started
    wire [LOCAL_W-1:0] watch_rank = ranks[int'(s_watch)*LOCAL_W+:LOCAL_W];
    wire [LOCAL_W-1:0] sel_rank = ranks[int'(sel)*LOCAL_W+:LOCAL_W];
    wire [RETRY_W-1:0] sel_retry = retries[int'(sel)*RETRY_W+:RETRY_W];
    wire sel_older = sel_rank < watch_rank;
    wire earns = !u_obs.priority_reg && !u_obs.recheck_pick_reg && sel_retry == '0;

    logic [COUNT*2-1:0] picked;
    logic [COUNT-1:0] credit;
    logic [COUNT-1:0] carried;
    logic [COUNT-1:0] first;
    logic [COUNT-1:0] picked_any;
    logic [COUNT-1:0] staled;
    logic [1:0] stale;
    logic [PICK_W-1:0] counted;
    logic [3:0] credits;
    logic [3:0] chains;

    always_comb begin
      picked  = waiting_reg ? picked_reg : '0;
      credit  = waiting_reg ? credit_reg : '0;
      staled  = waiting_reg ? staled_reg : '0;
      carried = waiting_reg ? carried_reg : '0;
      first   = waiting_reg ? first_reg : '0;
      if (!waiting_reg) begin
        for (int chain = 0; chain < COUNT; chain++) begin
          carried[chain] = chain != int'(s_watch) && retries[chain*RETRY_W+:RETRY_W] != '0;
          first[chain]   = chain != int'(s_watch) && chain == int'(sel) && state != STATE_IDLE;
        end
      end
      if (waiting_reg && pick_recheck && m_event_chain != 6'(BASE + int'(s_watch)))
        carried[int'(sel)] = 1'b1;
      if (other_pick) begin
        picked[int'(sel)*2+:2] = picked[int'(sel)*2+:2] + 1'b1;
        if (earns) credit[int'(sel)] = 1'b1;
        if (u_obs.priority_reg || !sel_older) staled[int'(sel)] = 1'b1;
      end
      stale   = 2'($countones(staled));
      counted = '0;
      credits = '0;
      chains  = '0;
      for (int chain = 0; chain < COUNT; chain++) begin
        picked_any[chain] = picked[chain*2+:2] != '0;
        counted = counted + PICK_W'(picked[chain*2+:2]);
        credits = credits + 4'(credit[chain]);
        chains = chains + 4'(picked_any[chain]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        waiting_reg       <= 1'b0;
        waiting_early_reg <= 1'b0;
        picks_reg         <= '0;
        picked_reg        <= '0;
        credit_reg        <= '0;
        carried_reg       <= '0;
        first_reg         <= '0;
        staled_reg        <= '0;
      end else begin
        waiting_reg       <= watched;
        waiting_early_reg <= waiting_reg && watched;
        picks_reg         <= picks;
        picked_reg        <= picked;
        credit_reg        <= credit;
        carried_reg       <= carried;
        first_reg         <= first;
        staled_reg        <= staled;
      end
    end

    // lemmas, so that induction closes
    logic ranks_distinct;
    logic retries_in_range;

    always_comb begin
      ranks_distinct   = 1'b1;
      retries_in_range = 1'b1;
      for (int one = 0; one < COUNT; one++) begin
        if (retries[one*RETRY_W+:RETRY_W] > RETRY_W'(RETRY)) retries_in_range = 1'b0;
        for (int other = one + 1; other < COUNT; other++) begin
          if (ranks[one*LOCAL_W+:LOCAL_W] == ranks[other*LOCAL_W+:LOCAL_W]) ranks_distinct = 1'b0;
        end
      end
    end

    ranks_permutation :
    assert property (@(posedge clk) init || ranks_distinct);

    retry_limit :
    assert property (@(posedge clk) init || retries_in_range);

    renew_while_idle :
    assert property (@(posedge clk) init || !renewing || (state == STATE_IDLE && u_obs.fresh_reg != '0));

    pick_switches :
    assert property (@(posedge clk) init || !m_pick || (state == STATE_SWITCH &&
        m_event_chain == 6'(BASE + int'(sel))));

    assign left = 4'($countones(carried));

    picks_counted :
    assert property (@(posedge clk) !rst_n || !watched || picks == counted);

    // only the first decision of the wait picks a younger chain or makes a priority pick
    stale_first :
    assert property (@(posedge clk) !rst_n || !other_pick || (!u_obs.priority_reg && sel_older) ||
        !waiting_early_reg);

    stale_once :
    assert property (@(posedge clk) !rst_n || !watched || stale <= 2'd1);

    // an older chain is picked at most once per abort it has had and once more while it is out
    logic [COUNT-1:0] picked_ok;

    always_comb begin
      for (int chain = 0; chain < COUNT; chain++) begin
        logic current;
        logic counts;
        logic [RETRY_W-1:0] chain_retry;
        chain_retry = retries[chain*RETRY_W+:RETRY_W];
        current = int'(sel) == chain && state != STATE_IDLE;
        counts = chain != int'(s_watch) && ranks[chain*LOCAL_W+:LOCAL_W] < watch_rank &&
            !(renewing && int'(sel) == chain);
        picked_ok[chain] = (!counts || 3'(picked[chain*2+:2]) <= 3'(chain_retry) + 3'(current)) &&
            (picked[chain*2+:2] <= 2'(RETRY + 1));
      end
    end

    picked_bounded :
    assert property (@(posedge clk) !rst_n || !watched || &picked_ok);

    // the chain on the switch when the wait starts and a pick decided on stale candidates
    // exclude each other, because no pick is decided while the switch is busy
    chains_counted :
    assert property (@(posedge clk) !rst_n || !watched || chains <= credits + 4'($countones(
        carried & picked_any
    )) + 4'(stale) + 4'(|(first & picked_any & ~carried & ~credit)));

    // a chain on the switch or with an abort count had it when the wait started, or was picked
    // in it
    logic [COUNT-1:0] retry_ok;

    always_comb begin
      for (int chain = 0; chain < COUNT; chain++) begin
        retry_ok[chain] = chain == int'(s_watch) || carried[chain] || picked_any[chain] ||
            first[chain] || (retries[chain*RETRY_W+:RETRY_W] == '0 &&
            (int'(sel) != chain || state == STATE_IDLE));
      end
    end

    retry_accounted :
    assert property (@(posedge clk) !rst_n || !watched || &retry_ok);

    // every chain picked in the wait earned credit, carried an abort count, was on the switch
    // when the wait started or was picked on stale candidates
    picked_accounted :
    assert property (@(posedge clk) !rst_n || !watched ||
        ((picked_any & ~(credit | carried | first | staled)) == '0 &&
         ((credit | staled) & ~picked_any) == '0 && !carried[s_watch] && !first[s_watch]));

    first_or_stale :
    assert property (@(posedge clk) !rst_n || !watched || stale == '0 || first == '0);

    first_one :
    assert property (@(posedge clk) !rst_n || !watched || $countones(first) <= 1);

    own_none :
    assert property (@(posedge clk) !rst_n || !watched || (picked[int'(s_watch)*2+:2] == '0 &&
        !credit[int'(s_watch)]));

    // the watched chain's own capture or renewal comes before any pick of its wait
    own_first :
    assert property (@(posedge clk) !rst_n || !watched || sel != LOCAL_W'(s_watch) ||
        (state == STATE_IDLE && !renewing) ||
        (picks == '0 && picked == '0 && credit == '0 && stale == '0));

    // credit earned in the wait is still in the share count, so no more than SHARE is earned
    logic [5:0] share_after;

    always_comb begin
      share_after = 6'(u_obs.share_count_reg);
      if (state == STATE_SWITCH) begin
        if (u_obs.priority_reg) share_after = '0;
        else if (!u_obs.recheck_pick_reg && sel_retry == '0 && u_obs.share_count_reg != 5'd31)
          share_after = share_after + 1'b1;
      end
    end

    credits_in_share :
    assert property (@(posedge clk) !rst_n || !watched || 6'(credits) <= share_after);

    credits_bounded :
    assert property (@(posedge clk) !rst_n || !watched || credits <= 4'(SHARE_LIMIT));

    // A held verdict recheck with none held below it is picked within P_r = 2 picks, its own
    // included, so only the decision of the first cycle of its wait picks another chain.
    logic lower_recheck;

    always_comb begin
      lower_recheck = 1'b0;
      for (int chain = 0; chain < COUNT; chain++) begin
        if (chain < int'(s_watch) && recheck_view[chain]) lower_recheck = 1'b1;
      end
    end

    wire  verdict_watched = eligible[s_watch] && recheck_view[s_watch] && !lower_recheck;
    wire  verdict_other = m_pick && m_event_chain != 6'(BASE + int'(s_watch));

    logic verdict_waiting_reg;
    logic verdict_early_reg;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        verdict_waiting_reg <= 1'b0;
        verdict_early_reg   <= 1'b0;
      end else begin
        verdict_waiting_reg <= verdict_watched;
        verdict_early_reg   <= verdict_waiting_reg && verdict_watched;
      end
    end

    verdict_recheck_bound :
    assert property (@(posedge clk) !rst_n || !verdict_watched || !verdict_early_reg ||
        !verdict_other);

    renew_with_abort :
    assert property (@(posedge clk) !rst_n || !m_renew || m_abort);
  end

endmodule
