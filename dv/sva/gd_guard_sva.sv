`include "gd_defs.vh"

module gd_guard_sva #(
    parameter int NUM_CHAINS = 64,
    parameter int NUM_OBS    = 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    bnd,
    input logic [     NUM_OBS-1:0] vrd_valid,
    input logic [   6*NUM_OBS-1:0] vrd_chain,
    input logic [   8*NUM_OBS-1:0] vrd_gen,
    input logic [     NUM_OBS-1:0] vrd_ack,
    input logic [     NUM_OBS-1:0] vrd_go,
    input logic [8*NUM_CHAINS-1:0] ch_gen,
    input logic [3*NUM_CHAINS-1:0] role_valid,
    input logic [  NUM_CHAINS-1:0] swap,
    input logic [  NUM_CHAINS-1:0] rollback_done,
    input logic [  NUM_CHAINS-1:0] rb_ack,
    input logic [  NUM_CHAINS-1:0] bld_replaced,
    input logic                    stat_req,
    input logic                    stat_clear,
    input logic                    stat_ack,
    input logic                    met_req,
    input logic                    met_ack,
    input logic                    cmd_valid,
    input logic [             5:0] cmd_chain,
    input logic [             3:0] cmd_bits,
    input logic [  NUM_CHAINS-1:0] mute,
    input logic [  NUM_CHAINS-1:0] probation,
    input logic [  NUM_CHAINS-1:0] judge,
    input logic [8*NUM_CHAINS-1:0] judge_gen,
    input logic [  NUM_CHAINS-1:0] rollback_req,
    input logic [8*NUM_CHAINS-1:0] rollback_gen,
    input logic                    job_valid,
    input logic [             5:0] job_chain,
    input logic [             1:0] job_kind,
    input logic                    job_ok,
    input logic [  NUM_CHAINS-1:0] faulted,
    input logic [  NUM_CHAINS-1:0] fault_vec,
    input logic [   `GD_IRQ_W-1:0] irq_event
);

  localparam int CMD_CLEAR_FAULT = 3;

  // Cycles since the unit left reset, up to the deepest look-back. A property that compares with
  // earlier cycles starts only once every cycle it reaches was out of reset, because the edge
  // that applies a reset of one cycle already changes the registers it compares.
  int run_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_cycles <= 0;
    end else if (run_cycles < 5) begin
      run_cycles <= run_cycles + 1;
    end
  end

  // verdict handshake
  for (genvar obs = 0; obs < NUM_OBS; obs++) begin : g_obs
    a_go_with_ack :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) vrd_go[obs] |-> vrd_ack[obs]);

    a_ack_pulse :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && vrd_ack[obs] |=> !vrd_ack[obs]);

    a_ack_requested :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) run_cycles >= 5 && vrd_ack[obs] |-> $past(
        vrd_valid[obs], 5
    ));
  end

  // status and metrics reads answer in time
  a_stat_answer :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && (stat_req || stat_clear) |-> ##[1:7] stat_ack);

  a_met_answer :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && met_req |-> ##[1:7] met_ack);

  // per chain views kept at module level, because Verilator 5.052 reads a net declared inside a
  // generate block from the first iteration when a concurrent assertion samples it
  logic [  NUM_CHAINS-1:0] go_chain;
  logic [  NUM_CHAINS-1:0] metric_reg;
  logic [  NUM_CHAINS-1:0] has_metric;
  logic [8*NUM_CHAINS-1:0] gen_prev_reg;
  logic [  NUM_CHAINS-1:0] init_built_reg;
  logic [  NUM_CHAINS-1:0] init_job;
  logic [  NUM_CHAINS-1:0] invalidated;
  logic [  NUM_CHAINS-1:0] new_set;
  logic [8*NUM_CHAINS-1:0] go_gen;
  logic [8*NUM_CHAINS-1:0] done_gen;
  logic [  NUM_CHAINS-1:0] done_chain;

  for (genvar chain = 0; chain < NUM_CHAINS; chain++) begin : g_chain
    assign init_job[chain] = job_valid && job_kind == `GD_JOB_INIT && job_chain == 6'(chain);

    // answered verdicts of this chain and the generation of their capture
    always_comb begin
      go_chain[chain] = 1'b0;
      done_chain[chain] = 1'b0;
      go_gen[8*chain+:8] = '0;
      done_gen[8*chain+:8] = '0;
      for (int obs = 0; obs < NUM_OBS; obs++) begin
        if (vrd_ack[obs] && vrd_chain[6*obs+:6] == 6'(chain)) begin
          done_chain[chain] = 1'b1;
          done_gen[8*chain+:8] = vrd_gen[8*obs+:8];
          if (vrd_go[obs]) begin
            go_chain[chain] = 1'b1;
            go_gen[8*chain+:8] = vrd_gen[8*obs+:8];
          end
        end
      end
    end

    // the swap of an init's build and an invalidation start a new set with no metric
    assign invalidated[chain] = ch_gen[8*chain+:8] != gen_prev_reg[8*chain+:8] &&
        role_valid[3*chain+:3] == 3'b000;
    assign new_set[chain] = (swap[chain] && init_built_reg[chain]) || invalidated[chain];
    assign has_metric[chain] = (metric_reg[chain] || judge[chain]) && !new_set[chain];

    // stored metric, set by every pass; the init command alone leaves it
    always_ff @(posedge clk) begin
      gen_prev_reg[8*chain+:8] <= ch_gen[8*chain+:8];
      if (!rst_n) begin
        metric_reg[chain] <= 1'b0;
      end else if (new_set[chain]) begin
        metric_reg[chain] <= 1'b0;
      end else if (judge[chain]) begin
        metric_reg[chain] <= 1'b1;
      end
    end

    // an init's build waits in the shadow from its job's end until it is swapped in, dropped
    // or replaced
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        init_built_reg[chain] <= 1'b0;
      end else if (init_job[chain]) begin
        init_built_reg[chain] <= job_ok;
      end else if (swap[chain] || rb_ack[chain] || rollback_done[chain] || invalidated[chain] ||
                   bld_replaced[chain]) begin
        init_built_reg[chain] <= 1'b0;
      end
    end

    // a judge names the generation of the capture that passed
    a_judge_tag :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        rst_n && go_chain[chain] |=> judge_gen[8*chain+:8] == $past(
        go_gen[8*chain+:8]
    ));

    // a rollback names the capture of a failed verdict or the chain's generation at the event
    a_rollback_tag :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
        rst_n
    ) && rollback_req[chain] |-> rollback_gen[8*chain+:8] == $past(
        ch_gen[8*chain+:8]
    ) || $past(
        done_chain[chain]
    ) && rollback_gen[8*chain+:8] == $past(
        done_gen[8*chain+:8]
    ));

    // a mute holds until a clear command for that chain
    a_mute_holds :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        rst_n && mute[chain] && !(cmd_valid && cmd_bits[CMD_CLEAR_FAULT] && cmd_chain == chain) |=>
        mute[chain]);

    // a mute rises only in the third cycle after a boundary
    a_mute_at_check :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        rst_n && run_cycles >= 2 && !mute[chain] ##1 mute[chain] |-> $past(
        bnd, 3
    ));

    // every passing verdict judges, and nothing else does
    a_go_judges :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && go_chain[chain] |=> judge[chain]);

    a_judge_after_go :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
        rst_n
    ) && judge[chain] |-> $past(
        go_chain[chain]
    ));

    // probation starts at a swap, and only with a stored metric, unless a mute's rollback
    // request in the same cycle ends it (checked inside the chain)
    a_swap_with_metric :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        rst_n && swap[chain] && has_metric[chain] |=> probation[chain] || rollback_req[chain]);

    a_swap_without_metric :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        rst_n && swap[chain] && !has_metric[chain] |=> !probation[chain]);

    a_probation_at_swap :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        rst_n && !probation[chain] && !swap[chain] |=> !probation[chain]);
  end

  a_fault_vec :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n |=> fault_vec == $past(
      mute | faulted
  ));

  // dma and commit event bits belong to other units
  a_irq_bits :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) irq_event[1] == 1'b0 && irq_event[2] == 1'b0 &&
                                                      irq_event[4] == 1'b0);

endmodule

bind gd_guard gd_guard_sva #(
    .NUM_CHAINS(NUM_CHAINS),
    .NUM_OBS   (NUM_OBS)
) u_gd_guard_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .bnd          (s_bnd),
    .vrd_valid    (s_vrd_valid),
    .vrd_chain    (s_vrd_chain),
    .vrd_gen      (s_vrd_gen),
    .vrd_ack      (m_vrd_ack),
    .vrd_go       (m_vrd_go),
    .ch_gen       (s_ch_gen),
    .role_valid   (s_role_valid),
    .swap         (s_swap),
    .rollback_done(s_rollback_done),
    .rb_ack       (s_rb_ack),
    .bld_replaced (s_bld_replaced),
    .stat_req     (s_stat_req),
    .stat_clear   (s_stat_clear),
    .stat_ack     (m_stat_ack),
    .met_req      (s_met_req),
    .met_ack      (m_met_ack),
    .cmd_valid    (s_cmd_valid),
    .cmd_chain    (s_cmd_chain),
    .cmd_bits     (s_cmd_bits),
    .mute         (m_mute),
    .probation    (m_probation),
    .judge        (m_judge),
    .judge_gen    (m_judge_gen),
    .rollback_req (m_rollback_req),
    .rollback_gen (m_rollback_gen),
    .job_valid    (s_job_valid),
    .job_chain    (s_job_chain),
    .job_kind     (s_job_kind),
    .job_ok       (s_job_ok),
    .faulted      (s_faulted),
    .fault_vec    (m_fault_vec),
    .irq_event    (m_irq_event)
);

module gd_guard_chain_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       replaced,
    input logic       cmd_rollback,
    input logic       cmd_clear,
    input logic       clear_take,
    input logic       rollback_req,
    input logic       vrd_done,
    input logic       ovr_fault,
    input logic       renew,
    input logic       res_valid,
    input logic       rb_refused,
    input logic [2:0] result,
    input logic       swap,
    input logic       stored_valid,
    input logic       new_set,
    input logic       mute_rollback,
    input logic       probation,
    input logic       mute,
    input logic       fault_clear
);

  // a build replacing a ready shadow counts the waiting result as superseded
  a_replaced_superseded :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n && replaced && !vrd_done && !ovr_fault && !renew && !res_valid |=>
      result == `GD_RES_SUPERSEDED);

  // A clear written with a rollback is served after it, so the refusal of that rollback does
  // not outlast the clear when no other request follows.
  a_clear_after_rollback :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n && clear_take && cmd_rollback ##1 rollback_req ##1 (!rollback_req && !cmd_rollback) [* 15] |->
      !rb_refused);

  // a mute's rollback request ends probation in its cycle, also against a swap
  a_mute_request_ends_probation :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n && mute_rollback |=> rollback_req && !probation);

  a_swap_starts_probation :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n && swap && stored_valid && !new_set && !mute_rollback |=> probation);

  // a clear with the check of a mute's rollback counts as after the request
  a_clear_at_mute_request_ignored :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      cmd_clear && mute_rollback |=> mute && !fault_clear);

  // the scheduler sees exactly the clears that the guard takes, and only they drop a mute
  a_fault_clear_taken :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n |=> fault_clear == $past(
      clear_take
  ));

  a_unmute_taken :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) && $fell(
      mute
  ) |-> $past(
      clear_take
  ));

endmodule

bind gd_guard_chain gd_guard_chain_sva u_gd_guard_chain_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .replaced     (s_replaced),
    .cmd_rollback (s_cmd_rollback),
    .cmd_clear    (s_cmd_clear),
    .clear_take   (clear_take),
    .rollback_req (m_rollback_req),
    .vrd_done     (s_vrd_done),
    .ovr_fault    (s_ovr_fault),
    .renew        (s_renew),
    .res_valid    (s_res_valid),
    .rb_refused   (m_rb_refused),
    .result       (m_result),
    .swap         (s_swap),
    .stored_valid (stored_valid_reg),
    .new_set      (new_set),
    .mute_rollback(mute_rollback),
    .probation    (m_probation),
    .mute         (m_mute),
    .fault_clear  (m_fault_clear)
);
