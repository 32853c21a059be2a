package gd_recheck_tests_pkg;
  import gd_tb_pkg::*;
  import gd_top_tests_pkg::*;
  import gd_safety_tests_pkg::*;
  import gd_sched_tests_pkg::*;

  // Three chains of input 0 cycled through an image swap and a CH_CMD.ROLLBACK at every pair of
  // strobes, so a rollback flag of each waits at nearly every decision. The last chain of the
  // input takes no part and must still be picked within the bound of the specification.
  class gd_sched_rollback_cycle extends gd_sched_test;
    localparam int Served = Chains / Obs;
    localparam int Cyclers = 3;
    localparam int Share = 1;
    int rounds = 24;
    bit running = 1;
    int victim;
    int rollbacks_seen;

    function new(gd_env env);
      super.new(env, "sched_rollback_cycle");
      monitor.revisit = new;
    endfunction

    task poller();
      bit [Chains-1:0] faulted;
      while (running) begin
        poll_eligibility(faulted);
        env.wait_cycles($urandom_range(20, 200));
      end
    endtask

    // images built one at a time with the radio held, then one strobe swaps them all in, and
    // the rollbacks are written well away from both boundaries
    task round();
      bit [31:0] updates;
      for (int c = 0; c < Cyclers; c++) begin
        image(c);
        wait_ready(c);
      end
      strobe_at(vif.cycle + 20);
      env.wait_cycles(400);
      for (int c = 0; c < Cyclers; c++) command(c, CmdRollback);
      env.wait_cycles(40);
      strobe_at(vif.cycle + 20);
      env.wait_cycles(400);
      for (int c = 0; c < Cyclers; c++) check_status(c, "after the rollback");
      env.wait_cycles($urandom_range(0, 3000));
    endtask

    task run();
      int picks_before;
      set_budget(4000000);
      bring_up();
      start_monitors();
      fork
        watch_picks();
      join_none
      observed_traffic();
      settle = 64;
      capture_delay = 4;
      identity_all(CtrlEnable | CtrlDpdEn | CtrlAdaptEn);

      // a judged identity set, so the first swap keeps it as the last-good set
      judge_chains('1);
      victim = Served - 1;
      target = victim;
      target_input = 0;
      observing(1, Share);
      fork
        poller();
      join_none
      for (int k = 0; k < rounds; k++) round();
      running = 0;
      env.wait_cycles(400);
      stop_and_settle();

      picks_before = 0;
      foreach (picks[k]) if (picks[k].input_index == 0 && picks[k].chain == victim) picks_before++;
      monitor.revisit.report();
      for (int c = 0; c < Served; c++) begin
        bit [31:0] updates;
        read(chain_reg(c, ChUpdates), updates);
        $display("chain %0d: %0d picks, %0d swaps, %0d rollbacks", c, monitor.picks[c],
                 updates[15:0], updates[31:16]);
        if (c < Cyclers && updates[31:16] < 16'(rounds))
          report_error($sformatf(
                       "chain %0d: %0d rollbacks in %0d rounds", c, updates[31:16], rounds));
      end
      if (picks_before < 3)
        report_error($sformatf("chain %0d picked %0d times while the others cycled", victim,
                               picks_before));
      if (monitor.revisit.checked < 2 * Served)
        report_error($sformatf(
                     "only %0d waits checked against the revisit bound", monitor.revisit.checked));
      check_latency("end");
      finish_checks();
    endtask
  endclass

  function automatic gd_test gd_make_recheck_test(string name, gd_env env);
    case (name)
      "sched_rollback_cycle": begin
        gd_sched_rollback_cycle test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
