`include "gd_defs.vh"

module tb_gd_bank;

  localparam int NUM_BRANCH = `GD_NUM_BRANCH;
  localparam int ENTRIES = `GD_LUT_ENTRIES;
  localparam int RANDOM_CYCLES = 200000;

  localparam bit [1:0] EMPTY = `GD_SHADOW_EMPTY;
  localparam bit [1:0] BUILDING = `GD_SHADOW_BUILDING;
  localparam bit [1:0] READY = `GD_SHADOW_READY;

  typedef struct {
    bit rst_n;
    bit rd_en;
    bit rd_bnd;
    bit [5:0] rd_idx[NUM_BRANCH];
    bit build_start;
    bit [7:0] build_gen;
    bit build_check;
    bit wr_en;
    bit [3:0] wr_branch;
    bit [5:0] wr_entry;
    bit [63:0] wr_data;
    bit build_done;
    bit rollback_req;
    bit [7:0] rollback_gen;
    bit judge;
    bit [7:0] judge_gen;
    bit invalidate;
  } bank_in_t;

  typedef struct {
    logic [63:0] rd_data[NUM_BRANCH];
    bit rd_check;
    bit rd_valid;
    bit [7:0] rd_gen;
    bit started;
    bit refused;
    bit start_stale;
    bit abort;
    bit rb_ack;
    bit rb_refused;
    bit swap;
    bit rb_done;
    bit stale;
    bit [1:0] active;
    bit [1:0] shadow;
    bit [1:0] last_good;
    bit [2:0] valid;
    bit judged;
    bit [1:0] state;
    bit pending;
    bit [7:0] gen;
  } bank_out_t;

  // role table as the interface specification describes it, one cycle at a time
  class bank_model;
    bit [1:0] active;
    bit [1:0] shadow;
    bit [1:0] last_good;
    bit active_valid;
    bit shadow_valid;
    bit last_good_valid;
    bit judged;
    bit [1:0] state;
    bit pending;
    bit [7:0] gen;
    bit start_wait;
    bit [7:0] start_gen;
    bit start_check;
    // every input but the read side reaches the table one cycle after the port
    bank_in_t held;
    logic [63:0] mem[3][NUM_BRANCH][ENTRIES];
    bank_out_t out;

    // event counts
    int swaps_to_last_good;
    int swaps_keeping_last_good;
    int rollbacks;
    int rb_refusals;
    int aborts;
    int deferred_starts;
    int start_refusals;
    int stale_starts;
    int replaced_ready;
    int invalidations;
    int dropped_writes;
    int stale_judges;
    int stale_rollbacks;
    int judges_taken;

    function new();
      foreach (mem[bank, branch, entry]) mem[bank][branch][entry] = 'x;
      reset();
      out.rd_check = 1'b0;
    endfunction

    function void reset();
      active = 2'd0;
      shadow = 2'd1;
      last_good = 2'd2;
      active_valid = 1'b0;
      shadow_valid = 1'b0;
      last_good_valid = 1'b0;
      judged = 1'b0;
      state = EMPTY;
      pending = 1'b0;
      gen = 8'd0;
      start_wait = 1'b0;
      start_check = 1'b0;
      held = '{default: 0};
    endfunction

    function void step(bank_in_t port);
      bank_in_t in;
      bit boundary;
      bit building;
      bit accepted;
      bit abort;
      bit started;
      bit [1:0] old_active;

      out.rd_check = 1'b0;
      out.rd_valid = 1'b0;
      out.rd_gen = 8'd0;
      out.started = 1'b0;
      out.refused = 1'b0;
      out.start_stale = 1'b0;
      out.abort = 1'b0;
      out.rb_ack = 1'b0;
      out.rb_refused = 1'b0;
      out.swap = 1'b0;
      out.rb_done = 1'b0;
      out.stale = 1'b0;

      // read side from the port, the rest from the input stage
      in = held;
      in.rst_n = port.rst_n;
      in.rd_en = port.rd_en;
      in.rd_bnd = port.rd_bnd;
      in.rd_idx = port.rd_idx;

      if (!in.rst_n) begin
        reset();
      end else begin
        held = port;
        boundary = in.rd_en && in.rd_bnd;
        building = (state == BUILDING);
        accepted = 1'b0;
        started = 1'b0;

        // boundary event, seen by the read that carries the boundary
        if (boundary && pending) begin
          old_active = active;
          active = last_good;
          last_good = old_active;
          active_valid = 1'b1;
          shadow_valid = 1'b0;
          last_good_valid = 1'b0;
          judged = 1'b1;
          state = EMPTY;
          pending = 1'b0;
          gen++;
          out.rb_done = 1'b1;
          rollbacks++;
        end else if (boundary && state == READY) begin
          old_active = active;
          if (active_valid && judged) begin
            active = shadow;
            shadow = last_good;
            last_good = old_active;
            last_good_valid = 1'b1;
            swaps_to_last_good++;
          end else begin
            active = shadow;
            shadow = old_active;
            swaps_keeping_last_good++;
          end
          active_valid = 1'b1;
          shadow_valid = 1'b0;
          judged = 1'b0;
          state = EMPTY;
          gen++;
          out.swap = 1'b1;
        end

        // read
        if (in.rd_en) begin
          for (int b = 0; b < NUM_BRANCH; b++) begin
            out.rd_data[b] = mem[active][b][in.rd_idx[b]];
          end
          out.rd_check = 1'b1;
          out.rd_valid = active_valid;
          out.rd_gen   = gen;
        end

        if (in.invalidate) begin
          active_valid = 1'b0;
          shadow_valid = 1'b0;
          last_good_valid = 1'b0;
          state = EMPTY;
          pending = 1'b0;
          gen++;
          invalidations++;
        end

        // requests are taken after this cycle's boundary and invalidation
        if (in.judge) begin
          if (in.judge_gen == gen) begin
            judged = 1'b1;
            judges_taken++;
          end else begin
            out.stale = 1'b1;
            stale_judges++;
          end
        end

        if (in.rollback_req && in.rollback_gen != gen) begin
          out.stale = 1'b1;
          stale_rollbacks++;
        end else if (in.rollback_req) begin
          if (last_good_valid && !pending) begin
            pending = 1'b1;
            shadow_valid = 1'b0;
            state = EMPTY;
            accepted = 1'b1;
            out.rb_ack = 1'b1;
          end else begin
            out.rb_refused = 1'b1;
            rb_refusals++;
          end
        end

        abort = building && (in.invalidate || accepted);
        out.abort = abort;
        aborts += abort;

        // writes belong to a build still running in this cycle
        if (in.wr_en) begin
          if (building && !abort) begin
            mem[shadow][in.wr_branch][in.wr_entry] = in.wr_data;
          end else begin
            dropped_writes++;
          end
        end

        // a start waits out a boundary read, and a job's start is stale when its generation is
        // not the one after this cycle's events
        if (in.build_start) begin
          start_gen   = in.build_gen;
          start_check = in.build_check;
        end
        if (in.build_start || start_wait) begin
          if (boundary) begin
            start_wait = 1'b1;
            deferred_starts++;
          end else begin
            start_wait = 1'b0;
            if (start_check && start_gen != gen) begin
              out.start_stale = 1'b1;
              stale_starts++;
            end else if (pending) begin
              out.refused = 1'b1;
              start_refusals++;
            end else begin
              replaced_ready += (state == READY);
              state = BUILDING;
              shadow_valid = 1'b0;
              started = 1'b1;
              out.started = 1'b1;
            end
          end
        end

        if (in.build_done && building && !abort && !started) begin
          state = READY;
          shadow_valid = 1'b1;
        end
      end

      out.active = active;
      out.shadow = shadow;
      out.last_good = last_good;
      out.valid = {last_good_valid, shadow_valid, active_valid};
      out.judged = judged;
      out.state = state;
      out.pending = pending;
      out.gen = gen;
    endfunction
  endclass

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // dut
  logic rst_n;
  logic s_rd_en;
  logic [NUM_BRANCH*6-1:0] s_rd_idx;
  logic s_rd_bnd;
  logic [NUM_BRANCH*64-1:0] m_rd_data;
  logic m_rd_valid;
  logic [7:0] m_rd_gen;
  logic s_build_start;
  logic [7:0] s_build_gen;
  logic s_build_check;
  logic m_build_started;
  logic m_build_refused;
  logic m_build_stale;
  logic s_wr_en;
  logic [3:0] s_wr_branch;
  logic [5:0] s_wr_entry;
  logic [63:0] s_wr_data;
  logic s_build_done;
  logic m_build_abort;
  logic s_rollback_req;
  logic [7:0] s_rollback_gen;
  logic m_rollback_ack;
  logic m_rollback_refused;
  logic s_judge;
  logic [7:0] s_judge_gen;
  logic m_stale;
  logic s_invalidate;
  logic m_swap;
  logic m_rollback_done;
  logic [5:0] m_roles;
  logic [2:0] m_role_valid;
  logic m_judged;
  logic [1:0] m_shadow_state;
  logic m_rb_pending;
  logic [7:0] m_gen;

  gd_bank u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_rd_en           (s_rd_en),
      .s_rd_idx          (s_rd_idx),
      .s_rd_bnd          (s_rd_bnd),
      .m_rd_data         (m_rd_data),
      .m_rd_valid        (m_rd_valid),
      .m_rd_gen          (m_rd_gen),
      .s_build_start     (s_build_start),
      .s_build_gen       (s_build_gen),
      .s_build_check     (s_build_check),
      .m_build_started   (m_build_started),
      .m_build_refused   (m_build_refused),
      .m_build_stale     (m_build_stale),
      .s_wr_en           (s_wr_en),
      .s_wr_branch       (s_wr_branch),
      .s_wr_entry        (s_wr_entry),
      .s_wr_data         (s_wr_data),
      .s_build_done      (s_build_done),
      .m_build_abort     (m_build_abort),
      .s_rollback_req    (s_rollback_req),
      .s_rollback_gen    (s_rollback_gen),
      .m_rollback_ack    (m_rollback_ack),
      .m_rollback_refused(m_rollback_refused),
      .s_judge           (s_judge),
      .s_judge_gen       (s_judge_gen),
      .m_stale           (m_stale),
      .s_invalidate      (s_invalidate),
      .m_swap            (m_swap),
      .m_rollback_done   (m_rollback_done),
      .m_roles           (m_roles),
      .m_role_valid      (m_role_valid),
      .m_judged          (m_judged),
      .m_shadow_state    (m_shadow_state),
      .m_rb_pending      (m_rb_pending),
      .m_gen             (m_gen)
  );

  bank_model model;
  bank_in_t  cur;
  bank_in_t  nxt;
  int        errors;
  int        cycle;
  int        seed;

  // outputs seen in the cycle that just ended
  bank_out_t seen;

  task automatic mismatch(string what, logic [63:0] got, logic [63:0] expected);
    errors++;
    if (errors <= 30) begin
      $error("cycle %0d: %s is %h, expected %h", cycle, what, got, expected);
    end
  endtask

  task automatic compare_model();
    bank_out_t e;
    e = model.out;
    if (seen.rd_valid !== e.rd_valid) mismatch("m_rd_valid", seen.rd_valid, e.rd_valid);
    if (e.rd_check && seen.rd_gen !== e.rd_gen) mismatch("m_rd_gen", seen.rd_gen, e.rd_gen);
    if (e.rd_check) begin
      for (int b = 0; b < NUM_BRANCH; b++) begin
        // an entry never written holds whatever the array started with
        if (!$isunknown(e.rd_data[b]) && seen.rd_data[b] !== e.rd_data[b]) begin
          mismatch($sformatf("m_rd_data[%0d]", b), seen.rd_data[b], e.rd_data[b]);
        end
      end
    end
    if (seen.started !== e.started) mismatch("m_build_started", seen.started, e.started);
    if (seen.refused !== e.refused) mismatch("m_build_refused", seen.refused, e.refused);
    if (seen.start_stale !== e.start_stale)
      mismatch("m_build_stale", seen.start_stale, e.start_stale);
    if (seen.abort !== e.abort) mismatch("m_build_abort", seen.abort, e.abort);
    if (seen.rb_ack !== e.rb_ack) mismatch("m_rollback_ack", seen.rb_ack, e.rb_ack);
    if (seen.rb_refused !== e.rb_refused)
      mismatch("m_rollback_refused", seen.rb_refused, e.rb_refused);
    if (seen.swap !== e.swap) mismatch("m_swap", seen.swap, e.swap);
    if (seen.rb_done !== e.rb_done) mismatch("m_rollback_done", seen.rb_done, e.rb_done);
    if (seen.stale !== e.stale) mismatch("m_stale", seen.stale, e.stale);
    if ({seen.last_good, seen.shadow, seen.active} !== {e.last_good, e.shadow, e.active}) begin
      mismatch("m_roles", {seen.last_good, seen.shadow, seen.active}, {
               e.last_good, e.shadow, e.active});
    end
    if (seen.valid !== e.valid) mismatch("m_role_valid", seen.valid, e.valid);
    if (seen.judged !== e.judged) mismatch("m_judged", seen.judged, e.judged);
    if (seen.state !== e.state) mismatch("m_shadow_state", seen.state, e.state);
    if (seen.pending !== e.pending) mismatch("m_rb_pending", seen.pending, e.pending);
    if (seen.gen !== e.gen) mismatch("m_gen", seen.gen, e.gen);
  endtask

  task automatic drive(bank_in_t in);
    rst_n <= in.rst_n;
    s_rd_en <= in.rd_en;
    s_rd_bnd <= in.rd_bnd;
    for (int b = 0; b < NUM_BRANCH; b++) begin
      s_rd_idx[b*6+:6] <= in.rd_idx[b];
    end
    s_build_start <= in.build_start;
    s_build_gen <= in.build_gen;
    s_build_check <= in.build_check;
    s_wr_en <= in.wr_en;
    s_wr_branch <= in.wr_branch;
    s_wr_entry <= in.wr_entry;
    s_wr_data <= in.wr_data;
    s_build_done <= in.build_done;
    s_rollback_req <= in.rollback_req;
    s_rollback_gen <= in.rollback_gen;
    s_judge <= in.judge;
    s_judge_gen <= in.judge_gen;
    s_invalidate <= in.invalidate;
  endtask

  function automatic bank_in_t idle();
    bank_in_t in;
    in = '{default: 0};
    in.rst_n = 1'b1;
    in.rd_en = 1'b1;
    for (int b = 0; b < NUM_BRANCH; b++) begin
      in.rd_idx[b] = 6'($urandom());
    end
    return in;
  endfunction

  // one cycle: check what the last one produced, step the model on its inputs, apply the next
  task automatic tick();
    @(posedge clk);
    for (int b = 0; b < NUM_BRANCH; b++) begin
      seen.rd_data[b] = m_rd_data[b*64+:64];
    end
    seen.rd_valid = m_rd_valid;
    seen.rd_gen = m_rd_gen;
    seen.started = m_build_started;
    seen.refused = m_build_refused;
    seen.start_stale = m_build_stale;
    seen.abort = m_build_abort;
    seen.rb_ack = m_rollback_ack;
    seen.rb_refused = m_rollback_refused;
    seen.swap = m_swap;
    seen.rb_done = m_rollback_done;
    seen.stale = m_stale;
    {seen.last_good, seen.shadow, seen.active} = m_roles;
    seen.valid = m_role_valid;
    seen.judged = m_judged;
    seen.state = m_shadow_state;
    seen.pending = m_rb_pending;
    seen.gen = m_gen;
    if (cycle > 0) begin
      compare_model();
    end
    model.step(cur);
    cur = nxt;
    drive(cur);
    nxt = idle();
    cycle++;
    @(negedge clk);
  endtask

  // directed helpers with values worked out by hand
  task automatic expect_now(string what, logic [63:0] got, logic [63:0] expected);
    if (got !== expected) begin
      errors++;
      $error("cycle %0d: %s is %h, expected %h (directed)", cycle, what, got, expected);
    end
  endtask

  function automatic logic [63:0] image_word(int id, int branch, int entry);
    return {
      16'(id), 8'(branch), 8'(entry), 16'(id * 977 + branch * 31 + entry), 16'h5a00 ^ 16'(id)
    };
  endfunction

  int image[3][NUM_BRANCH][ENTRIES];

  // lets the state of the last applied cycle settle into the outputs
  task automatic settle();
    tick();
    tick();
    tick();
  endtask

  task automatic expect_table(int active, int shadow, int last_good, bit [2:0] valid, bit judged,
                              bit [1:0] state, bit pending, int gen);
    expect_now("active", m_roles[1:0], 64'(active));
    expect_now("shadow", m_roles[3:2], 64'(shadow));
    expect_now("last-good", m_roles[5:4], 64'(last_good));
    expect_now("valid bits", m_role_valid, 64'(valid));
    expect_now("judged", m_judged, 64'(judged));
    expect_now("shadow state", m_shadow_state, 64'(state));
    expect_now("rollback pending", m_rb_pending, 64'(pending));
    expect_now("generation", m_gen, 64'(gen));
  endtask

  // build a whole image into the shadow bank, which must be the given one
  task automatic build(int id, int bank);
    nxt.build_start = 1'b1;
    tick();
    tick();
    tick();
    expect_now("build started", m_build_started, 1);
    for (int b = 0; b < NUM_BRANCH; b++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        nxt.wr_en = 1'b1;
        nxt.wr_branch = 4'(b);
        nxt.wr_entry = 6'(e);
        nxt.wr_data = image_word(id, b, e);
        image[bank][b][e] = id;
        tick();
      end
    end
    nxt.build_done = 1'b1;
    tick();
    settle();
    expect_now("shadow ready", m_shadow_state, 64'(READY));
  endtask

  task automatic boundary();
    nxt.rd_bnd = 1'b1;
    tick();
    tick();
  endtask

  // read every entry of the active bank and compare with the image written there
  task automatic check_active(int bank);
    for (int e = 0; e <= ENTRIES; e++) begin
      if (e < ENTRIES) begin
        for (int b = 0; b < NUM_BRANCH; b++) begin
          nxt.rd_idx[b] = 6'((e + b) % ENTRIES);
        end
      end
      tick();
      if (e > 0) begin
        for (int b = 0; b < NUM_BRANCH; b++) begin
          int entry;
          entry = (e - 1 + b) % ENTRIES;
          expect_now($sformatf("bank %0d branch %0d entry %0d", bank, b, entry),
                     m_rd_data[b*64+:64], image_word(image[bank][b][entry], b, entry));
        end
      end
    end
  endtask

  task automatic rollback_request(bit accept);
    nxt.rollback_req = 1'b1;
    nxt.rollback_gen = m_gen;
    tick();
    tick();
    tick();
    expect_now(accept ? "rollback ack" : "rollback refused",
               accept ? m_rollback_ack : m_rollback_refused, 1);
  endtask

  task automatic judge_now();
    nxt.judge = 1'b1;
    nxt.judge_gen = m_gen;
    tick();
    tick();
  endtask

  // count the answers of the next cycles
  int seen_stale;
  int seen_ack;
  int seen_refused;

  task automatic tick_counted();
    tick();
    seen_stale += m_stale;
    seen_ack += m_rollback_ack;
    seen_refused += m_rollback_refused;
  endtask

  // active valid and not judged, last-good valid, shadow empty, nothing pending
  task automatic prepare();
    build(20, m_roles[3:2]);
    boundary();
    tick();
    judge_now();
    build(21, m_roles[3:2]);
    boundary();
    tick();
    settle();
    expect_now("prepared valid bits", m_role_valid, 3'b101);
    expect_now("prepared judged", m_judged, 0);
  endtask

  // A judge or rollback request reaches the table (one cycle after its port) at offset
  // -1, 0 or +1 from the cycle of a swap, a rollback or an invalidation. The generation in force
  // for it is the old one before the event and the new one from the event's cycle on.
  typedef enum {
    EV_SWAP,
    EV_ROLLBACK,
    EV_INVALIDATE
  } event_t;

  task automatic request_at_event(event_t ev, bit is_judge, int offset, bit new_tag);
    bit [7:0] old_gen;
    bit [7:0] tag;
    bit [5:0] roles_before;
    bit after;
    bit taken;
    bit accept;
    bit judged;
    bit [5:0] roles;
    bit [2:0] valid;

    prepare();
    if (ev == EV_SWAP) begin
      build(22, m_roles[3:2]);
    end else if (ev == EV_ROLLBACK) begin
      rollback_request(1);
    end
    settle();
    old_gen = m_gen;
    roles_before = m_roles;
    tag = new_tag ? old_gen + 8'd1 : old_gen;
    seen_stale = 0;
    seen_ack = 0;
    seen_refused = 0;

    // the event's table cycle is the third driven cycle, the request port one cycle earlier
    for (int k = 0; k < 6; k++) begin
      if (k == 1 + offset) begin
        if (is_judge) begin
          nxt.judge = 1'b1;
          nxt.judge_gen = tag;
        end else begin
          nxt.rollback_req = 1'b1;
          nxt.rollback_gen = tag;
        end
      end
      if (ev == EV_INVALIDATE && k == 1) nxt.invalidate = 1'b1;
      if (ev != EV_INVALIDATE && k == 2) nxt.rd_bnd = 1'b1;
      tick_counted();
    end
    for (int k = 0; k < 4; k++) tick_counted();

    // expected outcome from the tag and the event
    after = offset >= 0;
    taken = (tag == (after ? old_gen + 8'd1 : old_gen));
    {roles, valid, judged} = {roles_before, 3'b101, 1'b0};
    case (ev)
      EV_SWAP: begin
        // a judge before the swap sends the old active to last-good, a rollback accepted before
        // it replaces the swap
        accept = taken && !is_judge;
        if (!is_judge && taken && !after) begin
          roles  = {roles_before[1:0], roles_before[3:2], roles_before[5:4]};
          valid  = 3'b001;
          judged = 1'b1;
        end else if (is_judge && taken && !after) begin
          roles = {roles_before[1:0], roles_before[5:4], roles_before[3:2]};
          valid = 3'b101;
        end else begin
          roles  = {roles_before[5:4], roles_before[1:0], roles_before[3:2]};
          valid  = 3'b101;
          judged = is_judge && taken;
          // the rolled-back roles after a later accepted rollback wait for the next boundary
        end
      end
      EV_ROLLBACK: begin
        // pending before, last-good invalid after: a fresh rollback is refused either way
        accept = 1'b0;
        roles  = {roles_before[1:0], roles_before[3:2], roles_before[5:4]};
        valid  = 3'b001;
        judged = 1'b1;
      end
      default: begin
        // accepted before the invalidation, which then drops it, refused after
        accept = taken && !is_judge && !after;
        valid  = 3'b000;
        judged = is_judge && taken;
      end
    endcase

    expect_now($sformatf(
               "event %0d judge %0d offset %0d new tag %0d: stale", ev, is_judge, offset, new_tag),
               seen_stale, !taken);
    if (!is_judge) begin
      expect_now($sformatf("event %0d offset %0d new tag %0d: accepted", ev, offset, new_tag),
                 seen_ack, accept);
      expect_now($sformatf("event %0d offset %0d new tag %0d: refused", ev, offset, new_tag),
                 seen_refused, taken && !accept);
    end
    expect_now($sformatf(
               "event %0d judge %0d offset %0d new tag %0d: roles", ev, is_judge, offset, new_tag),
               m_roles, roles);
    expect_now($sformatf(
               "event %0d judge %0d offset %0d new tag %0d: valid", ev, is_judge, offset, new_tag),
               m_role_valid, valid);
    expect_now($sformatf(
               "event %0d judge %0d offset %0d new tag %0d: judged", ev, is_judge, offset, new_tag),
               m_judged, judged);

    // an accepted rollback after the swap is still pending, so let it take effect
    if (m_rb_pending) begin
      boundary();
      settle();
    end
  endtask

  task automatic requests_at_events();
    int cases;
    cases = 0;
    for (int ev = EV_SWAP; ev <= EV_INVALIDATE; ev++) begin
      for (int is_judge = 0; is_judge < 2; is_judge++) begin
        for (int offset = -1; offset <= 1; offset++) begin
          for (int new_tag = 0; new_tag < 2; new_tag++) begin
            request_at_event(event_t'(ev), is_judge[0], offset, new_tag[0]);
            cases++;
          end
        end
      end
    end
    $display("requests at events: %0d cases", cases);
  endtask

  // A job's build start reaches the table at offset -1, 0 or +1 from the cycle of a swap, a
  // rollback or an invalidation. The job was picked on the old generation, or names the new one.
  // A start in the boundary-read cycle waits a cycle, so from offset 0 on only the new
  // generation starts a build.
  task automatic start_at_event(event_t ev, int offset, bit new_tag);
    bit [7:0] old_gen;
    bit [7:0] tag;
    bit taken;
    bit refused;
    int started;
    int refusals;
    int stale;
    string label;

    prepare();
    if (ev == EV_SWAP) begin
      build(23, m_roles[3:2]);
    end else if (ev == EV_ROLLBACK) begin
      rollback_request(1);
    end
    settle();
    old_gen = m_gen;
    tag = new_tag ? old_gen + 8'd1 : old_gen;
    started = 0;
    refusals = 0;
    stale = 0;

    for (int k = 0; k < 8; k++) begin
      if (k == 1 + offset) begin
        nxt.build_start = 1'b1;
        nxt.build_gen   = tag;
        nxt.build_check = 1'b1;
      end
      if (ev == EV_INVALIDATE && k == 1) nxt.invalidate = 1'b1;
      if (ev != EV_INVALIDATE && k == 2) nxt.rd_bnd = 1'b1;
      tick();
      started += m_build_started;
      refusals += m_build_refused;
      stale += m_build_stale;
    end

    taken   = (tag == (offset >= 0 ? old_gen + 8'd1 : old_gen));
    refused = taken && ev == EV_ROLLBACK && offset < 0;
    label   = $sformatf("start at event %0d offset %0d new tag %0d", ev, offset, new_tag);
    expect_now({label, ": stale"}, stale, !taken);
    expect_now({label, ": refused"}, refusals, refused);
    expect_now({label, ": started"}, started, taken && !refused);
    // a start taken before the boundary replaces the ready shadow, so nothing swaps
    expect_now({label, ": generation"}, m_gen,
               (ev == EV_SWAP && taken && offset < 0) ? old_gen : old_gen + 8'd1);
    if (!taken || refused) begin
      expect_now({label, ": shadow"}, m_shadow_state, EMPTY);
    end

    // an untouched ready shadow stays for the next boundary, a build in progress is finished
    if (m_shadow_state == BUILDING) begin
      nxt.build_done = 1'b1;
      tick();
    end
    settle();
    if (m_shadow_state == READY) begin
      boundary();
      settle();
    end
  endtask

  task automatic starts_at_events();
    int cases;
    cases = 0;
    for (int ev = EV_SWAP; ev <= EV_INVALIDATE; ev++) begin
      for (int offset = -1; offset <= 1; offset++) begin
        for (int new_tag = 0; new_tag < 2; new_tag++) begin
          start_at_event(event_t'(ev), offset, new_tag[0]);
          cases++;
        end
      end
    end
    $display("build starts at events: %0d cases", cases);
  endtask

  task automatic directed();
    // reset, then a rollback with nothing to roll back to
    expect_table(0, 1, 2, 3'b000, 0, EMPTY, 0, 0);
    rollback_request(0);

    // swap from a never-judged active
    build(1, 1);
    boundary();
    expect_now("swap pulse", m_swap, 1);
    tick();
    expect_table(1, 0, 2, 3'b001, 0, EMPTY, 0, 1);
    check_active(1);

    // judged active goes to last-good
    judge_now();
    build(2, 0);
    boundary();
    tick();
    expect_table(0, 2, 1, 3'b101, 0, EMPTY, 0, 2);
    check_active(0);

    // rollback
    rollback_request(1);
    boundary();
    expect_now("rollback done", m_rollback_done, 1);
    tick();
    expect_table(1, 2, 0, 3'b001, 1, EMPTY, 0, 3);
    check_active(1);

    // swap, swap without a judgement, rollback, a second rollback refused
    build(3, 2);
    boundary();
    tick();
    expect_table(2, 0, 1, 3'b101, 0, EMPTY, 0, 4);
    build(4, 0);
    boundary();
    tick();
    expect_table(0, 2, 1, 3'b101, 0, EMPTY, 0, 5);
    check_active(0);
    rollback_request(1);
    rollback_request(0);
    boundary();
    tick();
    expect_table(1, 2, 0, 3'b001, 1, EMPTY, 0, 6);
    check_active(1);
    rollback_request(0);

    // a swap makes last-good valid again
    build(5, 2);
    boundary();
    tick();
    expect_table(2, 0, 1, 3'b101, 0, EMPTY, 0, 7);
    rollback_request(1);
    boundary();
    tick();
    expect_table(1, 0, 2, 3'b001, 1, EMPTY, 0, 8);
    build(6, 0);
    boundary();
    tick();
    expect_table(0, 2, 1, 3'b101, 0, EMPTY, 0, 9);

    // rollback while the builder writes the shadow: words from the acceptance cycle on are dropped
    nxt.build_start = 1'b1;
    tick();
    tick();
    tick();
    expect_now("build started", m_build_started, 1);
    for (int i = 0; i < 100; i++) begin
      nxt.wr_en = 1'b1;
      nxt.wr_branch = 4'(i / ENTRIES);
      nxt.wr_entry = 6'(i % ENTRIES);
      nxt.wr_data = image_word(7, i / ENTRIES, i % ENTRIES);
      if (i == 70) begin
        nxt.rollback_req = 1'b1;
        nxt.rollback_gen = m_gen;
      end
      if (i < 70) begin
        image[2][i/ENTRIES][i%ENTRIES] = 7;
      end
      tick();
      if (i == 72) begin
        expect_now("rollback ack", m_rollback_ack, 1);
        expect_now("build abort", m_build_abort, 1);
      end
    end
    nxt.build_done = 1'b1;
    tick();
    settle();
    expect_table(0, 2, 1, 3'b101, 0, EMPTY, 1, 9);
    nxt.build_start = 1'b1;
    tick();
    tick();
    tick();
    expect_now("build refused", m_build_refused, 1);
    boundary();
    tick();
    expect_table(1, 2, 0, 3'b001, 1, EMPTY, 0, 10);

    // half a build on top of what the aborted one left
    nxt.build_start = 1'b1;
    tick();
    for (int b = 0; b < NUM_BRANCH; b++) begin
      for (int e = 0; e < ENTRIES / 2; e++) begin
        nxt.wr_en = 1'b1;
        nxt.wr_branch = 4'(b);
        nxt.wr_entry = 6'(e);
        nxt.wr_data = image_word(8, b, e);
        image[2][b][e] = 8;
        tick();
      end
    end
    nxt.build_done = 1'b1;
    tick();
    settle();
    boundary();
    tick();
    expect_table(2, 0, 1, 3'b101, 0, EMPTY, 0, 11);
    check_active(2);

    // build start reaching the table in the cycle of the boundary read waits one cycle and
    // builds the new shadow
    build(9, 0);
    nxt.build_start = 1'b1;
    tick();
    nxt.rd_bnd = 1'b1;
    tick();
    tick();
    expect_now("swap pulse", m_swap, 1);
    expect_now("build started early", m_build_started, 0);
    tick();
    expect_now("build started", m_build_started, 1);
    expect_table(0, 2, 1, 3'b101, 0, BUILDING, 0, 12);

    // a start while the shadow is ready replaces the waiting result
    nxt.build_done = 1'b1;
    tick();
    settle();
    expect_now("shadow ready", m_shadow_state, 64'(READY));
    build(10, 2);
    boundary();
    tick();
    expect_table(2, 0, 1, 3'b101, 0, EMPTY, 0, 13);
    check_active(2);

    // invalidation during a build drops the pending rollback too
    judge_now();
    build(11, 0);
    boundary();
    tick();
    expect_table(0, 1, 2, 3'b101, 0, EMPTY, 0, 14);
    rollback_request(1);
    nxt.invalidate = 1'b1;
    tick();
    tick();
    tick();
    expect_table(0, 1, 2, 3'b000, 0, EMPTY, 0, 15);
    tick();
    expect_now("read valid after invalidation", m_rd_valid, 0);
    expect_now("read generation", m_rd_gen, 15);
    nxt.build_start = 1'b1;
    tick();
    nxt.wr_en = 1'b1;
    tick();
    nxt.invalidate = 1'b1;
    tick();
    tick();
    tick();
    expect_now("build abort", m_build_abort, 1);
    expect_table(0, 1, 2, 3'b000, 0, EMPTY, 0, 16);
    boundary();
    tick();
    expect_table(0, 1, 2, 3'b000, 0, EMPTY, 0, 16);
    rollback_request(0);

    // back to a valid active bank from the invalid state
    build(12, 1);
    boundary();
    tick();
    expect_table(1, 0, 2, 3'b001, 0, EMPTY, 0, 17);
    check_active(1);

    // starts of an init or image and of a checked job while a rollback waits are refused, and
    // their writes and done are dropped
    judge_now();
    build(13, 0);
    boundary();
    tick();
    expect_table(0, 2, 1, 3'b101, 0, EMPTY, 0, 18);
    rollback_request(1);
    nxt.build_start = 1'b1;
    tick();
    tick();
    tick();
    expect_now("unchecked start refused", m_build_refused, 1);
    expect_now("unchecked start taken", m_build_started, 0);
    for (int e = 0; e < ENTRIES; e++) begin
      nxt.wr_en = 1'b1;
      nxt.wr_branch = 4'(e % NUM_BRANCH);
      nxt.wr_entry = 6'(e);
      nxt.wr_data = image_word(14, e % NUM_BRANCH, e);
      tick();
    end
    nxt.build_done = 1'b1;
    tick();
    settle();
    expect_table(0, 2, 1, 3'b101, 0, EMPTY, 1, 18);
    nxt.build_start = 1'b1;
    nxt.build_check = 1'b1;
    nxt.build_gen   = 8'd18;
    tick();
    tick();
    tick();
    expect_now("checked start refused", m_build_refused, 1);
    settle();
    boundary();
    expect_now("rollback at the boundary", m_rollback_done, 1);
    expect_now("swap at the boundary", m_swap, 0);
    tick();
    expect_table(1, 2, 0, 3'b001, 1, EMPTY, 0, 19);
    check_active(1);

    // bank 2 still holds image 10, which an empty build brings in
    nxt.build_start = 1'b1;
    tick();
    tick();
    tick();
    expect_now("start after the rollback", m_build_started, 1);
    nxt.build_done = 1'b1;
    tick();
    settle();
    boundary();
    tick();
    expect_table(2, 0, 1, 3'b101, 0, EMPTY, 0, 20);
    check_active(2);
  endtask

  // mostly the generation in force, sometimes one behind or ahead
  function automatic bit [7:0] random_tag();
    int pick = $urandom_range(0, 9);
    return (pick == 0) ? m_gen - 8'd1 : (pick == 1) ? m_gen + 8'd1 : m_gen;
  endfunction

  // random traffic with a builder that behaves, plus stray requests
  task automatic random_traffic(int cycles);
    int words_left;
    bit waiting;
    int waited;

    words_left = 0;
    waiting = 1'b0;
    waited = 0;
    for (int i = 0; i < cycles; i++) begin
      nxt.rst_n = ($urandom_range(0, 4999) != 0);
      nxt.rd_en = ($urandom_range(0, 9) != 0);
      nxt.rd_bnd = ($urandom_range(0, 24) == 0);
      nxt.rollback_req = ($urandom_range(0, 39) == 0);
      nxt.rollback_gen = random_tag();
      nxt.judge = ($urandom_range(0, 29) == 0);
      nxt.judge_gen = random_tag();
      nxt.invalidate = ($urandom_range(0, 399) == 0);
      nxt.build_gen = random_tag();
      nxt.build_check = $urandom_range(0, 1);

      if (waiting) begin
        waited++;
        if (m_build_started) begin
          waiting = 1'b0;
          words_left = $urandom_range(1, 120);
        end else if (m_build_refused || m_build_stale || waited > 3) begin
          waiting = 1'b0;
        end
      end else if (words_left > 0) begin
        if (m_build_abort) begin
          words_left = 0;
        end else if ($urandom_range(0, 3) != 0) begin
          nxt.wr_en = 1'b1;
          words_left--;
          if (words_left == 0) begin
            nxt.build_done = 1'b1;
          end
        end
      end else if ($urandom_range(0, 29) == 0) begin
        nxt.build_start = 1'b1;
        waiting = 1'b1;
        waited = 0;
      end

      // strays
      if ($urandom_range(0, 199) == 0) nxt.build_start = 1'b1;
      if ($urandom_range(0, 199) == 0) nxt.build_done = 1'b1;
      if ($urandom_range(0, 49) == 0) nxt.wr_en = 1'b1;

      nxt.wr_branch = 4'($urandom());
      nxt.wr_entry  = 6'($urandom());
      nxt.wr_data   = {$urandom(), $urandom()};
      tick();
    end
  endtask

  initial begin
    // the simulator's seed drives $urandom unless a seed is given here
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    errors = 0;
    cycle = 0;
    model = new();
    cur = idle();
    cur.rst_n = 1'b0;
    drive(cur);
    nxt = idle();
    nxt.rst_n = 1'b0;
    tick();
    tick();
    tick();
    settle();

    directed();
    requests_at_events();
    starts_at_events();
    $display("directed sequences done, %0d errors", errors);

    random_traffic(RANDOM_CYCLES);
    $display("random: %0d swaps to last-good, %0d swaps keeping last-good, %0d rollbacks",
             model.swaps_to_last_good, model.swaps_keeping_last_good, model.rollbacks);
    $display("random: %0d rollbacks refused, %0d builds aborted, %0d starts deferred",
             model.rb_refusals, model.aborts, model.deferred_starts);
    $display("random: %0d starts refused, %0d ready shadows replaced, %0d invalidations",
             model.start_refusals, model.replaced_ready, model.invalidations);
    $display("random: %0d judges taken, %0d judges and %0d rollbacks dropped as stale",
             model.judges_taken, model.stale_judges, model.stale_rollbacks);
    $display("random: %0d build starts dropped as stale", model.stale_starts);
    if (model.swaps_to_last_good == 0 || model.swaps_keeping_last_good == 0 || model.rollbacks == 0 ||
        model.rb_refusals == 0 || model.aborts == 0 || model.deferred_starts == 0 ||
        model.start_refusals == 0 || model.replaced_ready == 0 || model.invalidations == 0 ||
        model.judges_taken == 0 || model.stale_judges == 0 || model.stale_rollbacks == 0 ||
        model.stale_starts == 0) begin
      errors++;
      $error("an event class was never reached");
    end

    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
