`timescale 1ns / 1ps
`include "gd_defs.vh"

module tb_gd_guard;

  localparam int NUM_CHAINS = `GD_NUM_CHAINS;
  localparam int NUM_OBS = `GD_NUM_OBS;
  localparam int MUTE_DELAY_MAX = 8;
  localparam int VERDICT_DELAY_MAX = 12;
  localparam int READ_DELAY_MAX = 8;

  // result codes
  localparam logic [2:0] RES_NONE = 3'd0;
  localparam logic [2:0] RES_RANK = 3'd3;
  localparam logic [2:0] RES_STALE = 3'd5;
  localparam logic [2:0] RES_SKIPPED = 3'd6;
  localparam logic [2:0] RES_SUPERSEDED = 3'd7;

  // chain words
  localparam int CH_STATUS = 3;
  localparam int CH_ERR = 4;
  localparam int CH_CLIP = 5;
  localparam int CH_SAT = 6;
  localparam int CH_OVF = 7;
  localparam int CH_POWER = 8;
  localparam int CH_UPDATES = 9;
  localparam int CH_OBS = 10;

  // status bits
  localparam int ST_MUTED = 1;
  localparam int ST_PROBATION = 3;
  localparam int ST_RB_REFUSED = 18;
  localparam int ST_STALE = 19;
  localparam int ST_RENEWED = 23;

  // interrupt causes
  localparam int IRQ_FAULT = 0;
  localparam int IRQ_ROLLBACK = 3;
  localparam int IRQ_SWAP = 5;
  localparam int IRQ_WITHHELD = 6;
  localparam int IRQ_RENEWED = 7;

  // chain commands
  localparam logic [3:0] CMD_INIT = 4'h1;
  localparam logic [3:0] CMD_ROLLBACK = 4'h2;
  localparam logic [3:0] CMD_CLEAR = 4'h8;

  logic                     clk = 1'b0;
  logic                     rst_n;
  logic                     s_bnd;
  logic [              7:0] s_margin;
  logic [              7:0] s_floor;
  logic [             31:0] s_pwr_limit;
  logic [             15:0] s_sat_limit;
  logic [             15:0] s_clip_limit;
  logic [   NUM_CHAINS-1:0] s_clip_hit;
  logic [   NUM_CHAINS-1:0] s_sat_hit;
  logic [ 2*NUM_CHAINS-1:0] s_ovf;
  logic [16*NUM_CHAINS-1:0] s_pwr;
  logic [      NUM_OBS-1:0] s_vrd_valid;
  logic [    6*NUM_OBS-1:0] s_vrd_chain;
  logic [    8*NUM_OBS-1:0] s_vrd_gen;
  logic [   16*NUM_OBS-1:0] s_vrd_err;
  wire  [      NUM_OBS-1:0] m_vrd_ack;
  wire  [      NUM_OBS-1:0] m_vrd_go;
  logic [ 8*NUM_CHAINS-1:0] s_ch_gen;
  logic [ 6*NUM_CHAINS-1:0] s_roles;
  logic [ 3*NUM_CHAINS-1:0] s_role_valid;
  logic [   NUM_CHAINS-1:0] s_judged;
  logic [ 2*NUM_CHAINS-1:0] s_shadow_state;
  logic [   NUM_CHAINS-1:0] s_bld_replaced;
  logic [   NUM_CHAINS-1:0] s_rb_pending;
  logic [   NUM_CHAINS-1:0] s_swap;
  logic [   NUM_CHAINS-1:0] s_rollback_done;
  logic [   NUM_CHAINS-1:0] s_rb_ack;
  logic [   NUM_CHAINS-1:0] s_rb_refused;
  logic [   NUM_CHAINS-1:0] s_stale;
  logic [   NUM_CHAINS-1:0] s_dpd_live;
  logic [   NUM_CHAINS-1:0] s_in_flight;
  logic [   NUM_CHAINS-1:0] s_faulted;
  logic [      NUM_OBS-1:0] s_obs_done;
  logic [      NUM_OBS-1:0] s_obs_abort;
  logic [      NUM_OBS-1:0] s_ovr_fault;
  logic [      NUM_OBS-1:0] s_renew;
  logic [      NUM_OBS-1:0] s_renew_ovr;
  logic [    6*NUM_OBS-1:0] s_obs_chain;
  logic                     s_res_valid;
  logic [              5:0] s_res_chain;
  logic [              2:0] s_res_code;
  logic                     s_job_valid;
  logic [              5:0] s_job_chain;
  logic [              1:0] s_job_kind;
  logic                     s_job_ok;
  logic                     s_cmd_valid;
  logic [              5:0] s_cmd_chain;
  logic [              3:0] s_cmd_bits;
  wire  [   NUM_CHAINS-1:0] m_mute;
  wire  [   NUM_CHAINS-1:0] m_rollback_req;
  wire  [ 8*NUM_CHAINS-1:0] m_rollback_gen;
  wire  [   NUM_CHAINS-1:0] m_judge;
  wire  [ 8*NUM_CHAINS-1:0] m_judge_gen;
  wire  [   NUM_CHAINS-1:0] m_flag;
  wire  [   NUM_CHAINS-1:0] m_release;
  wire  [   NUM_CHAINS-1:0] m_fault_clear;
  wire  [   NUM_CHAINS-1:0] m_probation;
  wire  [    `GD_IRQ_W-1:0] m_irq_event;
  wire  [   NUM_CHAINS-1:0] m_fault_vec;
  logic                     s_stat_req;
  logic                     s_stat_clear;
  logic [              5:0] s_stat_chain;
  logic [              3:0] s_stat_word;
  wire                      m_stat_ack;
  wire  [             31:0] m_stat_data;
  logic                     s_met_req;
  logic [              5:0] s_met_chain;
  wire                      m_met_ack;
  wire  [            127:0] m_met_data;

  always #5 clk = ~clk;

  gd_guard #(
      .NUM_CHAINS(NUM_CHAINS),
      .NUM_OBS   (NUM_OBS)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_bnd          (s_bnd),
      .s_margin       (s_margin),
      .s_floor        (s_floor),
      .s_pwr_limit    (s_pwr_limit),
      .s_sat_limit    (s_sat_limit),
      .s_clip_limit   (s_clip_limit),
      .s_clip_hit     (s_clip_hit),
      .s_sat_hit      (s_sat_hit),
      .s_ovf          (s_ovf),
      .s_pwr          (s_pwr),
      .s_vrd_valid    (s_vrd_valid),
      .s_vrd_chain    (s_vrd_chain),
      .s_vrd_gen      (s_vrd_gen),
      .s_vrd_err      (s_vrd_err),
      .m_vrd_ack      (m_vrd_ack),
      .m_vrd_go       (m_vrd_go),
      .s_ch_gen       (s_ch_gen),
      .s_roles        (s_roles),
      .s_role_valid   (s_role_valid),
      .s_judged       (s_judged),
      .s_shadow_state (s_shadow_state),
      .s_bld_replaced (s_bld_replaced),
      .s_rb_pending   (s_rb_pending),
      .s_swap         (s_swap),
      .s_rollback_done(s_rollback_done),
      .s_rb_ack       (s_rb_ack),
      .s_rb_refused   (s_rb_refused),
      .s_stale        (s_stale),
      .s_dpd_live     (s_dpd_live),
      .s_in_flight    (s_in_flight),
      .s_faulted      (s_faulted),
      .s_obs_done     (s_obs_done),
      .s_obs_abort    (s_obs_abort),
      .s_ovr_fault    (s_ovr_fault),
      .s_renew        (s_renew),
      .s_renew_ovr    (s_renew_ovr),
      .s_obs_chain    (s_obs_chain),
      .s_res_valid    (s_res_valid),
      .s_res_chain    (s_res_chain),
      .s_res_code     (s_res_code),
      .s_job_valid    (s_job_valid),
      .s_job_chain    (s_job_chain),
      .s_job_kind     (s_job_kind),
      .s_job_ok       (s_job_ok),
      .s_cmd_valid    (s_cmd_valid),
      .s_cmd_chain    (s_cmd_chain),
      .s_cmd_bits     (s_cmd_bits),
      .m_mute         (m_mute),
      .m_rollback_req (m_rollback_req),
      .m_rollback_gen (m_rollback_gen),
      .m_judge        (m_judge),
      .m_judge_gen    (m_judge_gen),
      .m_flag         (m_flag),
      .m_release      (m_release),
      .m_fault_clear  (m_fault_clear),
      .m_probation    (m_probation),
      .m_irq_event    (m_irq_event),
      .m_fault_vec    (m_fault_vec),
      .s_stat_req     (s_stat_req),
      .s_stat_clear   (s_stat_clear),
      .s_stat_chain   (s_stat_chain),
      .s_stat_word    (s_stat_word),
      .m_stat_ack     (m_stat_ack),
      .m_stat_data    (m_stat_data),
      .s_met_req      (s_met_req),
      .s_met_chain    (s_met_chain),
      .m_met_ack      (m_met_ack),
      .m_met_data     (m_met_data)
  );

  int cyc = 0;
  int errors = 0;
  always @(posedge clk) cyc <= cyc + 1;

  int unsigned rng_state = 32'h9e37_79b9 ^ $urandom();

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int rnd_range(int low, int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  task automatic fail(string what);
    errors++;
    $error("%0d: %s", cyc, what);
  endtask

  task automatic tick(int count = 1);
    repeat (count) @(negedge clk);
  endtask

  // four chains spread over the array, split between the observation inputs
  function automatic int chain_of(int slot);
    return slot * (NUM_CHAINS - 1) / 3;
  endfunction

  function automatic int obs_of(int chain);
    return (NUM_OBS == 2 && chain >= NUM_CHAINS / 2) ? 1 : 0;
  endfunction

  // bank model: a request whose generation is not the chain's is dropped as stale, otherwise a
  // rollback is accepted when last-good is valid and none is pending. requests reach it
  // bank_delay cycles after they leave the guard.
  localparam int LINE = 4;
  logic [7:0] gen[NUM_CHAINS];
  bit lg_valid[NUM_CHAINS];
  bit rb_pending[NUM_CHAINS];
  bit swap_ready[NUM_CHAINS];
  bit refuse_all = 1'b0;
  int bank_delay = 0;
  bit rb_line[NUM_CHAINS][LINE];
  logic [7:0] rb_tag_line[NUM_CHAINS][LINE];
  bit judge_line[NUM_CHAINS][LINE];
  logic [7:0] judge_tag_line[NUM_CHAINS][LINE];

  // decision pulse counts
  int rollback_reqs[NUM_CHAINS];
  int judges[NUM_CHAINS];
  int flags[NUM_CHAINS];
  int releases[NUM_CHAINS];
  int fault_events = 0;
  int rollback_events = 0;
  int swap_events = 0;
  int withheld_events = 0;
  int foreign_events = 0;
  int refusals[NUM_CHAINS];
  int stales[NUM_CHAINS];
  int renewed_events = 0;
  logic [7:0] last_rb_gen[NUM_CHAINS];
  logic [7:0] last_judge_gen[NUM_CHAINS];

  always @(negedge clk) begin
    if (rst_n) begin
      s_rb_ack = '0;
      s_rb_refused = '0;
      s_stale = '0;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        for (int k = LINE - 1; k > 0; k--) begin
          rb_line[c][k] = rb_line[c][k-1];
          rb_tag_line[c][k] = rb_tag_line[c][k-1];
          judge_line[c][k] = judge_line[c][k-1];
          judge_tag_line[c][k] = judge_tag_line[c][k-1];
        end
        rb_line[c][0] = m_rollback_req[c];
        rb_tag_line[c][0] = m_rollback_gen[8*c+:8];
        judge_line[c][0] = m_judge[c];
        judge_tag_line[c][0] = m_judge_gen[8*c+:8];
        if (m_rollback_req[c]) begin
          rollback_reqs[c]++;
          last_rb_gen[c] = m_rollback_gen[8*c+:8];
        end
        if (m_judge[c]) begin
          judges[c]++;
          last_judge_gen[c] = m_judge_gen[8*c+:8];
        end
        if (rb_line[c][bank_delay]) begin
          if (rb_tag_line[c][bank_delay] != gen[c]) begin
            s_stale[c] = 1'b1;
          end else if (lg_valid[c] && !rb_pending[c] && !refuse_all) begin
            s_rb_ack[c]   = 1'b1;
            rb_pending[c] = 1'b1;
          end else begin
            s_rb_refused[c] = 1'b1;
            refusals[c]++;
          end
        end
        if (judge_line[c][bank_delay] && judge_tag_line[c][bank_delay] != gen[c]) begin
          s_stale[c] = 1'b1;
        end
        stales[c] += s_stale[c];
        if (m_flag[c]) flags[c]++;
        if (m_release[c]) releases[c]++;
        s_rb_pending[c]  = rb_pending[c];
        s_ch_gen[8*c+:8] = gen[c];
      end
      if (m_irq_event[IRQ_FAULT]) fault_events++;
      if (m_irq_event[IRQ_ROLLBACK]) rollback_events++;
      if (m_irq_event[IRQ_SWAP]) swap_events++;
      if (m_irq_event[IRQ_WITHHELD]) withheld_events++;
      if (m_irq_event[IRQ_RENEWED]) renewed_events++;
      if (m_irq_event[1] || m_irq_event[2] || m_irq_event[4] || m_irq_event[8]) foreign_events++;
    end
  end

  task automatic clear_counts();
    for (int c = 0; c < NUM_CHAINS; c++) begin
      rollback_reqs[c] = 0;
      judges[c] = 0;
      flags[c] = 0;
      releases[c] = 0;
      refusals[c] = 0;
      stales[c] = 0;
    end
    fault_events = 0;
    renewed_events = 0;
    rollback_events = 0;
    swap_events = 0;
    withheld_events = 0;
  endtask

  // slot boundary: a pending rollback wins, otherwise a ready shadow swaps in
  task automatic boundary();
    logic [NUM_CHAINS-1:0] swap;
    logic [NUM_CHAINS-1:0] done;
    swap  = '0;
    done  = '0;
    s_bnd = 1'b1;
    tick();
    s_bnd = 1'b0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (rb_pending[c]) begin
        done[c] = 1'b1;
        rb_pending[c] = 1'b0;
        lg_valid[c] = 1'b0;
        swap_ready[c] = 1'b0;
        gen[c] = gen[c] + 8'd1;
      end else if (swap_ready[c]) begin
        swap[c] = 1'b1;
        swap_ready[c] = 1'b0;
        lg_valid[c] = 1'b1;
        gen[c] = gen[c] + 8'd1;
      end
    end
    tick();
    s_swap = swap;
    s_rollback_done = done;
    tick();
    s_swap = '0;
    s_rollback_done = '0;
  endtask

  task automatic swap_in(int chain);
    swap_ready[chain] = 1'b1;
    boundary();
    tick(2);
  endtask

  // aligner model: valid held until the ack
  task automatic verdict(int chain, logic [7:0] vrd_gen, logic [15:0] err, output bit go,
                         input int step_after = -1, input bit step_at_ack = 1'b0);
    int port = obs_of(chain);
    int waited = 0;
    s_vrd_valid[port] = 1'b1;
    s_vrd_chain[6*port+:6] = 6'(chain);
    s_vrd_gen[8*port+:8] = vrd_gen;
    s_vrd_err[16*port+:16] = err;
    tick();
    while (!m_vrd_ack[port]) begin
      if (waited == step_after) begin
        gen[chain] = gen[chain] + 8'd1;
        s_ch_gen[8*chain+:8] = gen[chain];
      end
      tick();
      waited++;
      if (waited > VERDICT_DELAY_MAX) begin
        fail("verdict not answered");
        break;
      end
    end
    go = m_vrd_go[port];
    s_vrd_valid[port] = 1'b0;
    if (step_at_ack) begin
      gen[chain] = gen[chain] + 8'd1;
      s_ch_gen[8*chain+:8] = gen[chain];
    end
    tick(3);
  endtask

  // a passing verdict, so that a later swap has a metric to be judged against
  task automatic store_metric(int chain, logic [15:0] err);
    int judged = judges[chain];
    bit go;
    verdict(chain, gen[chain], err, go);
    if (!go || judges[chain] != judged + 1) fail("verdict storing the metric");
  endtask

  task automatic command(int chain, logic [3:0] bits);
    s_cmd_valid = 1'b1;
    s_cmd_chain = 6'(chain);
    s_cmd_bits  = bits;
    tick();
    s_cmd_valid = 1'b0;
    tick(2);
  endtask

  // status port read, answered within the limit
  task automatic stat_read(int chain, int word, output logic [31:0] data);
    int waited = 0;
    s_stat_req   = 1'b1;
    s_stat_chain = 6'(chain);
    s_stat_word  = 4'(word);
    tick();
    s_stat_req = 1'b0;
    while (!m_stat_ack) begin
      tick();
      waited++;
      if (waited > READ_DELAY_MAX) begin
        fail("status read not answered");
        break;
      end
    end
    data = m_stat_data;
  endtask

  task automatic stat_clear(int chain, int word);
    int waited = 0;
    s_stat_clear = 1'b1;
    s_stat_chain = 6'(chain);
    s_stat_word  = 4'(word);
    tick();
    s_stat_clear = 1'b0;
    while (!m_stat_ack) begin
      tick();
      waited++;
      if (waited > READ_DELAY_MAX) begin
        fail("counter clear not answered");
        break;
      end
    end
  endtask

  task automatic expect_word(int chain, int word, logic [31:0] value, logic [31:0] mask = '1);
    logic [31:0] data;
    stat_read(chain, word, data);
    if ((data & mask) !== (value & mask)) begin
      fail($sformatf("chain %0d word %0d: %h, expected %h mask %h", chain, word, data, value, mask
           ));
    end
  endtask

  task automatic expect_result(int chain, logic [2:0] code);
    expect_word(chain, CH_STATUS, {9'h0, code, 20'h0}, 32'h0070_0000);
  endtask

  // a slot with the given events on one chain, then the boundary check
  task automatic slot_with(int chain, int clips, int sats, int power_cycles, logic [15:0] power,
                           output bit muted);
    int length = clips > sats ? clips : sats;
    int at;
    if (power_cycles > length) length = power_cycles;
    for (int i = 0; i < length; i++) begin
      s_clip_hit[chain] = i < clips;
      s_sat_hit[chain] = i < sats;
      s_pwr[16*chain+:16] = i < power_cycles ? power : 16'h0;
      tick();
    end
    s_clip_hit = '0;
    s_sat_hit = '0;
    s_pwr = '0;
    tick(2);
    boundary();
    at = cyc;
    while (!m_mute[chain] && cyc < at + MUTE_DELAY_MAX) tick();
    muted = m_mute[chain];
    tick(2);
  endtask

  task automatic check_first_after_init();
    int chain = chain_of(0);
    bit go;
    clear_counts();

    // init swap after reset, no stored metric
    swap_in(chain);
    lg_valid[chain] = 1'b0;
    if (m_probation[chain]) fail("swap without a stored metric started probation");
    expect_word(chain, CH_STATUS, 32'h0, 32'h1 << ST_PROBATION);
    verdict(chain, gen[chain], 16'ha000, go);
    if (!go || judges[chain] != 1 || rollback_reqs[chain] != 0 || flags[chain] != 0)
      fail("first verdict after an init");
    expect_word(chain, CH_ERR, 32'ha000_a000);

    // update swap, one step above the margin fails (0xa400 is 1.5 times 0xa000)
    swap_in(chain);
    if (!m_probation[chain]) fail("update swap did not start probation");
    verdict(chain, gen[chain], 16'ha401, go);
    if (go || judges[chain] != 1 || rollback_reqs[chain] != 1 || flags[chain] != 1)
      fail("worse verdict after the update");
    if (!rb_pending[chain]) fail("rollback after the update not accepted by the bank model");
    expect_word(chain, CH_ERR, 32'ha401_a000);
    expect_result(chain, RES_SKIPPED);
    boundary();
    tick(3);
    if (flags[chain] != 2 || m_probation[chain]) fail("rollback after the update");

    // invalidation drops the metric, so E above the old threshold passes after the next init
    s_role_valid[3*chain+:3] = 3'b000;
    lg_valid[chain] = 1'b0;
    gen[chain] = gen[chain] + 8'd1;
    tick(4);
    s_role_valid[3*chain+:3] = 3'b111;
    swap_in(chain);
    lg_valid[chain] = 1'b0;
    if (m_probation[chain]) fail("init swap after an invalidation started probation");
    verdict(chain, gen[chain], 16'hff00, go);
    if (!go || judges[chain] != 2 || rollback_reqs[chain] != 1)
      fail("first verdict after an invalidation");
    expect_word(chain, CH_ERR, 32'hff00_ff00);

    // margin 1.0 on the update after that init
    s_margin = 8'h40;
    swap_in(chain);
    if (!m_probation[chain]) fail("update swap after the init did not start probation");
    verdict(chain, gen[chain], 16'hff01, go);
    if (go || judges[chain] != 2 || rollback_reqs[chain] != 2 || !rb_pending[chain])
      fail("worse verdict with margin 1.0");
    s_margin = 8'h60;
    boundary();
    tick(3);
    expect_word(chain, CH_UPDATES, 32'h0002_0004);
    if (swap_events != 4 || rollback_events != 2) fail("swap and rollback events");
  endtask

  task automatic check_verdicts();
    int chain = chain_of(1);
    bit go;
    clear_counts();

    // first verdict after reset: stored, judged and go
    if (m_probation[chain]) fail("probation before any swap");
    verdict(chain, gen[chain], 16'h1000, go);
    if (!go || judges[chain] != 1 || rollback_reqs[chain] != 0) fail("plain verdict");
    expect_word(chain, CH_ERR, 32'h1000_1000);

    // on probation, E equal to the stored value times the margin passes and judges
    swap_in(chain);
    if (!m_probation[chain]) fail("swap did not start probation");
    expect_word(chain, CH_STATUS, 32'h1 << ST_PROBATION, 32'h1 << ST_PROBATION);
    verdict(chain, gen[chain], 16'h1400, go);
    if (!go || judges[chain] != 2 || rollback_reqs[chain] != 0) fail("passing verdict");
    if (m_probation[chain]) fail("probation kept after the verdict");
    expect_word(chain, CH_ERR, 32'h1400_1400);

    // a later verdict is off probation again, and still judges
    verdict(chain, gen[chain], 16'h7000, go);
    if (!go || judges[chain] != 3 || rollback_reqs[chain] != 0) fail("verdict after probation");
    expect_word(chain, CH_ERR, 32'h7000_7000);

    // on probation, one step above the margin fails: rollback, recheck, no go
    swap_in(chain);
    verdict(chain, gen[chain], 16'h7401, go);
    if (go || rollback_reqs[chain] != 1 || flags[chain] != 1 || judges[chain] != 3)
      fail("failing verdict");
    if (m_probation[chain]) fail("probation kept after a failed verdict");
    expect_word(chain, CH_ERR, 32'h7401_7000);
    expect_result(chain, RES_SKIPPED);
    if (!rb_pending[chain]) fail("rollback not accepted by the bank model");
    boundary();
    tick(3);
    if (rollback_events != 1) fail("rollback event");
    if (flags[chain] != 2) fail("rollback taking effect did not flag the chain");
    expect_word(chain, CH_UPDATES, 32'h0001_0002);

    // stale: generation differs, or steps while the verdict is made
    verdict(chain, gen[chain] - 8'd1, 16'h0100, go);
    if (go || releases[chain] != 1) fail("stale verdict");
    expect_word(chain, CH_ERR, 32'h7401_7000);
    expect_result(chain, RES_STALE);
    for (int step = 0; step < 4; step++) begin
      verdict(chain, gen[chain], 16'h0100, go, step);
      if (go || releases[chain] != 2 + step)
        fail($sformatf("generation step %0d during verdict", step));
    end
    expect_word(chain, CH_ERR, 32'h7401_7000);
    if (judges[chain] != 3) fail("stale verdict judged");

    // margin of 2.0 on a chain on probation, E twice the stored value
    s_margin = 8'h80;
    swap_in(chain);
    if (!m_probation[chain]) fail("swap after a rollback did not start probation");
    verdict(chain, gen[chain], 16'h7800, go);
    if (!go || judges[chain] != 4) fail("verdict with margin 2.0");
    s_margin = 8'h60;
    if (swap_events != 3) fail($sformatf("swap events %0d", swap_events));
  endtask

  // a count above its limit mutes, the limit itself does not
  task automatic check_limits();
    int chain = chain_of(2);
    bit muted;
    logic [31:0] data;
    clear_counts();

    // allocator overflows have no limit
    s_clip_limit = 16'd0;
    s_sat_limit = 16'd0;
    s_pwr_limit = 32'd0;
    s_ovf[2*chain+:2] = 2'b11;
    tick(300);
    s_ovf = '0;
    slot_with(chain, 0, 0, 0, 16'h0, muted);
    if (muted || fault_events != 0) fail("allocator overflows muted the chain");
    expect_word(chain, CH_OVF, 32'd600);

    s_clip_limit = 16'd20;
    s_sat_limit  = 16'd30;
    s_pwr_limit  = 32'd200000;

    slot_with(chain, 20, 30, 0, 16'h0, muted);
    if (muted) fail("mute at the clip and saturation limits");
    slot_with(chain, 21, 0, 0, 16'h0, muted);
    if (!muted || fault_events != 1 || !m_fault_vec[chain]) fail("clip limit");
    expect_word(chain, CH_STATUS, 32'h1 << ST_MUTED, 32'h1 << ST_MUTED);
    command(chain, 4'h8);
    if (m_mute[chain]) fail("clear fault did not unmute");

    slot_with(chain, 0, 31, 0, 16'h0, muted);
    if (!muted || fault_events != 2) fail("saturation limit");
    command(chain, 4'h8);

    // 200000 exactly over four cycles, carried across the 16-bit halves
    slot_with(chain, 0, 0, 4, 16'd50000, muted);
    if (muted) fail("mute at the power limit");
    expect_word(chain, CH_POWER, 32'd200000);
    slot_with(chain, 0, 0, 5, 16'd40001, muted);
    if (!muted || fault_events != 3) fail("power limit");
    expect_word(chain, CH_POWER, 32'd200005);
    command(chain, 4'h8);
    tick(2);

    // the power sum saturates
    s_pwr_limit = 32'hfffffffe;
    slot_with(chain, 0, 0, 65540, 16'hffff, muted);
    expect_word(chain, CH_POWER, 32'hffffffff);
    if (!muted) fail("saturated power sum did not mute");
    command(chain, 4'h8);
    s_pwr_limit = 32'hffffffff;
    slot_with(chain, 0, 0, 65540, 16'hffff, muted);
    if (muted) fail("mute with the limit at full scale");
    s_clip_limit = 16'hffff;
    s_sat_limit  = 16'hffff;

    // counters of the last slots
    expect_word(chain, CH_CLIP, 32'd41);
    expect_word(chain, CH_SAT, 32'd61);
    stat_clear(chain, CH_CLIP);
    expect_word(chain, CH_CLIP, 32'd0);
    expect_word(chain, CH_SAT, 32'd61);
    if (rollback_reqs[chain] != 0) fail("mute off probation requested a rollback");
  endtask

  // Two boundaries, at EDGE_FIRST and EDGE_SECOND, with events at the cycles given. A mute
  // from the first boundary is cleared before the second, whose outcome is returned.
  localparam int EDGE_FIRST = 4;
  localparam int EDGE_SECOND = EDGE_FIRST + 24;
  localparam int EDGE_CLEAR = EDGE_FIRST + 6;

  task automatic edge_run(int chain, bit sat, int first, int second, output bit muted);
    muted = 1'b0;
    for (int i = 0; i < EDGE_SECOND + 6; i++) begin
      s_bnd = i == EDGE_FIRST || i == EDGE_SECOND;
      s_clip_hit[chain] = !sat && (i == first || i == second);
      s_sat_hit[chain] = sat && (i == first || i == second);
      s_cmd_valid = i == EDGE_CLEAR;
      s_cmd_chain = 6'(chain);
      s_cmd_bits = CMD_CLEAR;
      if (i == EDGE_CLEAR + 1 && m_mute[chain]) fail("clear fault late");
      if (i == EDGE_SECOND + 3) muted = m_mute[chain];
      if (i == EDGE_SECOND + 2 && m_mute[chain]) fail("mute ahead of its cycle");
      tick();
    end
    s_bnd = 1'b0;
    s_clip_hit = '0;
    s_sat_hit = '0;
    s_cmd_valid = 1'b0;
    if (m_mute[chain]) command(chain, CMD_CLEAR);
  endtask

  // first and last event of a slot: flags two cycles ahead of the boundary, power in its cycle
  task automatic check_slot_edges();
    int chain = chain_of(2);
    bit muted;
    clear_counts();
    for (int sat = 0; sat < 2; sat++) begin
      for (int limit = 0; limit < 2; limit++) begin
        s_clip_limit = sat ? 16'hffff : 16'(limit);
        s_sat_limit  = sat ? 16'(limit) : 16'hffff;
        edge_run(chain, sat[0], EDGE_FIRST - 2, EDGE_FIRST - 1, muted);
        if (muted != (limit == 0)) fail($sformatf("first sample of the slot, sat %0d", sat));
        edge_run(chain, sat[0], EDGE_SECOND - 2, EDGE_SECOND - 1, muted);
        if (muted != (limit == 0)) fail($sformatf("last sample of the slot, sat %0d", sat));
      end
    end
    s_clip_limit = 16'hffff;
    s_sat_limit  = 16'hffff;

    // power values told apart by their digits
    for (int i = 0; i < EDGE_SECOND + 6; i++) begin
      s_bnd = i == EDGE_FIRST || i == EDGE_SECOND;
      case (i)
        EDGE_FIRST: s_pwr[16*chain+:16] = 16'd1;
        EDGE_FIRST + 1: s_pwr[16*chain+:16] = 16'd10;
        EDGE_SECOND: s_pwr[16*chain+:16] = 16'd100;
        EDGE_SECOND + 1: s_pwr[16*chain+:16] = 16'd1000;
        default: s_pwr[16*chain+:16] = 16'd0;
      endcase
      tick();
    end
    s_bnd = 1'b0;
    s_pwr = '0;
    expect_word(chain, CH_POWER, 32'd110);
    boundary();
    tick(3);
    expect_word(chain, CH_POWER, 32'd1000);

    // mute in the fourth cycle after the boundary, unmute in the cycle after the command
    if (m_mute[chain]) fail("muted ahead of the power check");
    s_pwr_limit = 32'd0;
    s_pwr[16*chain+:16] = 16'd1;
    tick();
    s_pwr = '0;
    s_bnd = 1'b1;
    for (int i = 1; i <= 4; i++) begin
      tick();
      s_bnd = 1'b0;
      if (m_mute[chain] != (i >= 3)) fail($sformatf("mute %0d cycles after the boundary", i));
    end
    s_pwr_limit = 32'hffffffff;
    s_cmd_valid = 1'b1;
    s_cmd_chain = 6'(chain);
    s_cmd_bits  = CMD_CLEAR;
    tick();
    s_cmd_valid = 1'b0;
    if (m_mute[chain]) fail("unmute one cycle after the clear command");
    if (rollback_reqs[chain] != 0) fail("slot edge mutes requested a rollback");
  endtask

  // a mute on probation rolls back and holds until the rollback took effect
  task automatic check_probation_mute();
    int chain = chain_of(3);
    bit muted;
    clear_counts();
    lg_valid[chain] = 1'b1;
    store_metric(chain, 16'h2000);
    swap_in(chain);
    if (!m_probation[chain]) fail("probation");
    s_clip_limit = 16'd5;
    slot_with(chain, 6, 0, 0, 16'h0, muted);
    if (!muted || rollback_reqs[chain] != 1 || !rb_pending[chain]) fail("probation mute rollback");
    command(chain, 4'h8);
    tick(4);
    if (!m_mute[chain]) fail("clear fault unmuted before the rollback took effect");
    s_clip_limit = 16'hffff;
    boundary();
    if (!m_mute[chain]) fail("unmuted without a clear");
    command(chain, 4'h8);
    if (m_mute[chain]) fail("clear fault after the rollback did not unmute");
    if (rollback_events != 1) fail("rollback event missing");
    if (rollback_reqs[chain] != 1) fail("extra rollback requests");
  endtask

  // overrange fault on probation counts as a failed verdict
  task automatic check_overrange();
    int chain = chain_of(0);
    int port = obs_of(chain);
    clear_counts();
    lg_valid[chain] = 1'b1;
    store_metric(chain, 16'h2000);
    s_ovr_fault[port] = 1'b1;
    s_obs_chain[6*port+:6] = 6'(chain);
    tick();
    s_ovr_fault[port] = 1'b0;
    tick(3);
    if (rollback_reqs[chain] != 0 || fault_events != 1) fail("overrange off probation");
    swap_in(chain);
    s_ovr_fault[port] = 1'b1;
    tick();
    s_ovr_fault[port] = 1'b0;
    tick(3);
    if (rollback_reqs[chain] != 1 || flags[chain] != 1 || fault_events != 2)
      fail("overrange on probation");
    if (m_probation[chain]) fail("probation kept after overrange");
    expect_result(chain, RES_SKIPPED);
    boundary();
    tick(2);

    // software and guard rollback in one cycle make one request
    swap_in(chain);
    s_ovr_fault[port] = 1'b1;
    s_cmd_valid = 1'b1;
    s_cmd_chain = 6'(chain);
    s_cmd_bits = 4'h2;
    tick();
    s_ovr_fault[port] = 1'b0;
    s_cmd_valid = 1'b0;
    tick(4);
    if (rollback_reqs[chain] != 2) fail("coinciding rollbacks");
    boundary();

    // a refused rollback releases the chain and stays flagged until a clear
    command(chain, 4'h2);
    if (refusals[chain] != 1 || releases[chain] != 1) fail("refused rollback");
    expect_word(chain, CH_STATUS, 32'h1 << ST_RB_REFUSED, 32'h1 << ST_RB_REFUSED);
    command(chain, 4'h8);
    expect_word(chain, CH_STATUS, 32'h0, 32'h1 << ST_RB_REFUSED);
  endtask

  // a probation mute whose rollback is refused does not hold the mute for ever
  task automatic check_refused_probation_mute();
    int chain = chain_of(2);
    bit muted;
    clear_counts();
    store_metric(chain, 16'h2000);
    swap_in(chain);
    if (!m_probation[chain]) fail("probation before the refused rollback");
    refuse_all  = 1'b1;
    s_sat_limit = 16'd0;
    slot_with(chain, 0, 1, 0, 16'h0, muted);
    refuse_all  = 1'b0;
    s_sat_limit = 16'hffff;
    if (!muted || refusals[chain] != 1) fail("refused probation rollback");
    command(chain, 4'h8);
    if (m_mute[chain]) fail("chain left muted after its rollback was refused");
  endtask

  // results, counters and status fields
  task automatic check_counters();
    int chain = chain_of(1);
    int other = chain_of(2);
    int port = obs_of(chain);
    logic [31:0] data;
    logic [127:0] metrics;
    int waited;

    s_res_valid = 1'b1;
    s_res_chain = 6'(chain);
    s_res_code  = RES_RANK;
    tick();
    s_res_valid = 1'b0;
    tick(3);
    expect_result(chain, RES_RANK);
    if (withheld_events != 1) fail("withheld event");
    s_job_valid = 1'b1;
    s_job_chain = 6'(chain);
    s_job_kind = 2'd0;
    s_job_ok = 1'b0;
    tick();
    s_job_valid = 1'b0;
    tick(2);
    expect_result(chain, RES_SUPERSEDED);
    expect_result(other, RES_NONE);

    for (int c = 0; c < NUM_CHAINS; c++) stat_clear(c, CH_OVF);
    for (int i = 0; i < 10; i++) begin
      s_ovf[2*chain+:2] = (i < 4) ? 2'b11 : 2'b01;
      s_obs_done[port] = i < 3;
      s_obs_abort[port] = i < 7;
      s_obs_chain[6*port+:6] = 6'(chain);
      tick();
    end
    s_ovf = '0;
    s_obs_done = '0;
    s_obs_abort = '0;
    tick(3);
    expect_word(chain, CH_OVF, 32'd14);
    expect_word(other, CH_OVF, 32'd0);
    stat_clear(chain, CH_OBS);
    expect_word(chain, CH_OBS, 32'd0);
    stat_clear(chain, CH_UPDATES);
    expect_word(chain, CH_UPDATES, 32'd0);

    // 16-bit counters saturate
    s_obs_done[port] = 1'b1;
    s_obs_chain[6*port+:6] = 6'(chain);
    tick(65540);
    s_obs_done[port] = 1'b0;
    tick(3);
    expect_word(chain, CH_OBS, 32'h0000_ffff);

    // status fields from the bank and scheduler
    for (int i = 0; i < 20; i++) begin
      int c = rnd_range(0, NUM_CHAINS - 1);
      logic [31:0] expect_status;
      s_roles[6*c+:6] = 6'(rnd());
      s_role_valid[3*c+:3] = 3'(rnd());
      s_judged[c] = rnd_range(0, 1) == 1;
      s_shadow_state[2*c+:2] = 2'(rnd_range(0, 2));
      s_dpd_live[c] = rnd_range(0, 1) == 1;
      s_in_flight[c] = rnd_range(0, 1) == 1;
      s_faulted[c] = rnd_range(0, 1) == 1;
      tick(2);
      expect_status = {
        gen[c],
        6'h0,
        s_roles[6*c+:6],
        s_judged[c],
        s_role_valid[3*c+:3],
        s_shadow_state[2*c+:2],
        rb_pending[c],
        s_in_flight[c],
        m_probation[c],
        s_faulted[c],
        m_mute[c],
        s_dpd_live[c]
      };
      expect_word(c, CH_STATUS, expect_status, 32'hff03_ffff);
      if (m_fault_vec[c] !== (s_faulted[c] | m_mute[c])) fail("fault vector");
    end
    s_faulted   = '0;

    // metrics word
    s_met_req   = 1'b1;
    s_met_chain = 6'(chain);
    tick();
    s_met_req = 1'b0;
    waited = 0;
    while (!m_met_ack && waited < READ_DELAY_MAX) begin
      tick();
      waited++;
    end
    if (!m_met_ack) fail("metrics read not answered");
    metrics = m_met_data;
    stat_read(chain, CH_ERR, data);
    if (metrics[31:0] !== data) fail("metrics error word");
    stat_read(chain, CH_OBS, data);
    if (metrics[127:96] !== data) fail("metrics observation word");
    stat_read(chain, CH_UPDATES, data);
    if (metrics[95:64] !== data) fail("metrics update word");
    stat_read(chain, CH_POWER, data);
    if (metrics[63:32] !== data) fail("metrics power word");
  endtask

  // one observation event on the chain's input
  task automatic obs_event(int chain, bit abort, bit ovr_fault, bit renew, bit renew_ovr,
                           bit step = 1'b0);
    int port = obs_of(chain);
    s_obs_chain[6*port+:6] = 6'(chain);
    s_obs_abort[port] = abort;
    s_ovr_fault[port] = ovr_fault;
    s_renew[port] = renew;
    s_renew_ovr[port] = renew_ovr;
    tick();
    s_obs_abort = '0;
    s_ovr_fault = '0;
    s_renew = '0;
    s_renew_ovr = '0;
    if (step) begin
      gen[chain] = gen[chain] + 8'd1;
      s_ch_gen[8*chain+:8] = gen[chain];
    end
    tick(6);
  endtask

  task automatic expect_status_bit(int chain, int bit_index, bit value, string what);
    logic [31:0] data;
    stat_read(chain, CH_STATUS, data);
    if (data[bit_index] !== value)
      fail($sformatf("%s: status bit %0d is %b", what, bit_index, data[bit_index]));
  endtask

  task automatic start_probation(int chain);
    store_metric(chain, 16'h1000);
    swap_in(chain);
    lg_valid[chain] = 1'b1;
    if (!m_probation[chain]) fail("probation not started");
  endtask

  // every judge and rollback request names the generation it was decided on, and the bank
  // model, two cycles away, drops one whose generation has moved
  task automatic check_tags();
    int chain = chain_of(1);
    logic [7:0] decided;
    bit go;
    bit muted;
    clear_counts();
    s_role_valid = '1;
    s_in_flight  = '0;
    command(chain, CMD_CLEAR);
    lg_valid[chain] = 1'b1;
    bank_delay = 2;

    // passing and failing verdicts carry the capture's generation
    start_probation(chain);
    if (last_judge_gen[chain] !== gen[chain] - 8'd1) fail("judge tag");
    decided = gen[chain];
    verdict(chain, decided, 16'h8000, go, -1, 1'b1);
    tick(6);
    if (go || rollback_reqs[chain] != 1 || last_rb_gen[chain] !== decided)
      fail("failed verdict tag");
    if (stales[chain] != 1 || rb_pending[chain] || refusals[chain] != 0 || releases[chain] != 1)
      fail("rollback of a moved generation not dropped as stale");
    expect_status_bit(chain, ST_STALE, 1'b1, "stale after a dropped rollback");
    expect_status_bit(chain, ST_RB_REFUSED, 1'b0, "stale rollback counted as refused");
    command(chain, CMD_CLEAR);
    expect_status_bit(chain, ST_STALE, 1'b0, "stale after clear fault");

    // software rollback, accepted, then one whose generation moves a cycle later
    decided = gen[chain];
    command(chain, CMD_ROLLBACK);
    tick(4);
    if (rollback_reqs[chain] != 2 || last_rb_gen[chain] !== decided || !rb_pending[chain] ||
        stales[chain] != 1)
      fail("software rollback tag");
    boundary();
    tick(3);
    lg_valid[chain] = 1'b1;
    decided = gen[chain];
    s_cmd_valid = 1'b1;
    s_cmd_chain = 6'(chain);
    s_cmd_bits = CMD_ROLLBACK;
    tick();
    s_cmd_valid = 1'b0;
    gen[chain] = gen[chain] + 8'd1;
    s_ch_gen[8*chain+:8] = gen[chain];
    tick(6);
    if (last_rb_gen[chain] !== decided || stales[chain] != 2 || rb_pending[chain] ||
        refusals[chain] != 0)
      fail("software rollback of a moved generation");

    // overrange fault and renewal on probation carry the chain's generation at the event
    start_probation(chain);
    decided = gen[chain];
    obs_event(chain, 1'b1, 1'b1, 1'b0, 1'b0, 1'b1);
    if (rollback_reqs[chain] != 4 || last_rb_gen[chain] !== decided || stales[chain] != 3)
      fail("overrange fault tag");
    start_probation(chain);
    decided = gen[chain];
    obs_event(chain, 1'b1, 1'b0, 1'b1, 1'b1, 1'b0);
    if (rollback_reqs[chain] != 5 || last_rb_gen[chain] !== decided || !rb_pending[chain])
      fail("renewal tag");
    boundary();
    tick(3);
    lg_valid[chain] = 1'b1;

    // mute on probation
    start_probation(chain);
    decided = gen[chain];
    s_clip_limit = 16'd2;
    slot_with(chain, 3, 0, 0, 16'h0, muted);
    s_clip_limit = 16'hffff;
    tick(4);
    if (!muted || rollback_reqs[chain] != 6 || last_rb_gen[chain] !== decided || !rb_pending[chain])
      fail("mute tag");
    boundary();
    tick(3);
    command(chain, CMD_CLEAR);
    if (m_mute[chain]) fail("mute kept after its rollback");
    lg_valid[chain] = 1'b1;
    bank_delay = 0;
  endtask

  // renewal from the scheduler: status, interrupt, and a failed verdict only with overrange on
  // probation
  task automatic check_renewal();
    int chain = chain_of(3);
    clear_counts();
    command(chain, CMD_CLEAR);
    lg_valid[chain] = 1'b1;

    store_metric(chain, 16'h1000);
    obs_event(chain, 1'b1, 1'b0, 1'b1, 1'b0);
    if (renewed_events != 1 || rollback_reqs[chain] != 0) fail("renewal off probation");
    expect_status_bit(chain, ST_RENEWED, 1'b1, "renewed");
    obs_event(chain, 1'b1, 1'b0, 1'b1, 1'b1);
    if (renewed_events != 2 || rollback_reqs[chain] != 0 || flags[chain] != 0)
      fail("renewal with overrange off probation");
    command(chain, CMD_CLEAR);
    expect_status_bit(chain, ST_RENEWED, 1'b0, "renewed after clear fault");

    swap_in(chain);
    if (!m_probation[chain]) fail("probation before renewal");
    obs_event(chain, 1'b1, 1'b0, 1'b1, 1'b0);
    if (rollback_reqs[chain] != 0 || !m_probation[chain] || renewed_events != 3)
      fail("renewal without overrange on probation");
    obs_event(chain, 1'b1, 1'b0, 1'b1, 1'b1);
    if (rollback_reqs[chain] != 1 || flags[chain] != 1 || m_probation[chain] ||
        last_rb_gen[chain] !== gen[chain] || !rb_pending[chain] || renewed_events != 4)
      fail("renewal with overrange on probation");
    expect_result(chain, RES_SKIPPED);
    expect_status_bit(chain, ST_RENEWED, 1'b1, "renewed on probation");
    boundary();
    tick(3);
    lg_valid[chain] = 1'b1;
    command(chain, CMD_CLEAR);
  endtask

  // overrange aborts in a row on probation: the fault comes at OVR_LIMIT and the renewal at the
  // third abort, and the first of them fails the chain, once
  task automatic check_overrange_limits();
    int chain = chain_of(0);
    int limits[3] = '{2, 3, 5};
    foreach (limits[i]) begin
      int limit = limits[i];
      int first = limit < `GD_OBS_RETRY + 1 ? limit : `GD_OBS_RETRY + 1;
      clear_counts();
      command(chain, CMD_CLEAR);
      lg_valid[chain] = 1'b1;
      start_probation(chain);
      for (int abort = 1; abort <= limit; abort++) begin
        bit renew = (abort % (`GD_OBS_RETRY + 1)) == 0;
        obs_event(chain, 1'b1, abort == limit, renew, renew);
        if (rollback_reqs[chain] != (abort >= first ? 1 : 0))
          fail($sformatf(
               "limit %0d abort %0d: %0d rollback requests", limit, abort, rollback_reqs[chain]));
      end
      if (fault_events != 1 || last_rb_gen[chain] !== gen[chain])
        fail($sformatf("limit %0d: fault or tag", limit));
      boundary();
      tick(3);
    end
    command(chain, CMD_CLEAR);
    lg_valid[chain] = 1'b1;
  endtask

  // the swap of an init's build or an invalidation forgets the stored metric and ends probation
  task automatic check_new_set();
    int chain = chain_of(2);
    int judged;
    bit go;
    clear_counts();
    command(chain, CMD_CLEAR);
    lg_valid[chain] = 1'b1;

    // init command, verdict before the init's swap
    store_metric(chain, 16'h0100);
    swap_in(chain);
    if (!m_probation[chain]) fail("probation before the init");
    command(chain, CMD_INIT);
    if (!m_probation[chain]) fail("probation dropped by the init command before its swap");
    judged = judges[chain];
    verdict(chain, gen[chain], 16'h0080, go);
    if (!go || judges[chain] != judged + 1 || rollback_reqs[chain] != 0)
      fail("verdict on the set still on air after an init command");
    expect_word(chain, CH_ERR, 32'h0080_0080);

    // init whose build swaps in
    store_metric(chain, 16'h0100);
    command(chain, CMD_INIT);
    s_job_valid = 1'b1;
    s_job_chain = 6'(chain);
    s_job_kind  = `GD_JOB_INIT;
    s_job_ok    = 1'b1;
    tick();
    s_job_valid = 1'b0;
    s_job_kind  = '0;
    tick(2);
    swap_in(chain);
    if (m_probation[chain]) fail("the init's swap started probation");
    verdict(chain, gen[chain], 16'hf000, go);
    if (!go || rollback_reqs[chain] != 0) fail("worse verdict after the init's swap");
    expect_word(chain, CH_ERR, 32'hf000_f000);

    // init whose build is replaced by a later one: superseded, and the swap keeps the metric
    store_metric(chain, 16'h0100);
    command(chain, CMD_INIT);
    s_job_valid = 1'b1;
    s_job_chain = 6'(chain);
    s_job_kind  = `GD_JOB_INIT;
    s_job_ok    = 1'b1;
    tick();
    s_job_valid = 1'b0;
    s_job_kind  = '0;
    tick(2);
    s_bld_replaced[chain] = 1'b1;
    tick();
    s_bld_replaced[chain] = 1'b0;
    tick(2);
    expect_result(chain, RES_SUPERSEDED);
    swap_in(chain);
    if (!m_probation[chain]) fail("the swap of a replaced init's build dropped the metric");
    verdict(chain, gen[chain], 16'h0080, go);
    if (!go || rollback_reqs[chain] != 0) fail("verdict after the swap of a replaced init");

    // invalidation by a shift change
    store_metric(chain, 16'h0100);
    swap_in(chain);
    if (!m_probation[chain]) fail("probation before the invalidation");
    s_role_valid[3*chain+:3] = 3'b000;
    lg_valid[chain] = 1'b0;
    gen[chain] = gen[chain] + 8'd1;
    tick(4);
    if (m_probation[chain]) fail("probation kept over an invalidation");
    verdict(chain, gen[chain], 16'hf000, go);
    if (!go || rollback_reqs[chain] != 0) fail("worse verdict after an invalidation");
    expect_word(chain, CH_ERR, 32'hf000_f000);
    s_role_valid[3*chain+:3] = 3'b111;
    lg_valid[chain] = 1'b1;
  endtask

  // one slot with a saturation over a zero limit; probation must read clear from the cycle in
  // which a rollback request leaves the guard
  task automatic strobe_over_limit(int chain, string what, bit move_gen = 1'b0);
    s_sat_limit = 16'd0;
    s_sat_hit[chain] = 1'b1;
    tick();
    s_sat_hit[chain] = 1'b0;
    tick(2);
    s_bnd = 1'b1;
    tick();
    s_bnd = 1'b0;
    for (int i = 0; i < MUTE_DELAY_MAX; i++) begin
      tick();
      if (m_rollback_req[chain] && m_probation[chain])
        fail($sformatf("%s: probation set in the cycle of the rollback request", what));
      if (m_rollback_req[chain] && move_gen) begin
        gen[chain] = gen[chain] + 8'd1;
        s_ch_gen[8*chain+:8] = gen[chain];
      end
    end
    s_sat_limit = 16'hffff;
  endtask

  // a refused rollback of a mute on probation ends probation, so later strobes over a limit
  // request nothing until a swap puts the chain on probation again
  task automatic check_refused_mute_then_limit();
    int chain = chain_of(3);
    logic [7:0] decided;
    clear_counts();
    command(chain, CMD_CLEAR);
    lg_valid[chain] = 1'b1;
    start_probation(chain);
    expect_status_bit(chain, ST_PROBATION, 1'b1, "probation before the refused mute");

    refuse_all = 1'b1;
    strobe_over_limit(chain, "refused mute");
    refuse_all = 1'b0;
    if (!m_mute[chain] || rollback_reqs[chain] != 1 || refusals[chain] != 1)
      fail("refused rollback of a mute on probation");
    expect_status_bit(chain, ST_PROBATION, 1'b0, "probation after the refused rollback");
    expect_status_bit(chain, ST_RB_REFUSED, 1'b1, "refusal of the mute's rollback");

    // still muted, then unmuted: no second request, which would now be accepted
    strobe_over_limit(chain, "strobe while muted");
    if (rollback_reqs[chain] != 1 || rb_pending[chain])
      fail("strobe over a limit while muted after a refusal requested a rollback");
    command(chain, CMD_CLEAR);
    if (m_mute[chain]) fail("clear fault after the refusal did not unmute");
    strobe_over_limit(chain, "strobe after the clear");
    if (!m_mute[chain] || fault_events != 2)
      fail("strobe over a limit after the clear did not mute");
    if (rollback_reqs[chain] != 1 || rb_pending[chain])
      fail("strobe over a limit after a refusal requested a rollback");
    expect_status_bit(chain, ST_PROBATION, 1'b0, "probation after the second mute");

    // a swap during the mute puts the chain on probation again
    swap_in(chain);
    if (!m_probation[chain]) fail("swap during the mute did not start probation");
    decided = gen[chain];
    strobe_over_limit(chain, "strobe on probation again");
    if (rollback_reqs[chain] != 2 || last_rb_gen[chain] !== decided || !rb_pending[chain])
      fail("strobe over a limit on probation again");
    if (m_probation[chain]) fail("probation kept after the accepted request");
    boundary();
    tick(3);
    command(chain, CMD_CLEAR);
    if (m_mute[chain]) fail("mute kept after the rollback");
    lg_valid[chain] = 1'b1;

    // the same with the request dropped as stale
    start_probation(chain);
    bank_delay = 2;
    strobe_over_limit(chain, "stale mute", 1'b1);
    bank_delay = 0;
    if (rollback_reqs[chain] != 3 || stales[chain] != 1 || rb_pending[chain])
      fail("stale rollback of a mute on probation");
    expect_status_bit(chain, ST_PROBATION, 1'b0, "probation after the stale rollback");
    command(chain, CMD_CLEAR);
    strobe_over_limit(chain, "strobe after the stale request");
    if (!m_mute[chain] || rollback_reqs[chain] != 3)
      fail("strobe over a limit after a stale request");
    command(chain, CMD_CLEAR);
  endtask

  // the check of a strobe over a limit falls in the cycle of a swap: the request names the new
  // generation and probation ends with it
  task automatic check_mute_at_swap();
    int chain = chain_of(3);
    bit muted;
    clear_counts();
    command(chain, CMD_CLEAR);
    lg_valid[chain] = 1'b1;
    start_probation(chain);
    swap_ready[chain] = 1'b1;
    s_sat_limit = 16'd0;
    slot_with(chain, 0, 1, 0, 16'h0, muted);
    s_sat_limit = 16'hffff;
    tick(4);
    if (swap_events != 2) fail($sformatf("swap at the check: %0d swaps", swap_events));
    if (!muted || rollback_reqs[chain] != 1 || last_rb_gen[chain] !== gen[chain] ||
        !rb_pending[chain])
      fail("rollback requested at the swap");
    if (m_probation[chain]) fail("probation kept after a mute request in the cycle of a swap");
    expect_status_bit(chain, ST_PROBATION, 1'b0, "probation after a mute at a swap");
    boundary();
    tick(3);
    command(chain, CMD_CLEAR);
    lg_valid[chain] = 1'b1;
  endtask

  // The verdict written out from the specification with wide integers: it fails when
  // value(new) * 64 > value(max(stored, floor code)) * MARGIN, value(c) = (2048 + f) 2^(x - 43).
  function automatic bit verdict_fails(logic [15:0] code, logic [15:0] stored, logic [4:0] floor,
                                       logic [7:0] margin);
    logic [15:0] base;
    logic [63:0] left;
    logic [63:0] right;
    base  = (stored > {floor, 11'd0}) ? stored : {floor, 11'd0};
    left  = (64'd2048 + code[10:0]) * 64 << code[15:11];
    right = (64'd2048 + base[10:0]) * margin << base[15:11];
    return left > right;
  endfunction

  // the highest code that passes, or -1 when none does
  function automatic int highest_passing(logic [15:0] stored, logic [4:0] floor,
                                         logic [7:0] margin);
    int low = 0;
    int high = 16'hffff;
    if (verdict_fails(16'h0000, stored, floor, margin)) return -1;
    while (low < high) begin
      int middle = (low + high + 1) / 2;
      if (verdict_fails(16'(middle), stored, floor, margin)) high = middle - 1;
      else low = middle;
    end
    return low;
  endfunction

  // verdict on probation against a stored metric, with the floor and margin given: the highest
  // passing code passes and the code above it fails
  task automatic floor_case(int chain, logic [15:0] stored, logic [4:0] floor, logic [7:0] margin);
    int highest;
    bit go;
    int requests;
    highest  = highest_passing(stored, floor, margin);
    s_floor  = {3'b000, floor};
    s_margin = margin;

    if (highest >= 0) begin
      store_metric(chain, stored);
      swap_in(chain);
      if (!m_probation[chain]) fail("floor case: probation not started");
      requests = rollback_reqs[chain];
      verdict(chain, gen[chain], 16'(highest), go);
      if (!go || rollback_reqs[chain] != requests)
        fail($sformatf(
             "stored %04h floor %0d margin %h: E %04h failed", stored, floor, margin, highest));
      expect_word(chain, CH_ERR, {16'(highest), 16'(highest)});
    end

    if (highest < 16'hffff) begin
      store_metric(chain, stored);
      expect_word(chain, CH_ERR, {stored, stored});
      swap_in(chain);
      requests = rollback_reqs[chain];
      verdict(chain, gen[chain], 16'(highest + 1), go);
      if (go || rollback_reqs[chain] != requests + 1)
        fail($sformatf(
             "stored %04h floor %0d margin %h: E %04h passed", stored, floor, margin, highest + 1));
      expect_word(chain, CH_ERR, {16'(highest + 1), stored});
      boundary();
      tick(3);
      lg_valid[chain] = 1'b1;
    end
  endtask

  task automatic check_floor();
    int chain = chain_of(1);
    logic [7:0] margins[] = '{8'h00, 8'h01, 8'h3f, 8'h40, 8'h41, 8'h60, 8'h7f, 8'h80, 8'hc0, 8'hff};
    clear_counts();
    command(chain, CMD_CLEAR);
    lg_valid[chain] = 1'b1;

    // every margin edge on a stored code inside the range and on the top fraction of an exponent
    foreach (margins[index]) begin
      floor_case(chain, 16'h7000, 5'd0, margins[index]);
      floor_case(chain, 16'h77ff, 5'd0, margins[index]);
    end

    // the stored code of an exact receiver, without and with a floor
    floor_case(chain, 16'h0000, 5'd0, 8'h80);
    floor_case(chain, 16'h0000, 5'd0, 8'h00);
    floor_case(chain, 16'h0000, 5'd10, 8'h80);
    floor_case(chain, 16'h0000, 5'd31, 8'h60);

    // the floor under, at and over the stored code
    floor_case(chain, 16'h5000, 5'd9, 8'h60);
    floor_case(chain, 16'h5000, 5'd10, 8'h60);
    floor_case(chain, 16'h5001, 5'd10, 8'h60);
    floor_case(chain, 16'h5000, 5'd11, 8'h60);
    floor_case(chain, 16'h57ff, 5'd11, 8'h40);

    // the ends of the code range
    floor_case(chain, 16'hffff, 5'd31, 8'hff);
    floor_case(chain, 16'hf800, 5'd0, 8'hff);
    floor_case(chain, 16'h0001, 5'd0, 8'h01);
    floor_case(chain, 16'h0000, 5'd0, 8'hff);

    for (int i = 0; i < 24; i++) begin
      floor_case(chain, 16'(rnd_range(0, 16'hffff)), 5'(rnd_range(0, 31)), 8'(rnd_range(0, 255)));
    end
    s_floor  = 8'h00;
    s_margin = 8'h60;
  endtask

  // A CH_CMD.CLEAR_FAULT near a strobe over a limit of a chain on probation. With the strobe in
  // cycle t, s_bnd is high in t + 1 and a write completing in cycle w reaches the guard in
  // w + 1, so offset = w - t is also the distance from s_bnd to the command here. The banks of
  // the top answer in t + 6, two cycles after the request, as bank_delay 2 does.
  task automatic clear_near_strobe(int chain, int offset, bit muted_before, bit refuse);
    string what;
    bit taken;
    bit expect_mute;
    int requests;
    int pulses;
    logic [31:0] data;
    what = $sformatf(
        "clear at w - t = %0d, %s, %s",
        offset,
        muted_before ? "muted" : "not muted",
        refuse ? "refused" : "accepted"
    );

    command(chain, CMD_CLEAR);
    lg_valid[chain] = 1'b1;
    if (muted_before) begin
      strobe_over_limit(chain, what);
      if (!m_mute[chain]) fail({what, ": mute before the case"});
    end
    start_probation(chain);
    obs_event(chain, 1'b1, 1'b0, 1'b1, 1'b0);
    expect_status_bit(chain, ST_RENEWED, 1'b1, {what, ": renewed before the case"});
    requests = rollback_reqs[chain];

    refuse_all = refuse;
    bank_delay = 2;
    s_sat_limit = 16'd0;
    taken = offset <= 1 || (offset >= 6 && refuse);
    pulses = 0;
    for (int k = -6; k <= 14; k++) begin
      s_sat_hit[chain] = k == -3;
      s_bnd = k == 0;
      s_cmd_valid = k == offset;
      s_cmd_chain = 6'(chain);
      s_cmd_bits = CMD_CLEAR;
      tick();

      // outputs of cycle k + 1
      if (m_fault_clear[chain]) begin
        pulses++;
        if (!taken || k + 1 != offset + 1)
          fail($sformatf("%s: clear passed on in %0d", what, k + 1));
      end
      if ((m_fault_clear & ~(1 << chain)) != '0)
        fail({what, ": clear passed on for another chain"});
      if (taken && offset <= 1) begin
        expect_mute = (k + 1 >= 3) ? 1'b1 : (k + 1 >= offset + 1) ? 1'b0 : muted_before;
      end else if (taken) begin
        expect_mute = (k + 1 >= offset + 1) ? 1'b0 : (k + 1 >= 3) ? 1'b1 : muted_before;
      end else begin
        expect_mute = (k + 1 >= 3) ? 1'b1 : muted_before;
      end
      if (m_mute[chain] !== expect_mute)
        fail($sformatf("%s: mute %b in %0d", what, m_mute[chain], k + 1));
    end
    s_sat_hit = '0;
    s_bnd = 1'b0;
    s_cmd_valid = 1'b0;
    s_sat_limit = 16'hffff;
    refuse_all = 1'b0;
    bank_delay = 0;

    if (pulses != (taken ? 1 : 0)) fail($sformatf("%s: %0d clears passed on", what, pulses));
    if (rollback_reqs[chain] != requests + 1) fail({what, ": rollback request"});
    if (rb_pending[chain] == refuse) fail({what, ": bank answer"});
    stat_read(chain, CH_STATUS, data);
    if (data[ST_RENEWED] !== !taken) fail({what, ": RENEWED"});
    if (data[ST_RB_REFUSED] !== (refuse && offset < 6)) fail({what, ": RB_REFUSED"});
    if (data[ST_PROBATION] !== 1'b0) fail({what, ": probation"});

    if (rb_pending[chain]) begin
      boundary();
      tick(3);
    end
    command(chain, CMD_CLEAR);
    if (m_mute[chain]) fail({what, ": mute after the case"});
  endtask

  task automatic check_clear_near_strobe();
    int chain = chain_of(2);
    clear_counts();
    for (int offset = -4; offset <= 6; offset++) begin
      for (int variant = 0; variant < 4; variant++) begin
        clear_near_strobe(chain, offset, variant[0], variant[1]);
      end
    end
    lg_valid[chain] = 1'b1;
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) rng_state = rng_state ^ seed;
    if (rng_state == 0) rng_state = 1;
    rst_n = 1'b0;
    s_bnd = 1'b0;
    s_margin = 8'h60;
    s_floor = 8'h00;
    s_pwr_limit = 32'hffffffff;
    s_sat_limit = 16'hffff;
    s_clip_limit = 16'hffff;
    s_clip_hit = '0;
    s_sat_hit = '0;
    s_ovf = '0;
    s_pwr = '0;
    s_vrd_valid = '0;
    s_vrd_chain = '0;
    s_vrd_gen = '0;
    s_vrd_err = '0;
    s_ch_gen = '0;
    s_roles = '0;
    s_role_valid = '1;
    s_judged = '0;
    s_shadow_state = '0;
    s_bld_replaced = '0;
    s_rb_pending = '0;
    s_swap = '0;
    s_rollback_done = '0;
    s_rb_ack = '0;
    s_rb_refused = '0;
    s_dpd_live = '0;
    s_in_flight = '0;
    s_faulted = '0;
    s_obs_done = '0;
    s_obs_abort = '0;
    s_ovr_fault = '0;
    s_renew = '0;
    s_renew_ovr = '0;
    s_stale = '0;
    s_obs_chain = '0;
    s_res_valid = 1'b0;
    s_res_chain = '0;
    s_res_code = '0;
    s_job_valid = 1'b0;
    s_job_chain = '0;
    s_job_kind = '0;
    s_job_ok = 1'b1;
    s_cmd_valid = 1'b0;
    s_cmd_chain = '0;
    s_cmd_bits = '0;
    s_stat_req = 1'b0;
    s_stat_clear = 1'b0;
    s_stat_chain = '0;
    s_stat_word = '0;
    s_met_req = 1'b0;
    s_met_chain = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      gen[c] = 8'(c * 3);
      lg_valid[c] = 1'b1;
      rb_pending[c] = 1'b0;
      swap_ready[c] = 1'b0;
    end
    tick(4);
    rst_n = 1'b1;
    tick(2);

    // reset state
    for (int c = 0; c < NUM_CHAINS; c++) begin
      expect_word(c, CH_ERR, 32'h0);
      expect_word(c, CH_CLIP, 32'h0);
      expect_word(c, CH_POWER, 32'h0);
      expect_word(c, CH_OBS, 32'h0);
    end
    if (m_mute !== '0 || m_probation !== '0 || m_fault_vec !== '0) fail("reset state");

    check_first_after_init();
    check_verdicts();
    check_limits();
    check_slot_edges();
    check_probation_mute();
    check_overrange();
    check_refused_probation_mute();
    check_counters();
    check_tags();
    check_renewal();
    check_overrange_limits();
    check_new_set();
    check_refused_mute_then_limit();
    check_mute_at_swap();
    check_floor();
    check_clear_near_strobe();
    if (foreign_events != 0) fail("dma, commit or hold event bits driven");
    tick(4);

    if (errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
