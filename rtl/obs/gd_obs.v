`include "gd_defs.vh"

module gd_obs #(
    parameter NUM_CHAINS = `GD_NUM_CHAINS,
    parameter BASE       = 0,
    parameter COUNT      = `GD_NUM_CHAINS
) (
    input wire clk,
    input wire rst_n,

    // settings
    input wire                    s_enable,
    input wire [             4:0] s_share,
    input wire [             3:0] s_ovr_limit,
    input wire [`GD_SETTLE_W-1:0] s_settle,
    input wire [`GD_CDELAY_W-1:0] s_cdelay,

    // per chain state and requests
    // an instance that serves part of the chains reads only its own slice
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [NUM_CHAINS-1:0] s_elig,
    input wire [NUM_CHAINS-1:0] s_flag,
    input wire [NUM_CHAINS-1:0] s_recheck,
    input wire [NUM_CHAINS-1:0] s_force,
    input wire [NUM_CHAINS-1:0] s_release,
    input wire [NUM_CHAINS-1:0] s_clear_fault,
    input wire [NUM_CHAINS-1:0] s_cancel,
    /* verilator lint_on UNUSEDSIGNAL */

    // radio timing and receiver
    input wire                s_dl_gate,
    input wire [`GD_IQ_W-1:0] s_obs_data,

    // capture conditions from the top, for the selected chain
    input wire s_cap_live,
    input wire s_cap_commit,
    input wire s_cap_roles_change,

    // observation switch
    output wire [`GD_CHAIN_W-1:0] m_obs_sel,
    output wire                   m_obs_en,

    // capture control
    output wire                   m_cap_start,
    output wire [`GD_CHAIN_W-1:0] m_cap_chain,
    output wire                   m_cap_abort,
    input  wire                   s_cap_free,
    input  wire                   s_cap_done,

    // state and events
    output wire [ NUM_CHAINS-1:0] m_in_flight,
    output wire [ NUM_CHAINS-1:0] m_faulted,
    output wire                   m_pick,
    output wire                   m_abort,
    output wire                   m_ovr_fault,
    output wire                   m_renew,
    output wire                   m_renew_ovr,
    output wire [`GD_CHAIN_W-1:0] m_event_chain
);

  function integer clog2;
    input integer value;
    integer rest;
    begin
      clog2 = 0;
      rest  = value - 1;
      while (rest > 0) begin
        clog2 = clog2 + 1;
        rest  = rest >> 1;
      end
    end
  endfunction

  // tree shape
  localparam LEVELS = (COUNT > 2) ? clog2(COUNT) : 1;
  localparam LEAVES = 1 << LEVELS;
  localparam LOCAL_W = LEVELS;
  localparam REG_EVERY = 2;
  localparam TREE_LATENCY = (LEVELS + REG_EVERY - 1) / REG_EVERY;
  localparam integer FRESH = TREE_LATENCY + 1;
  localparam FRESH_W = clog2(FRESH + 1);
  localparam [FRESH_W-1:0] FRESH_LOAD = FRESH[FRESH_W-1:0];

  // capture span
  localparam COUNT_W = `GD_CAP_ADDR_W + 1;
  localparam [COUNT_W-1:0] CAP_LAST = `GD_CAP_LEN - 1;
  localparam OVR_W = 4;
  localparam [OVR_W-1:0] OVR_MAX = {OVR_W{1'b1}};
  localparam SHARE_W = 5;
  localparam [SHARE_W-1:0] SHARE_MAX = {SHARE_W{1'b1}};

  // consecutive aborts that keep the age
  localparam integer RETRY = `GD_OBS_RETRY;
  localparam RETRY_W = (RETRY > 0) ? clog2(RETRY + 1) : 1;
  localparam [RETRY_W-1:0] RETRY_LAST = RETRY[RETRY_W-1:0];

  // full-scale codes of one component
  localparam [`GD_SAMPLE_W-1:0] FULL_POS = 16'h7fff;
  localparam [`GD_SAMPLE_W-1:0] FULL_NEG = 16'h8000;

  // states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_SWITCH = 3'd1;
  localparam [STATE_W-1:0] STATE_SETTLE = 3'd2;
  localparam [STATE_W-1:0] STATE_CAPTURE = 3'd3;
  localparam [STATE_W-1:0] STATE_TAIL = 3'd4;

  localparam integer LAST_INDEX = COUNT - 1;
  localparam [LOCAL_W-1:0] LOCAL_LAST = LAST_INDEX[LOCAL_W-1:0];

  // ages start in chain order, so the lowest index is the oldest after reset
  function [COUNT*LOCAL_W-1:0] rank_reset;
    input integer unused;
    integer index;
    begin
      rank_reset = {(COUNT * LOCAL_W) {1'b0}};
      for (index = 0; index < COUNT; index = index + 1) begin
        rank_reset[index*LOCAL_W+:LOCAL_W] = index[LOCAL_W-1:0];
      end
    end
  endfunction

  localparam [COUNT*LOCAL_W-1:0] RANK_RESET = rank_reset(0);
  localparam integer BASE_INDEX = BASE;
  localparam [`GD_CHAIN_W-1:0] BASE_CHAIN = BASE_INDEX[`GD_CHAIN_W-1:0];

  reg  [      STATE_W-1:0] state_reg;
  reg  [      STATE_W-1:0] state_next;
  reg  [      LOCAL_W-1:0] sel_reg;
  reg  [      LOCAL_W-1:0] sel_next;
  reg  [  `GD_CHAIN_W-1:0] chain_reg;
  reg  [  `GD_CHAIN_W-1:0] chain_next;
  reg                      en_reg;
  reg                      en_next;
  reg  [ `GD_SETTLE_W-1:0] settle_reg;
  reg  [ `GD_SETTLE_W-1:0] settle_next;
  reg  [      COUNT_W-1:0] count_reg;
  reg  [      COUNT_W-1:0] count_next;
  reg  [ `GD_CDELAY_W-1:0] cdelay_reg;
  reg  [ `GD_CDELAY_W-1:0] cdelay_next;
  reg  [      FRESH_W-1:0] fresh_reg;
  reg  [      FRESH_W-1:0] fresh_next;
  reg  [      SHARE_W-1:0] share_count_reg;
  reg  [      SHARE_W-1:0] share_count_next;

  reg  [        COUNT-1:0] in_flight_reg;
  reg  [        COUNT-1:0] in_flight_next;
  reg  [        COUNT-1:0] faulted_reg;
  reg  [        COUNT-1:0] faulted_next;
  reg  [        COUNT-1:0] flag_hold_reg;
  reg  [        COUNT-1:0] flag_hold_next;
  reg  [        COUNT-1:0] recheck_hold_reg;
  reg  [        COUNT-1:0] recheck_hold_next;
  reg  [        COUNT-1:0] captured_reg;
  reg  [        COUNT-1:0] captured_next;
  reg  [        COUNT-1:0] force_hold_reg;
  reg  [        COUNT-1:0] force_hold_next;
  reg  [  COUNT*OVR_W-1:0] ovr_count_reg;
  reg  [  COUNT*OVR_W-1:0] ovr_count_next;
  reg  [COUNT*LOCAL_W-1:0] rank_reg;
  reg  [COUNT*LOCAL_W-1:0] rank_next;
  reg  [COUNT*RETRY_W-1:0] retry_reg;
  reg  [COUNT*RETRY_W-1:0] retry_next;
  reg                      priority_reg;
  reg                      priority_next;
  reg                      recheck_pick_reg;
  reg                      recheck_pick_next;
  reg                      taken_flag_reg;
  reg                      taken_flag_next;
  reg                      taken_recheck_reg;
  reg                      taken_recheck_next;
  reg                      taken_force_reg;
  reg                      taken_force_next;
  reg                      age_renew_reg;
  reg                      age_renew_next;

  reg  [        COUNT-1:0] cand_elig_reg;
  reg  [        COUNT-1:0] cand_flag_reg;
  reg  [        COUNT-1:0] cand_recheck_reg;
  reg  [        COUNT-1:0] cand_force_reg;

  reg                      cap_abort_reg;
  reg                      cap_abort_next;
  reg                      pick_reg;
  reg                      pick_next;
  reg                      abort_reg;
  reg                      abort_next;
  reg                      ovr_fault_reg;
  reg                      ovr_fault_next;
  reg                      renew_reg;
  reg                      renew_next;
  reg                      renew_ovr_reg;
  reg                      renew_ovr_next;
  reg  [  `GD_CHAIN_W-1:0] event_chain_reg;
  reg  [  `GD_CHAIN_W-1:0] event_chain_next;

  // eligibility and requests of the served chains
  wire [        COUNT-1:0] elig_now;
  wire [      SHARE_W-1:0] share_limit = (s_share == 5'd0) ? 5'd1 : s_share;
  wire                     credit = share_count_reg >= share_limit;
  wire [        COUNT-1:0] flag_req;
  wire [        COUNT-1:0] recheck_in;
  wire [        COUNT-1:0] recheck_req;
  wire [        COUNT-1:0] recheck_now;
  wire [        COUNT-1:0] force_req;
  wire [        COUNT-1:0] flag_now;
  wire [        COUNT-1:0] force_now;
  wire [        COUNT-1:0] release_now;
  wire [        COUNT-1:0] clear_now;
  wire [        COUNT-1:0] cancel_now;

  assign elig_now = s_elig[BASE+:COUNT] & {COUNT{s_enable}} & ~in_flight_reg & ~faulted_reg;
  assign cancel_now = s_cancel[BASE+:COUNT];

  // A verdict recheck goes without share credit only on the completed capture of a pick that was
  // not one itself, so a chain earns at most one per pick of its own. Any other stays a flag.
  assign recheck_in = s_recheck[BASE+:COUNT] & captured_reg;
  assign recheck_req = (recheck_hold_reg | recheck_in) & ~cancel_now;
  assign flag_req    = (flag_hold_reg | s_flag[BASE+:COUNT] | (s_recheck[BASE+:COUNT] & ~captured_reg)) &
      ~cancel_now;
  assign force_req = (force_hold_reg | s_force[BASE+:COUNT]) & ~cancel_now;
  assign recheck_now = elig_now & recheck_req;
  assign flag_now = recheck_now | (elig_now & flag_req & {COUNT{credit}});
  assign force_now = elig_now & force_req;
  assign release_now = s_release[BASE+:COUNT];
  // clears the guard took, one cycle after their command
  assign clear_now = s_clear_fault[BASE+:COUNT];

  wire candidates_changed = (elig_now != cand_elig_reg) ||
                            (flag_now != cand_flag_reg) ||
                            (recheck_now != cand_recheck_reg) ||
                            (force_now != cand_force_reg);

  // candidate search
  wire [LEAVES-1:0] tree_elig;
  wire [LEAVES-1:0] tree_flag;
  wire [LEAVES-1:0] tree_class;
  wire [LEAVES-1:0] tree_force;
  wire [LEAVES*LOCAL_W-1:0] tree_rank;
  wire oldest_valid;
  wire [LOCAL_W-1:0] oldest_index;
  wire flag_valid;
  wire [LOCAL_W-1:0] flag_index;
  wire force_valid;
  wire [LOCAL_W-1:0] force_index;

  generate
    if (LEAVES > COUNT) begin : g_pad
      assign tree_elig  = {{(LEAVES - COUNT) {1'b0}}, cand_elig_reg};
      assign tree_flag  = {{(LEAVES - COUNT) {1'b0}}, cand_flag_reg};
      assign tree_class = {{(LEAVES - COUNT) {1'b1}}, ~cand_recheck_reg};
      assign tree_force = {{(LEAVES - COUNT) {1'b0}}, cand_force_reg};
      assign tree_rank  = {{((LEAVES - COUNT) * LOCAL_W) {1'b0}}, rank_reg};
    end else begin : g_full
      assign tree_elig  = cand_elig_reg;
      assign tree_flag  = cand_flag_reg;
      assign tree_class = ~cand_recheck_reg;
      assign tree_force = cand_force_reg;
      assign tree_rank  = rank_reg;
    end
  endgenerate

  gd_obs_tree #(
      .LEAVES   (LEAVES),
      .LEVELS   (LEVELS),
      .KEY_W    (LOCAL_W),
      .INDEX_W  (LOCAL_W),
      .REG_EVERY(REG_EVERY)
  ) u_oldest (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(tree_elig),
      .s_key  (tree_rank),
      .m_valid(oldest_valid),
      .m_index(oldest_index)
  );

  gd_obs_tree #(
      .LEAVES   (LEAVES),
      .LEVELS   (LEVELS),
      .KEY_W    (1),
      .INDEX_W  (LOCAL_W),
      .REG_EVERY(REG_EVERY)
  ) u_flagged (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(tree_flag),
      .s_key  (tree_class),
      .m_valid(flag_valid),
      .m_index(flag_index)
  );

  gd_obs_tree #(
      .LEAVES   (LEAVES),
      .LEVELS   (LEVELS),
      .KEY_W    (1),
      .INDEX_W  (LOCAL_W),
      .REG_EVERY(REG_EVERY)
  ) u_forced (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(tree_force),
      .s_key  ({LEAVES{1'b0}}),
      .m_valid(force_valid),
      .m_index(force_index)
  );

  // pick, a verdict recheck ahead of the flags that need credit
  wire use_flag = flag_valid;
  wire use_force = credit && !flag_valid && force_valid;
  wire [LOCAL_W-1:0] pick_index = use_flag ? flag_index : (use_force ? force_index : oldest_index);
  wire pick_recheck = use_flag && recheck_now[pick_index];
  wire priority_pick = (use_flag && !pick_recheck) || use_force;
  wire pick_found = use_flag || use_force || oldest_valid;
  wire [`GD_CHAIN_W-1:0] pick_chain;

  generate
    if (LOCAL_W < `GD_CHAIN_W) begin : g_pick_pad
      assign pick_chain = BASE_CHAIN + {{(`GD_CHAIN_W - LOCAL_W) {1'b0}}, pick_index};
    end else begin : g_pick_full
      assign pick_chain = BASE_CHAIN + pick_index;
    end
  endgenerate

  // A request cancelled in the cycle of the decision holds the pick back, so that a chain that
  // lost its request is not taken in its class ahead of the others.
  wire               pick_go = (state_reg == STATE_IDLE) && (fresh_reg == {FRESH_W{1'b0}}) &&
                               pick_found && elig_now[pick_index] &&
                               (!use_flag || flag_now[pick_index]) &&
                               (!use_force || force_now[pick_index]);

  // capture window
  wire settle_done = settle_reg == {`GD_SETTLE_W{1'b0}};
  wire cap_start = (state_reg == STATE_SETTLE) && settle_done && s_dl_gate && s_cap_free;
  wire cap_active = cap_start || (state_reg == STATE_CAPTURE);
  wire [COUNT_W-1:0] cap_cycle = (state_reg == STATE_CAPTURE) ? count_reg : {COUNT_W{1'b0}};
  wire [`GD_CDELAY_W-1:0] cap_delay = (state_reg == STATE_CAPTURE) ? cdelay_reg : s_cdelay;
  wire [COUNT_W-1:0] delay_wide = {{(COUNT_W - `GD_CDELAY_W) {1'b0}}, cap_delay};
  wire obs_window = cap_cycle >= delay_wide;
  wire cap_last = cap_cycle == (delay_wide + CAP_LAST);

  wire [`GD_SAMPLE_W-1:0] obs_i = s_obs_data[`GD_SAMPLE_W-1:0];
  wire [`GD_SAMPLE_W-1:0] obs_q = s_obs_data[`GD_IQ_W-1:`GD_SAMPLE_W];
  wire               overrange = (obs_i == FULL_POS) || (obs_i == FULL_NEG) ||
                                 (obs_q == FULL_POS) || (obs_q == FULL_NEG);
  wire ovr_abort = obs_window && overrange;
  wire               abort_now = cap_active && (!s_dl_gate || !s_cap_live || s_cap_commit ||
                                                s_cap_roles_change || ovr_abort);

  // per chain counters of the selected chain
  wire [OVR_W-1:0] sel_ovr = ovr_count_reg[sel_reg*OVR_W+:OVR_W];
  wire [OVR_W-1:0] sel_ovr_inc = (sel_ovr == OVR_MAX) ? OVR_MAX : sel_ovr + 4'd1;
  wire sel_fault = sel_ovr_inc >= s_ovr_limit;
  wire [LOCAL_W-1:0] sel_rank = rank_reg[sel_reg*LOCAL_W+:LOCAL_W];
  wire [RETRY_W-1:0] sel_retry = retry_reg[sel_reg*RETRY_W+:RETRY_W];
  wire sel_renew = sel_retry >= RETRY_LAST;
  wire sel_cancel = cancel_now[sel_reg];

  integer chain;

  always @(*) begin
    state_next         = state_reg;
    sel_next           = sel_reg;
    chain_next         = chain_reg;
    en_next            = en_reg;
    settle_next        = settle_reg;
    count_next         = count_reg;
    cdelay_next        = cdelay_reg;
    share_count_next   = share_count_reg;
    in_flight_next     = in_flight_reg & ~release_now;
    faulted_next       = faulted_reg & ~clear_now;
    flag_hold_next     = flag_req;
    recheck_hold_next  = recheck_req;
    captured_next      = captured_reg & ~release_now & ~recheck_in;
    force_hold_next    = force_req;
    ovr_count_next     = ovr_count_reg;
    rank_next          = rank_reg;
    retry_next         = retry_reg;
    priority_next      = priority_reg;
    recheck_pick_next  = recheck_pick_reg;
    taken_flag_next    = taken_flag_reg && !sel_cancel;
    taken_recheck_next = taken_recheck_reg && !sel_cancel;
    taken_force_next   = taken_force_reg && !sel_cancel;
    age_renew_next     = 1'b0;
    cap_abort_next     = 1'b0;
    pick_next          = 1'b0;
    abort_next         = 1'b0;
    ovr_fault_next     = 1'b0;
    renew_next         = 1'b0;
    renew_ovr_next     = 1'b0;
    event_chain_next   = event_chain_reg;

    for (chain = 0; chain < COUNT; chain = chain + 1) begin
      if (clear_now[chain]) begin
        ovr_count_next[chain*OVR_W+:OVR_W] = {OVR_W{1'b0}};
      end
    end

    // renew the age one cycle after the observation or the renewing abort, so the chain becomes
    // the youngest
    if (age_renew_reg) begin
      for (chain = 0; chain < COUNT; chain = chain + 1) begin
        if (rank_reg[chain*LOCAL_W+:LOCAL_W] > sel_rank) begin
          rank_next[chain*LOCAL_W+:LOCAL_W] = rank_reg[chain*LOCAL_W+:LOCAL_W] - 1'b1;
        end
      end
      rank_next[sel_reg*LOCAL_W+:LOCAL_W] = LOCAL_LAST;
    end

    // the tree result is used only after the candidates and ages have been still for its latency
    if (candidates_changed || age_renew_reg || (state_reg != STATE_IDLE)) begin
      fresh_next = FRESH_LOAD;
    end else if (fresh_reg != {FRESH_W{1'b0}}) begin
      fresh_next = fresh_reg - 1'b1;
    end else begin
      fresh_next = fresh_reg;
    end

    case (state_reg)
      STATE_IDLE: begin
        if (pick_go) begin
          state_next                    = STATE_SWITCH;
          sel_next                      = pick_index;
          chain_next                    = pick_chain;
          in_flight_next[pick_index]    = 1'b1;
          flag_hold_next[pick_index]    = 1'b0;
          recheck_hold_next[pick_index] = 1'b0;
          force_hold_next[pick_index]   = 1'b0;
          captured_next[pick_index]     = 1'b0;
          pick_next                     = 1'b1;
          event_chain_next              = pick_chain;
          priority_next                 = priority_pick;
          recheck_pick_next             = pick_recheck;
          taken_flag_next               = flag_req[pick_index];
          taken_recheck_next            = recheck_req[pick_index];
          taken_force_next              = force_req[pick_index];
        end
      end

      // a retry of an aborted chain earns no share credit, and a verdict recheck neither uses nor
      // earns any
      STATE_SWITCH: begin
        if (priority_reg) begin
          share_count_next = {SHARE_W{1'b0}};
        end else if (!recheck_pick_reg && (sel_retry == {RETRY_W{1'b0}}) &&
                     (share_count_reg != SHARE_MAX)) begin
          share_count_next = share_count_reg + 1'b1;
        end
        state_next  = STATE_SETTLE;
        en_next     = 1'b1;
        settle_next = s_settle;
      end

      STATE_SETTLE, STATE_CAPTURE: begin
        if ((state_reg == STATE_SETTLE) && !settle_done) begin
          settle_next = settle_reg - 1'b1;
        end
        if (cap_start) begin
          state_next  = STATE_CAPTURE;
          cdelay_next = s_cdelay;
        end
        if (cap_active) begin
          count_next = cap_cycle + 1'b1;
          if (abort_now) begin
            state_next              = STATE_IDLE;
            en_next                 = 1'b0;
            cap_abort_next          = 1'b1;
            abort_next              = 1'b1;
            event_chain_next        = chain_reg;
            in_flight_next[sel_reg] = 1'b0;
            if (sel_renew) begin
              retry_next[sel_reg*RETRY_W+:RETRY_W] = {RETRY_W{1'b0}};
              age_renew_next                       = 1'b1;
              renew_next                           = 1'b1;
              renew_ovr_next                       = ovr_abort;
            end else begin
              retry_next[sel_reg*RETRY_W+:RETRY_W] = sel_retry + 1'b1;
            end
            if (!ovr_abort) begin
              ovr_count_next[sel_reg*OVR_W+:OVR_W] = {OVR_W{1'b0}};
            end else if (sel_fault) begin
              ovr_count_next[sel_reg*OVR_W+:OVR_W] = {OVR_W{1'b0}};
              faulted_next[sel_reg]                = 1'b1;
              flag_hold_next[sel_reg]              = 1'b0;
              recheck_hold_next[sel_reg]           = 1'b0;
              force_hold_next[sel_reg]             = 1'b0;
              ovr_fault_next                       = 1'b1;
            end else begin
              ovr_count_next[sel_reg*OVR_W+:OVR_W] = sel_ovr_inc;
            end

            // An aborted pick gives back the requests it ended, unless it faults the chain. A
            // verdict recheck comes back as a flag that needs credit, because its right was used.
            if (!(ovr_abort && sel_fault)) begin
              flag_hold_next[sel_reg]  = flag_req[sel_reg] |
                  ((taken_flag_reg || taken_recheck_reg) && !sel_cancel);
              force_hold_next[sel_reg] = force_req[sel_reg] | (taken_force_reg && !sel_cancel);
            end
          end else if (cap_last) begin
            state_next = STATE_TAIL;
          end
        end
      end

      STATE_TAIL: begin
        if (s_cap_done) begin
          state_next = STATE_IDLE;
          captured_next[sel_reg]               = !recheck_pick_reg && in_flight_reg[sel_reg] && !release_now[sel_reg];
          en_next = 1'b0;
          ovr_count_next[sel_reg*OVR_W+:OVR_W] = {OVR_W{1'b0}};
          retry_next[sel_reg*RETRY_W+:RETRY_W] = {RETRY_W{1'b0}};
          age_renew_next = 1'b1;
        end
      end

      default: begin
        state_next = STATE_IDLE;
        en_next    = 1'b0;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= STATE_IDLE;
      sel_reg           <= {LOCAL_W{1'b0}};
      chain_reg         <= BASE_CHAIN;
      en_reg            <= 1'b0;
      settle_reg        <= {`GD_SETTLE_W{1'b0}};
      count_reg         <= {COUNT_W{1'b0}};
      cdelay_reg        <= {`GD_CDELAY_W{1'b0}};
      fresh_reg         <= FRESH_LOAD;
      share_count_reg   <= SHARE_MAX;
      in_flight_reg     <= {COUNT{1'b0}};
      faulted_reg       <= {COUNT{1'b0}};
      flag_hold_reg     <= {COUNT{1'b0}};
      recheck_hold_reg  <= {COUNT{1'b0}};
      captured_reg      <= {COUNT{1'b0}};
      force_hold_reg    <= {COUNT{1'b0}};
      ovr_count_reg     <= {(COUNT * OVR_W) {1'b0}};
      rank_reg          <= RANK_RESET;
      retry_reg         <= {(COUNT * RETRY_W) {1'b0}};
      priority_reg      <= 1'b0;
      recheck_pick_reg  <= 1'b0;
      taken_flag_reg    <= 1'b0;
      taken_recheck_reg <= 1'b0;
      taken_force_reg   <= 1'b0;
      age_renew_reg     <= 1'b0;
      cand_elig_reg     <= {COUNT{1'b0}};
      cand_flag_reg     <= {COUNT{1'b0}};
      cand_recheck_reg  <= {COUNT{1'b0}};
      cand_force_reg    <= {COUNT{1'b0}};
      cap_abort_reg     <= 1'b0;
      pick_reg          <= 1'b0;
      abort_reg         <= 1'b0;
      ovr_fault_reg     <= 1'b0;
      renew_reg         <= 1'b0;
      renew_ovr_reg     <= 1'b0;
      event_chain_reg   <= BASE_CHAIN;
    end else begin
      state_reg         <= state_next;
      sel_reg           <= sel_next;
      chain_reg         <= chain_next;
      en_reg            <= en_next;
      settle_reg        <= settle_next;
      count_reg         <= count_next;
      cdelay_reg        <= cdelay_next;
      fresh_reg         <= fresh_next;
      share_count_reg   <= share_count_next;
      in_flight_reg     <= in_flight_next;
      faulted_reg       <= faulted_next;
      flag_hold_reg     <= flag_hold_next;
      recheck_hold_reg  <= recheck_hold_next;
      captured_reg      <= captured_next;
      force_hold_reg    <= force_hold_next;
      ovr_count_reg     <= ovr_count_next;
      rank_reg          <= rank_next;
      retry_reg         <= retry_next;
      priority_reg      <= priority_next;
      recheck_pick_reg  <= recheck_pick_next;
      taken_flag_reg    <= taken_flag_next;
      taken_recheck_reg <= taken_recheck_next;
      taken_force_reg   <= taken_force_next;
      age_renew_reg     <= age_renew_next;
      cand_elig_reg     <= elig_now;
      cand_flag_reg     <= flag_now;
      cand_recheck_reg  <= recheck_now;
      cand_force_reg    <= force_now;
      cap_abort_reg     <= cap_abort_next;
      pick_reg          <= pick_next;
      abort_reg         <= abort_next;
      ovr_fault_reg     <= ovr_fault_next;
      renew_reg         <= renew_next;
      renew_ovr_reg     <= renew_ovr_next;
      event_chain_reg   <= event_chain_next;
    end
  end

  // outputs
  wire [NUM_CHAINS-1:0] served_in_flight;
  wire [NUM_CHAINS-1:0] served_faulted;

  generate
    if (COUNT == NUM_CHAINS) begin : g_all
      assign served_in_flight = in_flight_reg;
      assign served_faulted   = faulted_reg;
    end else begin : g_part
      assign served_in_flight = {{(NUM_CHAINS - COUNT) {1'b0}}, in_flight_reg} << BASE;
      assign served_faulted   = {{(NUM_CHAINS - COUNT) {1'b0}}, faulted_reg} << BASE;
    end
  endgenerate

  assign m_obs_sel     = chain_reg;
  assign m_obs_en      = en_reg;
  assign m_cap_start   = cap_start;
  assign m_cap_chain   = chain_reg;
  assign m_cap_abort   = cap_abort_reg;
  assign m_in_flight   = served_in_flight;
  assign m_faulted     = served_faulted;
  assign m_pick        = pick_reg;
  assign m_abort       = abort_reg;
  assign m_ovr_fault   = ovr_fault_reg;
  assign m_renew       = renew_reg;
  assign m_renew_ovr   = renew_ovr_reg;
  assign m_event_chain = event_chain_reg;

endmodule
