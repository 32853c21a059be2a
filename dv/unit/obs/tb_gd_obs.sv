`include "gd_defs.vh"

module tb_gd_obs #(
    parameter int NUM_CHAINS = 8,
    parameter int BASE       = 0,
    parameter int COUNT      = 8
);

  localparam int CAP_LEN = `GD_CAP_LEN;
  localparam int RETRY = 2;
  localparam int PICK_WAIT = 16;
  localparam int RANDOM_PICKS = 400;
  localparam logic [15:0] FULL_POS = 16'h7fff;
  localparam logic [15:0] FULL_NEG = 16'h8000;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  // settings and requests
  logic                  enable;
  logic [           4:0] share;
  logic [           3:0] ovr_limit;
  logic [          15:0] settle;
  logic [           7:0] cdelay;
  logic [NUM_CHAINS-1:0] elig;
  logic [NUM_CHAINS-1:0] flag;
  logic [NUM_CHAINS-1:0] recheck;
  logic [NUM_CHAINS-1:0] force_pick;
  logic [NUM_CHAINS-1:0] release_chain;
  logic [NUM_CHAINS-1:0] clear_fault;
  logic [NUM_CHAINS-1:0] cancel;
  logic [NUM_CHAINS-1:0] paused;
  logic                  dl_gate;
  logic [          31:0] obs_data;
  logic                  cap_live;
  logic                  cap_commit;
  logic                  cap_roles;

  // outputs
  logic [           5:0] obs_sel;
  logic                  obs_en;
  logic                  cap_start;
  logic [           5:0] cap_chain;
  logic                  cap_abort;
  logic                  cap_free;
  logic                  cap_done;
  logic [NUM_CHAINS-1:0] in_flight;
  logic [NUM_CHAINS-1:0] faulted;
  logic                  pick;
  logic                  abort;
  logic                  ovr_fault;
  logic                  renew;
  logic                  renew_ovr;
  logic [           5:0] event_chain;

  gd_obs #(
      .NUM_CHAINS(NUM_CHAINS),
      .BASE      (BASE),
      .COUNT     (COUNT)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_enable          (enable),
      .s_share           (share),
      .s_ovr_limit       (ovr_limit),
      .s_settle          (settle),
      .s_cdelay          (cdelay),
      .s_elig            (elig & ~paused),
      .s_flag            (flag),
      .s_recheck         (recheck),
      .s_force           (force_pick),
      .s_release         (release_chain),
      .s_clear_fault     (clear_fault),
      .s_cancel          (cancel),
      .s_dl_gate         (dl_gate),
      .s_obs_data        (obs_data),
      .s_cap_live        (cap_live),
      .s_cap_commit      (cap_commit),
      .s_cap_roles_change(cap_roles),
      .m_obs_sel         (obs_sel),
      .m_obs_en          (obs_en),
      .m_cap_start       (cap_start),
      .m_cap_chain       (cap_chain),
      .m_cap_abort       (cap_abort),
      .s_cap_free        (cap_free),
      .s_cap_done        (cap_done),
      .m_in_flight       (in_flight),
      .m_faulted         (faulted),
      .m_pick            (pick),
      .m_abort           (abort),
      .m_ovr_fault       (ovr_fault),
      .m_renew           (renew),
      .m_renew_ovr       (renew_ovr),
      .m_event_chain     (event_chain)
  );

  int errors;
  int cycle = 0;

  task automatic fail(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  // capture buffer stand-in, done once the observation is written and then held for a while
  int buffer_busy_until;
  int done_at;
  bit buffer_busy;
  bit export_lock;
  int hold_cycles;

  assign cap_free = !buffer_busy && !export_lock;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      buffer_busy <= 1'b0;
      cap_done <= 1'b0;
      done_at <= -1;
    end else begin
      cap_done <= 1'b0;
      if (cap_start && cap_free) begin
        buffer_busy <= 1'b1;
        done_at <= cycle + int'(cdelay) + CAP_LEN + 1;
        buffer_busy_until <= -1;
      end else if (buffer_busy && cap_abort) begin
        buffer_busy <= 1'b0;
        done_at <= -1;
      end
      if (cycle + 1 == done_at) begin
        cap_done <= 1'b1;
        buffer_busy_until <= cycle + 2 + hold_cycles;
      end
      if (buffer_busy && cycle == buffer_busy_until) buffer_busy <= 1'b0;
    end
  end

  // scheduler model with ages as pick order, in flight, faults, overrange counts and the share credit
  int                    stamp            [COUNT];
  bit                    model_flight     [COUNT];
  bit                    model_fault      [COUNT];
  int                    ovr_count        [COUNT];
  int                    retries          [COUNT];
  int                    sequence_number;
  int                    share_count;
  int                    picks_total;
  int                    priority_picks;
  int                    verdict_total;
  int                    done_total;
  int                    abort_total;
  int                    fault_total;
  int                    renew_total;
  int                    renew_ovr_total;
  int                    pick_log         [    $];

  // requests held by the scheduler, as of the last cycle seen, before the pick or fault of that
  // cycle shows
  logic [NUM_CHAINS-1:0] held_flag;
  logic [NUM_CHAINS-1:0] held_recheck;
  logic [NUM_CHAINS-1:0] held_force;

  // chains in flight whose capture completed on a pick that was not a verdict recheck
  logic [NUM_CHAINS-1:0] captured;

  // requests that the current pick ended, given back if it aborts, and its class
  bit                    taken_flag;
  bit                    taken_recheck;
  bit                    taken_force;
  bit                    pick_was_recheck;

  // a pick seen in one cycle was decided in the cycle before, so it is judged on those inputs
  logic                  enable_prev;
  logic [NUM_CHAINS-1:0] elig_prev;
  logic [NUM_CHAINS-1:0] flag_prev;
  logic [NUM_CHAINS-1:0] recheck_prev;
  logic [NUM_CHAINS-1:0] force_prev;
  logic [           4:0] share_prev;

  function automatic bit candidate(int local_index, bit use_prev);
    int chain;
    chain = BASE + local_index;
    if (use_prev) begin
      return enable_prev && elig_prev[chain] && !model_flight[local_index] && !model_fault[local_index];
    end
    return enable && elig[chain] && !paused[chain] && !model_flight[local_index] &&
        !model_fault[local_index];
  endfunction

  function automatic int expected_pick(input bit use_prev, output bit priority_class,
                                       output bit recheck_class);
    int limit;
    int best;
    logic [NUM_CHAINS-1:0] flags;
    logic [NUM_CHAINS-1:0] rechecks;
    logic [NUM_CHAINS-1:0] forces;
    logic [4:0] share_value;
    flags = use_prev ? flag_prev : (held_flag | flag | (recheck & ~captured)) & ~cancel;
    rechecks = use_prev ? recheck_prev : (held_recheck | (recheck & captured)) & ~cancel;
    forces = use_prev ? force_prev : (held_force | force_pick) & ~cancel;
    share_value = use_prev ? share_prev : share;
    limit = (share_value == 0) ? 1 : int'(share_value);
    priority_class = 1'b0;
    recheck_class = 1'b0;
    for (int i = 0; i < COUNT; i++) begin
      if (candidate(i, use_prev) && rechecks[BASE+i]) begin
        recheck_class = 1'b1;
        return i;
      end
    end
    if (share_count >= limit) begin
      for (int i = 0; i < COUNT; i++) begin
        if (candidate(i, use_prev) && flags[BASE+i]) begin
          priority_class = 1'b1;
          return i;
        end
      end
      for (int i = 0; i < COUNT; i++) begin
        if (candidate(i, use_prev) && forces[BASE+i]) begin
          priority_class = 1'b1;
          return i;
        end
      end
    end
    best = -1;
    for (int i = 0; i < COUNT; i++) begin
      if (candidate(i, use_prev) && (best < 0 || stamp[i] < stamp[best])) best = i;
    end
    return best;
  endfunction

  // switch and capture model
  typedef enum int {
    SW_IDLE,
    SW_RISE,
    SW_SETTLE,
    SW_CAPTURE,
    SW_TAIL,
    SW_ABORT
  } switch_t;

  switch_t       sw_state;

  int            reset_edges = 0;
  int            current;
  int            rise_cycle;
  int            settle_value;
  int            start_cycle;
  int            start_delay;
  int            idle_ready;
  int            last_pick_cycle;
  bit            abort_ovr;
  logic    [5:0] held_sel;

  // condition that ends a capture in this cycle
  function automatic bit abort_condition(output bit overrange);
    int offset;
    bit full;
    offset = cycle - start_cycle;
    full = obs_data[15:0] == FULL_POS || obs_data[15:0] == FULL_NEG ||
           obs_data[31:16] == FULL_POS || obs_data[31:16] == FULL_NEG;
    overrange = full && offset >= start_delay;
    return !dl_gate || !cap_live || cap_commit || cap_roles || overrange;
  endfunction

  always @(posedge clk) begin
    bit overrange;
    bit priority_class;
    bit recheck_class;
    int expect_local;
    logic [NUM_CHAINS-1:0] captured_before;
    captured_before = captured;
    if (!rst_n) begin
      sw_state = SW_IDLE;
      idle_ready = 0;
      held_flag = '0;
      held_recheck = '0;
      held_force = '0;
      captured = '0;
      taken_flag = 1'b0;
      taken_recheck = 1'b0;
      taken_force = 1'b0;
      pick_was_recheck = 1'b0;
      current = 0;

      // a synchronous reset clears the enable from the first edge on
      if (obs_en && reset_edges > 0) fail("switch enabled in reset");
      reset_edges++;
    end else begin
      // events seen at the outputs
      if (pick) begin
        expect_local = expected_pick(1'b1, priority_class, recheck_class);
        if (sw_state != SW_IDLE) fail("pick while the switch is busy");
        if (expect_local < 0) begin
          fail($sformatf("pick of %0d with no eligible chain", event_chain));
        end else if (event_chain != 6'(BASE + expect_local)) begin
          fail($sformatf("picked %0d, model %0d", event_chain, BASE + expect_local));
        end
        if (obs_sel != event_chain) fail("select is not the picked chain");
        if (obs_en) fail("enable high in the pick cycle");
        current = int'(event_chain) - BASE;
        model_flight[current] = 1'b1;
        taken_flag = flag_prev[event_chain];
        taken_recheck = recheck_prev[event_chain];
        taken_force = force_prev[event_chain];
        pick_was_recheck = recheck_class;
        held_flag[event_chain] = 1'b0;
        held_recheck[event_chain] = 1'b0;
        held_force[event_chain] = 1'b0;
        captured[event_chain] = 1'b0;
        captured_before[event_chain] = 1'b0;
        // a retry of an aborted chain earns no share credit, a verdict recheck neither uses nor
        // earns any
        if (recheck_class) begin
          verdict_total++;
        end else if (priority_class) begin
          share_count = 0;
          priority_picks++;
        end else if (share_count < 31 && retries[current] == 0) begin
          share_count++;
        end
        picks_total++;
        pick_log.push_back(int'(event_chain));
        settle_value = int'(settle);
        sw_state = SW_RISE;
        held_sel = obs_sel;
      end else if (sw_state == SW_RISE) begin
        if (!obs_en) fail("enable did not rise the cycle after the select changed");
        rise_cycle = cycle;
        sw_state   = SW_SETTLE;
      end

      if (sw_state == SW_SETTLE || sw_state == SW_CAPTURE || sw_state == SW_TAIL) begin
        if (!obs_en) fail("enable low during settle or capture");
        if (obs_sel != held_sel) fail("select moved while enabled");
      end

      if (sw_state == SW_SETTLE) begin
        if ((cycle - rise_cycle >= settle_value) && dl_gate && cap_free) begin
          if (!cap_start) fail("capture did not start when settle, gate and buffer allowed");
          start_cycle = cycle;
          start_delay = int'(cdelay);
          sw_state = SW_CAPTURE;
          if (cap_chain != held_sel) fail("capture chain is not the selected chain");
        end else if (cap_start) begin
          fail($sformatf(
               "capture started early: %0d after the rise, settle %0d, gate %b, free %b",
               cycle - rise_cycle,
               settle_value,
               dl_gate,
               cap_free
               ));
        end
      end else if (cap_start) begin
        fail("capture start outside settle");
      end

      // an abort shows one cycle after its condition
      if (sw_state == SW_ABORT) begin
        if (!cap_abort || !abort || event_chain != 6'(BASE + current))
          fail("abort missing or wrong chain");
        if (obs_en) fail("enable still high after the abort");
        model_flight[current] = 1'b0;
        abort_total++;

        // the abort after RETRY in a row renews the age, and the overrange count carries over
        if (retries[current] == RETRY) begin
          retries[current] = 0;
          stamp[current]   = ++sequence_number;
          renew_total++;
          if (!renew) fail($sformatf("no renewal at abort %0d in a row", RETRY + 1));
          if (renew_ovr != abort_ovr) fail($sformatf("renewal overrange mark %b", renew_ovr));
          if (abort_ovr) renew_ovr_total++;
        end else begin
          retries[current]++;
          if (renew || renew_ovr) fail("renewal before the retry limit");
        end
        if (abort_ovr) begin
          ovr_count[current]++;
          if (ovr_count[current] >= ovr_limit) begin
            ovr_count[current] = 0;
            model_fault[current] = 1'b1;
            taken_flag = 1'b0;
            taken_recheck = 1'b0;
            taken_force = 1'b0;
            if (!ovr_fault) fail("overrange limit reached without a fault");
            fault_total++;
          end else if (ovr_fault) begin
            fail("fault before the overrange limit");
          end
        end else begin
          ovr_count[current] = 0;
          if (ovr_fault) fail("fault on an abort that was not an overrange");
        end
        if (model_fault[current]) begin
          held_flag[BASE+current]    = 1'b0;
          held_recheck[BASE+current] = 1'b0;
          held_force[BASE+current]   = 1'b0;
        end
        // a verdict recheck comes back as a flag that needs credit
        held_flag[BASE+current] |= taken_flag | taken_recheck;
        held_force[BASE+current] |= taken_force;
        sw_state = SW_IDLE;
      end else if (cap_abort || abort || ovr_fault || renew || renew_ovr) begin
        fail("abort without a condition");
      end

      if (sw_state == SW_CAPTURE) begin
        if (abort_condition(overrange)) begin
          abort_ovr = overrange;
          sw_state  = SW_ABORT;
        end else if (cycle - start_cycle == start_delay + CAP_LEN - 1) begin
          sw_state = SW_TAIL;
        end
      end else if (sw_state == SW_TAIL) begin
        if (cap_done) begin
          captured[BASE+current] = !pick_was_recheck;
          stamp[current] = ++sequence_number;
          ovr_count[current] = 0;
          retries[current] = 0;
          done_total++;
          sw_state   = SW_IDLE;
          idle_ready = cycle + 1;
        end
      end else if (sw_state == SW_IDLE && obs_en && !pick) begin
        fail("enable high while idle");
      end

      // flags and state bits
      for (int i = 0; i < COUNT; i++) begin
        if (in_flight[BASE+i] != model_flight[i])
          fail($sformatf("in flight %0d is %b", BASE + i, in_flight[BASE+i]));
        if (faulted[BASE+i] != model_fault[i])
          fail($sformatf("faulted %0d is %b", BASE + i, faulted[BASE+i]));
      end
      for (int i = 0; i < NUM_CHAINS; i++) begin
        if ((i < BASE || i >= BASE + COUNT) && (in_flight[i] || faulted[i]))
          fail("state bit outside the served chains");
      end

      enable_prev = enable;
      elig_prev   = elig & ~paused;
      if (cancel[BASE+current]) begin
        taken_flag    = 1'b0;
        taken_recheck = 1'b0;
        taken_force   = 1'b0;
      end
      flag_prev    = (held_flag | flag | (recheck & ~captured_before)) & ~cancel;
      recheck_prev = (held_recheck | (recheck & captured_before)) & ~cancel;
      force_prev   = (held_force | force_pick) & ~cancel;
      held_flag    = flag_prev;
      held_recheck = recheck_prev;
      held_force   = force_prev;
      captured     = captured & ~(recheck & captured_before);
      share_prev   = share;

      // releases and the clears that the guard has taken act in the next cycle
      for (int i = 0; i < COUNT; i++) begin
        if (release_chain[BASE+i]) begin
          model_flight[i]  = 1'b0;
          captured[BASE+i] = 1'b0;
        end
        if (clear_fault[BASE+i]) begin
          model_fault[i] = 1'b0;
          ovr_count[i]   = 0;
        end
      end
    end
  end

  // a pick must come soon once the switch is idle and some chain is eligible
  int waiting;
  always @(posedge clk) begin
    bit priority_class;
    bit recheck_class;
    if (!rst_n || sw_state != SW_IDLE || obs_en) begin
      waiting <= 0;
    end else if (expected_pick(1'b0, priority_class, recheck_class) >= 0 && !pick) begin
      waiting <= waiting + 1;
      if (waiting == PICK_WAIT) fail("no pick although a chain is eligible");
    end else begin
      waiting <= 0;
    end
  end

  // pick bound over each wait of a chain, P = (1 + T) N + ceil(N / SHARE) picks that are not
  // verdict rechecks, with N the chains eligible in some cycle of the wait and SHARE its smallest
  // setting
  int             bound_picks  [COUNT];
  bit             bound_waiting[COUNT];
  bit [COUNT-1:0] bound_seen   [COUNT];
  int             bound_share  [COUNT];
  int             bound_worst;
  int             bound_checks;

  always @(posedge clk) begin
    logic [COUNT-1:0] now_elig;
    int number;
    int limit;
    int bound;
    for (int i = 0; i < COUNT; i++) begin
      now_elig[i] = enable && elig[BASE+i] && !paused[BASE+i] && !in_flight[BASE+i] &&
          !faulted[BASE+i];
    end
    limit = (share == 0) ? 1 : int'(share);
    for (int i = 0; i < COUNT; i++) begin
      if (!rst_n || !bound_waiting[i]) begin
        bound_picks[i] = 0;
        bound_seen[i]  = '0;
        bound_share[i] = limit;
      end else if (pick && event_chain != 6'(BASE + i) && !u_dut.recheck_pick_reg) begin
        bound_picks[i]++;
      end
      if (rst_n && now_elig[i]) begin
        bound_seen[i] |= now_elig;
        if (limit < bound_share[i]) bound_share[i] = limit;
        number = $countones(bound_seen[i]);
        bound  = (1 + RETRY) * number + (number + bound_share[i] - 1) / bound_share[i];
        bound_checks++;
        if (bound_picks[i] + 1 > bound) begin
          fail($sformatf(
               "chain %0d waits past %0d picks, N %0d, share %0d",
               BASE + i,
               bound,
               number,
               bound_share[i]
               ));
        end
        if (bound_picks[i] + 1 - bound > bound_worst) bound_worst = bound_picks[i] + 1 - bound;
      end
      bound_waiting[i] = rst_n && now_elig[i];
    end
  end

  // recheck bound over each wait of a flagged chain while no lower chain of the input holds a
  // flag, P_r = (1 + T) (SHARE + L + 1) + 1 with L the other chains whose abort count is not zero
  // when the wait starts and SHARE its largest setting
  localparam int RETRY_W = $clog2(RETRY + 1);

  int recheck_picks  [COUNT];
  bit recheck_waiting[COUNT];
  int recheck_left   [COUNT];
  int recheck_share  [COUNT];
  int recheck_checks;
  int recheck_worst;

  // a held verdict recheck is picked within P_r = 2 picks while no lower chain holds one
  int verdict_picks  [COUNT];
  bit verdict_waiting[COUNT];
  int verdict_checks;

  always @(posedge clk) begin
    logic [COUNT-1:0] held;
    bit lower;
    bit waits;
    held = (u_dut.recheck_hold_reg | (recheck[BASE+:COUNT] & u_dut.captured_reg)) &
        ~cancel[BASE+:COUNT];
    lower = 1'b0;
    for (int i = 0; i < COUNT; i++) begin
      waits = rst_n && held[i] && !lower && enable && elig[BASE+i] && !paused[BASE+i] &&
          !in_flight[BASE+i] && !faulted[BASE+i];
      lower |= held[i];
      if (!verdict_waiting[i]) begin
        verdict_picks[i] = 0;
      end else if (pick && event_chain != 6'(BASE + i)) begin
        verdict_picks[i]++;
      end
      if (waits) begin
        verdict_checks++;
        if (verdict_picks[i] > 1) begin
          fail($sformatf("verdict recheck of %0d waits %0d picks", BASE + i, verdict_picks[i]));
        end
      end
      verdict_waiting[i] = waits;
    end
  end

  always @(posedge clk) begin
    logic [COUNT-1:0] flagged;
    logic [COUNT-1:0] now_elig;
    bit lower;
    bit waits;
    int limit;
    int bound;
    flagged = (u_dut.flag_hold_reg | u_dut.recheck_hold_reg | flag[BASE+:COUNT] |
               recheck[BASE+:COUNT]) & ~cancel[BASE+:COUNT];
    limit = (share == 0) ? 1 : int'(share);
    for (int i = 0; i < COUNT; i++) begin
      now_elig[i] = enable && elig[BASE+i] && !paused[BASE+i] && !in_flight[BASE+i] &&
          !faulted[BASE+i];
    end
    lower = 1'b0;
    for (int i = 0; i < COUNT; i++) begin
      waits = rst_n && now_elig[i] && flagged[i] && !lower;
      lower |= flagged[i];
      if (!recheck_waiting[i]) begin
        recheck_picks[i] = 0;
        recheck_left[i]  = 0;
        recheck_share[i] = limit;
        for (int j = 0; j < COUNT; j++) begin
          if (j != i && u_dut.retry_reg[j*RETRY_W+:RETRY_W] != '0) recheck_left[i]++;
        end
      end else if (pick && event_chain != 6'(BASE + i) && !u_dut.recheck_pick_reg) begin
        recheck_picks[i]++;
      end
      if (waits) begin
        if (limit > recheck_share[i]) recheck_share[i] = limit;
        bound = (1 + RETRY) * (recheck_share[i] + recheck_left[i] + 1);
        recheck_checks++;
        if (recheck_picks[i] > bound) begin
          fail($sformatf(
               "flagged chain %0d waits past %0d picks, SHARE %0d, L %0d",
               BASE + i,
               bound,
               recheck_share[i],
               recheck_left[i]
               ));
        end
        if (recheck_picks[i] - bound > recheck_worst) recheck_worst = recheck_picks[i] - bound;
      end
      recheck_waiting[i] = waits;
    end
  end

  // stimulus helpers
  task automatic step(input int count = 1);
    repeat (count) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic wait_pick(output int chain);
    int limit;
    limit = 0;
    while (!pick) begin
      step();
      if (++limit > 2000 + int'(settle)) begin
        fail("timeout waiting for a pick");
        chain = -1;
        return;
      end
    end
    chain = int'(event_chain);
  endtask

  task automatic wait_start();
    int limit;
    limit = 0;
    while (!cap_start) begin
      step();
      if (++limit > 70000) begin
        fail("timeout waiting for a start");
        return;
      end
    end
  endtask

  task automatic wait_idle();
    int limit;
    limit = 0;
    while (sw_state != SW_IDLE || obs_en) begin
      step();
      if (++limit > 70000) begin
        fail("timeout waiting for the end of a capture");
        return;
      end
    end
  endtask

  task automatic release_local(input int local_index);
    release_chain[BASE+local_index] = 1'b1;
    step();
    release_chain = '0;
  endtask

  task automatic pulse_flag(input int chain);
    flag[chain] = 1'b1;
    step();
    flag[chain] = 1'b0;
  endtask

  task automatic pulse_recheck(input int chain);
    recheck[chain] = 1'b1;
    step();
    recheck[chain] = 1'b0;
  endtask

  // one capture of the next pick to its end with the scheduler held off after its start, so
  // that the chain stays in flight and nothing else is picked
  task automatic capture_held(output int chain);
    wait_pick(chain);
    wait_start();
    enable = 1'b0;
    wait_idle();
  endtask

  task automatic pulse_force(input int chain);
    force_pick[chain] = 1'b1;
    step();
    force_pick[chain] = 1'b0;
  endtask

  // one picked capture to its end and the release of its chain, not the given one
  task automatic run_other(input int avoid, input string text);
    int chain;
    wait_pick(chain);
    if (chain == avoid) fail(text);
    wait_start();
    wait_idle();
    release_local(chain - BASE);
  endtask

  task automatic release_all();
    for (int i = 0; i < COUNT; i++) release_chain[BASE+i] = model_flight[i];
    step();
    release_chain = '0;
  endtask

  // run captures to completion, releasing each chain after its capture
  task automatic run_plain(input int captures, input bit release_each);
    int chain;
    for (int n = 0; n < captures; n++) begin
      wait_pick(chain);
      if (chain < 0) return;
      flag[chain] = 1'b0;
      force_pick[chain] = 1'b0;
      wait_start();
      step($urandom_range(CAP_LEN - 1, 1));
      wait_idle();
      if (release_each) release_local(chain - BASE);
    end
  endtask

  // one picked capture ended by an abort cause at a cycle offset from the start
  task automatic abort_pick(input string cause, input int offset, output int chain);
    wait_pick(chain);
    flag[chain] = 1'b0;
    force_pick[chain] = 1'b0;
    wait_start();
    step(offset);
    case (cause)
      "gate": dl_gate = 1'b0;
      "live": cap_live = 1'b0;
      "commit": cap_commit = 1'b1;
      "roles": cap_roles = 1'b1;
      "overrange": obs_data = {FULL_POS, 16'h0004};
      default: fail("unknown cause");
    endcase
    step();
    dl_gate = 1'b1;
    cap_live = 1'b1;
    cap_commit = 1'b0;
    cap_roles = 1'b0;
    obs_data = 32'h0100_0200;
    wait_idle();
  endtask

  // a chain that aborts with the given causes in a row, picked again until its renewal
  task automatic abort_run(input string causes[$], output int chain);
    int again;
    abort_pick(causes[0], 3, chain);
    for (int n = 1; n < causes.size(); n++) begin
      abort_pick(causes[n], 3, again);
      if (again != chain)
        fail($sformatf("%s: chain %0d not picked again, %0d was", causes[n], chain, again));
    end
  endtask

  // the renewed chain is the youngest, so the other chains go first
  task automatic expect_youngest(input int chain, input int others = COUNT - 1);
    int other;
    for (int n = 0; n < others; n++) begin
      wait_pick(other);
      if (other == chain) fail($sformatf("renewed chain %0d picked before the others", chain));
      wait_start();
      wait_idle();
      release_local(other - BASE);
    end
  endtask

  // clear a fault while another chain captures, so that the pipelined pick cannot race the clear
  task automatic clear_in_capture(input int chain);
    int other;
    wait_pick(other);
    wait_start();
    clear_fault[chain] = 1'b1;
    step();
    clear_fault = '0;
    wait_idle();
    release_local(other - BASE);
  endtask

  // release and clear every chain and drop every held request with the scheduler held off, so
  // that no pick goes unseen
  task automatic restart_all();
    enable = 1'b0;
    release_all();
    for (int i = 0; i < COUNT; i++) clear_fault[BASE+i] = model_fault[i];
    cancel = '1;
    step();
    clear_fault = '0;
    cancel = '0;
    step(2);
    enable = 1'b1;
  endtask

  // inject one abort cause at a cycle offset from the start and check that the chain comes back
  task automatic abort_case(input string cause, input int offset);
    int chain;
    int again;
    int aborts_before;
    int done_before;
    aborts_before = abort_total;
    done_before   = done_total;
    wait_pick(chain);
    wait_start();
    step(offset);
    case (cause)
      "gate": dl_gate = 1'b0;
      "live": cap_live = 1'b0;
      "commit": cap_commit = 1'b1;
      "roles": cap_roles = 1'b1;
      "overrange": obs_data = {16'h1234, FULL_NEG};
      default: fail("unknown cause");
    endcase
    step();
    dl_gate = 1'b1;
    cap_live = 1'b1;
    cap_commit = 1'b0;
    cap_roles = 1'b0;
    obs_data = 32'h0100_0200;
    wait_idle();
    if (cause == "overrange" && offset < cdelay) begin
      if (abort_total != aborts_before || done_total != done_before + 1) begin
        fail("overrange before the observation window ended the capture");
      end
      release_local(chain - BASE);
      return;
    end
    if (abort_total != aborts_before + 1) fail($sformatf("no abort on %s at +%0d", cause, offset));
    if (in_flight[chain]) fail($sformatf("%s: aborted chain still in flight", cause));
    wait_pick(again);
    if (again != chain)
      fail($sformatf("%s: chain %0d not requeued with its age, %0d picked", cause, chain, again));
    wait_start();
    wait_idle();
    release_local(chain - BASE);
  endtask

  initial begin
    int chain;
    int other;
    int first;
    int done_before;
    int abort_before;
    int renew_before;
    string causes[$];
    causes = '{"gate", "live", "commit", "roles", "overrange"};
    rst_n = 1'b0;
    enable = 1'b0;
    share = 5'd16;
    ovr_limit = 4'd4;
    settle = 16'd20;
    cdelay = 8'd10;
    elig = '0;
    flag = '0;
    recheck = '0;
    force_pick = '0;
    release_chain = '0;
    clear_fault = '0;
    cancel = '0;
    paused = '0;
    dl_gate = 1'b1;
    obs_data = 32'h0100_0200;
    cap_live = 1'b1;
    cap_commit = 1'b0;
    cap_roles = 1'b0;
    export_lock = 1'b0;
    hold_cycles = 5;
    sequence_number = 0;
    share_count = 31;
    bound_worst = -1000;
    recheck_worst = -1000;
    foreach (stamp[i]) begin
      stamp[i] = 0;
      model_flight[i] = 1'b0;
      model_fault[i] = 1'b0;
      ovr_count[i] = 0;
      retries[i] = 0;
    end
    step(5);
    rst_n = 1'b1;
    step(5);

    // nothing is picked while the scheduler is disabled
    elig = '1;
    step(50);
    if (picks_total != 0) fail("pick while disabled");

    // oldest first in chain order, then a chain left in flight is skipped until released
    enable = 1'b1;
    run_plain(COUNT, 1'b1);
    for (int i = 0; i < COUNT; i++) begin
      if (pick_log[i] != BASE + i) fail($sformatf("pick %0d was %0d", i, pick_log[i]));
    end
    run_plain(2, 1'b0);
    run_plain(COUNT - 2, 1'b1);
    if (!in_flight[BASE] || !in_flight[BASE+1]) fail("chains without release left flight");
    release_local(0);
    release_local(1);
    run_plain(COUNT, 1'b1);

    // settle counted from the rise, delayed start on a low gate and a taken buffer
    settle = 16'd300;
    wait_pick(chain);
    dl_gate = 1'b0;
    step(400);
    if (cap_start || sw_state == SW_CAPTURE) fail("capture started with the gate low");
    dl_gate = 1'b1;
    wait_idle();
    release_local(chain - BASE);
    settle = 16'd0;
    wait_pick(chain);
    export_lock = 1'b1;
    step(200);
    if (sw_state == SW_CAPTURE) fail("capture started while the buffer was taken");
    export_lock = 1'b0;
    wait_idle();
    release_local(chain - BASE);
    settle = 16'd1;
    run_plain(3, 1'b1);
    settle = 16'd37;
    hold_cycles = 300;
    run_plain(3, 1'b1);
    hold_cycles = 5;

    // flagged and forced picks share one pick in every SHARE oldest picks
    share = 5'd2;
    step();
    flag[BASE+COUNT-1] = 1'b1;
    flag[BASE+COUNT-2] = 1'b1;
    force_pick[BASE+1] = 1'b1;
    first = priority_picks;
    run_plain(9, 1'b1);
    if (priority_picks - first < 2 || priority_picks - first > 3) begin
      fail($sformatf("%0d priority picks in 9 with share 2", priority_picks - first));
    end
    share = 5'd0;
    force_pick[BASE+2] = 1'b1;
    force_pick[BASE+3] = 1'b1;
    run_plain(4, 1'b1);
    share = 5'd16;
    flag = '0;
    force_pick = '0;

    // every abort cause, the chain keeps its age and is picked again
    abort_case("gate", 5);
    abort_case("gate", 1);
    abort_case("live", 0);
    abort_case("live", 2000);
    abort_case("commit", 100);
    abort_case("roles", CAP_LEN + 9);
    cdelay = 8'd255;
    abort_case("overrange", 255);
    abort_case("overrange", 255 + CAP_LEN - 1);
    done_before = done_total;
    abort_case("overrange", 100);
    abort_case("gate", 255 + CAP_LEN - 1);
    cdelay = 8'd0;
    abort_case("overrange", 0);

    // overrange faults a chain after the limit in a row, a clear brings it back
    ovr_limit = 4'd2;
    abort_before = fault_total;
    wait_pick(chain);
    wait_start();
    step(50);
    obs_data = {FULL_POS, 16'h0001};
    step();
    obs_data = 32'h0100_0200;
    wait_idle();
    wait_pick(first);
    if (first != chain) fail("overrange abort not requeued");
    wait_start();
    step(50);
    obs_data = {FULL_POS, 16'h0001};
    step();
    obs_data = 32'h0100_0200;
    wait_idle();
    if (fault_total != abort_before + 1) fail("no fault after two overrange aborts in a row");
    if (!faulted[chain]) fail("faulted chain not reported");
    run_plain(COUNT - 1, 1'b1);
    if (pick_log[$] == chain) fail("faulted chain picked");

    // The guard passes on only the clears it takes, so a faulted chain stays out until one
    // comes, and the fault drops in the cycle after it.
    wait_pick(other);
    wait_start();
    step(10);
    if (!faulted[chain]) fail("fault dropped without a clear");
    wait_idle();
    release_local(other - BASE);
    wait_pick(other);
    if (other == chain) fail("faulted chain picked without a clear");
    wait_start();
    clear_fault[chain] = 1'b1;
    step();
    clear_fault = '0;
    if (faulted[chain]) fail("clear not taken in the cycle after it");
    wait_idle();
    release_local(other - BASE);
    wait_pick(first);
    if (first != chain) fail("cleared chain is not the oldest pick");
    wait_start();
    wait_idle();
    release_local(chain - BASE);
    ovr_limit = 4'd4;

    // three aborts in a row renew the age, for every cause
    ovr_limit = 4'd8;
    cdelay = 8'd0;
    foreach (causes[i]) begin
      renew_before = renew_total;
      abort_run('{causes[i], causes[i], causes[i]}, chain);
      if (renew_total != renew_before + 1)
        fail($sformatf("%s: no renewal at the third abort", causes[i]));
      expect_youngest(chain);
    end

    // the overrange mark follows the count after the renewing abort
    renew_before = renew_ovr_total;
    abort_run('{"overrange", "overrange", "gate"}, chain);
    if (renew_ovr_total != renew_before) fail("renewal after a gate abort marked as overrange");
    abort_run('{"commit", "roles", "overrange"}, chain);
    if (renew_ovr_total != renew_before + 1) fail("renewal on an overrange not marked");
    abort_run('{"live", "overrange", "overrange"}, chain);
    if (renew_ovr_total != renew_before + 2) fail("renewal on overrange not marked");

    // a completed capture restarts the abort count
    renew_before = renew_total;
    abort_run('{"gate", "gate"}, chain);
    wait_pick(first);
    if (first != chain) fail("chain with two aborts not picked again");
    wait_start();
    wait_idle();
    release_local(chain - BASE);
    run_plain(COUNT - 1, 1'b1);
    abort_run('{"gate", "gate"}, first);
    if (first != chain) fail("chain not the oldest after a full sweep");
    if (renew_total != renew_before) fail("renewal after a completed capture restarted the count");
    abort_pick("live", 3, first);
    if (renew_total != renew_before + 1) fail("no renewal at the third abort after a completion");

    // overrange limit below T + 1: the fault comes first, and the abort count survives the clear
    ovr_limit = 4'd2;
    abort_before = fault_total;
    renew_before = renew_total;
    abort_run('{"overrange", "overrange"}, chain);
    if (fault_total != abort_before + 1 || !faulted[chain])
      fail("limit 2: no fault at the second overrange");
    if (renew_total != renew_before) fail("limit 2: renewal before the third abort");
    clear_in_capture(chain);
    abort_pick("gate", 3, first);
    if (first != chain) fail("limit 2: cleared chain lost its age");
    if (renew_total != renew_before + 1) fail("limit 2: no renewal at the third abort in a row");
    expect_youngest(chain);

    // overrange limit at T + 1: fault and renewal together
    ovr_limit = 4'd3;
    abort_before = fault_total;
    renew_before = renew_ovr_total;
    abort_run('{"overrange", "overrange", "overrange"}, chain);
    if (fault_total != abort_before + 1 || !faulted[chain])
      fail("limit 3: no fault at the third overrange");
    if (renew_ovr_total != renew_before + 1) fail("limit 3: no overrange renewal with the fault");
    clear_in_capture(chain);
    expect_youngest(chain, COUNT - 2);
    wait_pick(first);
    if (first != chain) fail("limit 3: cleared chain not picked after the sweep");
    wait_start();
    wait_idle();
    release_local(chain - BASE);

    // overrange limit above T + 1: the count carries across the renewal
    ovr_limit = 4'd4;
    abort_before = fault_total;
    renew_before = renew_ovr_total;
    abort_run('{"overrange", "overrange", "overrange"}, chain);
    if (fault_total != abort_before) fail("limit 4: fault before the limit");
    if (renew_ovr_total != renew_before + 1) fail("limit 4: no overrange renewal");
    expect_youngest(chain);
    abort_pick("overrange", 3, first);
    if (first != chain) fail("limit 4: renewed chain not picked after the sweep");
    if (fault_total != abort_before + 1 || !faulted[chain])
      fail("limit 4: overrange count not carried");
    clear_in_capture(chain);
    ovr_limit = 4'd4;

    // share 1 with every capture aborting and every renewed chain flagged: the youngest chain
    // waits behind all retries of the older ones and a flagged pick after each
    share = 5'd1;
    ovr_limit = 4'd15;
    first = 0;
    for (int i = 1; i < COUNT; i++) begin
      if (stamp[i] >= stamp[first]) first = i;
    end
    renew_before = picks_total;
    cap_live = 1'b0;
    forever begin
      abort_before = renew_total;
      wait_pick(chain);
      if (chain < 0 || chain == BASE + first) break;
      step();
      wait_idle();
      if (renew_total != abort_before) flag[chain] = 1'b1;
    end
    step();
    wait_idle();
    cap_live = 1'b1;
    flag = '0;
    $display("youngest chain picked at pick %0d of its wait, bound %0d",
             picks_total - renew_before, (2 + RETRY) * COUNT);
    if (picks_total - renew_before > (2 + RETRY) * COUNT)
      fail("youngest chain waited past the bound");
    restart_all();

    // a flag raised while the chain is not eligible is held, and the chain is passed over until
    // it is eligible again, then picked ahead of older chains. Completed captures first bring
    // every abort count back to zero, so each oldest pick earns its share credit.
    run_plain(COUNT, 1'b1);
    first = pick_log[$] - BASE;
    paused[BASE+first] = 1'b1;
    share = 5'd1;
    pulse_flag(BASE + first);
    run_other(BASE + first, "chain picked while not eligible");
    wait_pick(chain);
    if (chain == BASE + first) fail("chain picked while not eligible");
    wait_start();
    paused = '0;
    wait_idle();
    release_local(chain - BASE);
    wait_pick(chain);
    if (chain != BASE + first)
      fail($sformatf("held flag of %0d lost while not eligible, %0d picked", BASE + first, chain));
    wait_start();

    // a force written while the chain is in flight is held until it is picked again
    pulse_force(chain);
    first = chain;
    wait_idle();
    wait_pick(chain);
    if (chain == first) fail("chain picked while in flight");
    release_local(first - BASE);
    wait_start();
    wait_idle();
    release_local(chain - BASE);
    wait_pick(chain);
    if (chain != first)
      fail($sformatf("held force of %0d lost in flight, %0d picked", first, chain));

    // a flag held after a priority pick waits for SHARE oldest picks that earn credit
    share = 5'd2;
    wait_start();
    pulse_flag(first);
    wait_idle();
    run_other(first, "flagged chain picked in flight");
    release_local(first - BASE);
    run_other(first, "flagged chain picked ahead of the share credit");
    wait_pick(chain);
    if (chain != first)
      fail($sformatf("held flag of %0d not picked after two credits, %0d picked", first, chain));
    wait_start();

    // a cancel drops the held request, so the chain waits for its age
    pulse_force(first);
    cancel[first] = 1'b1;
    step();
    cancel = '0;
    wait_idle();
    release_local(first - BASE);
    for (int n = 0; n < COUNT - 1; n++) run_other(first, "cancelled force picked");

    // an aborted pick gives back the flag it ended
    share = 5'd1;
    run_plain(COUNT, 1'b1);
    first = pick_log[$];
    pulse_flag(first);
    abort_pick("gate", 3, chain);
    if (chain != first) fail($sformatf("flagged chain %0d not picked, %0d was", first, chain));
    run_other(first, "aborted chain picked again before the share credit");
    wait_pick(chain);
    if (chain != first) fail($sformatf("flag of aborted chain %0d lost, %0d picked", first, chain));
    wait_start();
    wait_idle();
    release_local(chain - BASE);
    share = 5'd16;
    restart_all();

    // A verdict recheck on the capture of an oldest pick is picked without share credit and
    // leaves the credit as it was. One raised on the capture of that recheck needs credit.
    run_plain(COUNT, 1'b1);
    share = 5'd1;
    first = pick_log[$];
    pulse_flag(first);
    wait_pick(chain);
    if (chain != first) fail($sformatf("flagged chain %0d not picked, %0d was", first, chain));
    wait_start();
    wait_idle();
    release_local(chain - BASE);
    share = 5'd2;
    capture_held(first);
    abort_before = priority_picks;
    done_before  = verdict_total;
    pulse_recheck(first);
    release_local(first - BASE);
    enable = 1'b1;
    wait_pick(chain);
    if (chain != first)
      fail($sformatf("verdict recheck of %0d waited for credit, %0d picked", first, chain));
    wait_start();
    if (verdict_total != done_before + 1 || priority_picks != abort_before)
      fail("verdict recheck not taken in its own class");
    enable = 1'b0;
    wait_idle();
    pulse_recheck(first);
    release_local(first - BASE);
    enable = 1'b1;
    run_other(first, "recheck on the capture of a verdict recheck picked without credit");
    wait_pick(chain);
    if (chain != first)
      fail($sformatf("flag of %0d not picked with the credit, %0d picked", first, chain));
    wait_start();
    if (priority_picks != abort_before + 1) fail("second recheck not taken as a flagged pick");
    wait_idle();
    release_local(chain - BASE);

    // with credit at hand a verdict recheck still goes ahead of a lower chain's rollback flag,
    // which then takes the credit
    share = 5'd1;
    capture_held(first);
    other = (first == BASE) ? BASE + 1 : BASE;
    pulse_flag(other);
    pulse_recheck(first);
    release_local(first - BASE);
    enable = 1'b1;
    wait_pick(chain);
    if (chain != first)
      fail($sformatf("verdict recheck of %0d behind a flag, %0d picked", first, chain));
    wait_start();
    wait_idle();
    release_local(chain - BASE);
    wait_pick(chain);
    if (chain != other)
      fail($sformatf("rollback flag of %0d not picked with the credit, %0d picked", other, chain));
    wait_start();
    wait_idle();
    release_local(chain - BASE);

    // a rollback flag waits for SHARE oldest picks that earn credit
    share = 5'd2;
    first = other;
    pulse_flag(first);
    run_other(first, "rollback flag picked ahead of the share credit");
    run_other(first, "rollback flag picked ahead of the share credit");
    wait_pick(chain);
    if (chain != first)
      fail($sformatf("rollback flag of %0d not picked after two credits, %0d picked", first, chain
           ));
    wait_start();
    wait_idle();
    release_local(chain - BASE);

    // an aborted verdict recheck comes back as a flag that needs credit
    share = 5'd16;
    capture_held(first);
    pulse_recheck(first);
    release_local(first - BASE);
    enable = 1'b1;
    abort_pick("gate", 3, chain);
    if (chain != first) fail($sformatf("verdict recheck of %0d not picked, %0d was", first, chain));
    if (u_dut.flag_hold_reg[first-BASE] !== 1'b1 || u_dut.recheck_hold_reg[first-BASE] !== 1'b0)
      fail("aborted verdict recheck not given back as a flag");
    run_other(first, "aborted verdict recheck picked again without credit");
    restart_all();

    // random aborts, flags, forces, cancels, shares and pauses under the pick bound
    for (int n = 0; n < RANDOM_PICKS; n++) begin
      cancel = '0;
      if ($urandom_range(7) == 0) paused[BASE+$urandom_range(COUNT-1)] ^= 1'b1;
      if ($urandom_range(7) == 0) cancel[BASE+$urandom_range(COUNT-1)] = 1'b1;
      first = 0;
      for (int i = 0; i < COUNT; i++) first += candidate(i, 1'b0);
      if (first == 0) begin
        paused = '0;
        restart_all();
      end
      if ($urandom_range(7) == 0) flag[BASE+$urandom_range(COUNT-1)] = 1'b1;
      if ($urandom_range(7) == 0) force_pick[BASE+$urandom_range(COUNT-1)] = 1'b1;
      if ($urandom_range(15) == 0) share = 5'($urandom_range(3));
      if ($urandom_range(3) == 0) ovr_limit = 4'($urandom_range(8, 2));
      if ($urandom_range(99) < 80) begin
        abort_pick(causes[$urandom_range(causes.size()-1)], $urandom_range(20), chain);
      end else begin
        wait_pick(chain);
        flag[chain] = 1'b0;
        force_pick[chain] = 1'b0;
        wait_start();
        wait_idle();
        if ($urandom_range(2) == 0) pulse_recheck(chain);
        if ($urandom_range(1) == 0) release_local(chain - BASE);
      end
      if ($urandom_range(7) == 0) restart_all();
    end
    flag = '0;
    force_pick = '0;
    cancel = '0;
    paused = '0;
    share = 5'd16;
    ovr_limit = 4'd4;
    restart_all();
    if (bound_checks == 0) fail("pick bound never judged");
    if (recheck_checks == 0) fail("recheck bound never judged");
    if (verdict_checks == 0) fail("verdict recheck bound never judged");

    // disabling the scheduler lets a running capture complete and stops picks
    wait_pick(chain);
    wait_start();
    step(100);
    enable = 1'b0;
    done_before = done_total;
    wait_idle();
    if (done_total != done_before + 1)
      fail("capture did not complete after the scheduler was disabled");
    release_local(chain - BASE);
    first = picks_total;
    step(200);
    if (picks_total != first) fail("pick while disabled");
    enable = 1'b1;
    run_plain(COUNT, 1'b1);

    release_all();
    step(20);
    $display("%0d verdict rechecks", verdict_total);
    $display("%0d picks, %0d priority, %0d completed, %0d aborts, %0d faults, %0d renewals",
             picks_total, priority_picks, done_total, abort_total, fault_total, renew_total);
    $display("recheck bound judged %0d times, closest wait %0d picks from the bound",
             recheck_checks, -recheck_worst);
    $display("pick bound judged %0d times, closest wait %0d picks from the bound", bound_checks,
             -bound_worst);
    if (errors != 0) begin
      $error("%0d errors", errors);
    end else begin
      $display("PASS");
    end
    $finish;
  end

  initial begin
    #100_000_000;
    $error("timeout");
    $finish;
  end

endmodule
