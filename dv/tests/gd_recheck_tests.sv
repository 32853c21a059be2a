package gd_recheck_tests_pkg;
  import gd_tb_pkg::*;
  import gd_top_tests_pkg::*;
  import gd_safety_tests_pkg::*;
  import gd_sched_tests_pkg::*;
  import gd_corner_tests_pkg::*;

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
          report_error($sformatf("chain %0d: %0d rollbacks in %0d rounds", c, updates[31:16], rounds
                       ));
      end
      if (picks_before < 3)
        report_error($sformatf(
                     "chain %0d picked %0d times while the others cycled", victim, picks_before));
      if (monitor.revisit.checked < 2 * Served)
        report_error($sformatf(
                     "only %0d waits checked against the revisit bound", monitor.revisit.checked));
      check_latency("end");
      finish_checks();
    endtask
  endclass

  // An adaptive update built and waiting for its boundary, cancelled by an accepted
  // CH_CMD.ROLLBACK: RESULT 7 from r + 6 + NUM_CHAINS and IN_FLIGHT clear from r + 8 + NUM_CHAINS
  // at the latest, r = w + 2 being the cycle in which the write of cycle w raises the request.
  // The scheduler is turned off once the update is ready, so no new pick of the chain can hide
  // the end of flight. Even rounds read at the RESULT bound, odd rounds at the flight bound.
  class gd_outcome_ready_rollback extends gd_corner_test;
    localparam int Rounds = 8;
    localparam int RaiseDelay = 2;
    localparam int SupersededBy = RaiseDelay + 6 + Chains;
    localparam int LandedBy = RaiseDelay + 8 + Chains;
    int caught;
    int flights_checked;
    longint longest_flight;

    function new(gd_env env);
      super.new(env, "outcome_ready_rollback");
    endfunction

    task round(int index);
      bit [31:0] status;
      longint start, written, setup;
      int completed, aborts;
      gd_apb_item item = new;

      // a low-drive observation first, so RESULT shows this round's outcome
      observations(0, completed, aborts);
      start_observing(32'hffff_ffff);
      wait_completed(0, completed + 1);
      stop_observing(0);
      start = vif.cycle;
      start_observing(MinDriveReset);
      do read(chain_reg(0, ChStatus), status); while (!status[4] && vif.cycle - start < 100000);
      do begin
        env.wait_cycles(20);
        read(chain_reg(0, ChStatus), status);
      end while (status[7:6] != 2'd2 && (status[4] || status[22:20] == ResultLowDrive) &&
                 vif.cycle - start < 400000);
      if (status[7:6] != 2'd2) begin
        report_error($sformatf("round %0d: CH_STATUS 0x%08h, no update ready", index, status));
        stop_observing(0);
        return;
      end
      if (gd_model_update_ready(0) != 0)
        report_error($sformatf("round %0d: the model refused the update", index));

      // no further pick, the chain stays in flight until its ready update is cancelled
      scheduler(0);
      read(chain_reg(0, ChStatus), status);
      if (!status[4] || status[7:6] != 2'd2)
        report_error($sformatf(
                     "round %0d: CH_STATUS 0x%08h with the scheduler off, expected the update ready and the chain in flight",
                     index,
                     status
                     ));

      item.write = 1;
      item.addr  = chain_reg(0, ChCmd);
      item.data  = CmdRollback;
      item.strb  = 4'hf;
      env.apb.transfer(item);
      written = item.done_cycle;
      if (item.slverr) report_error($sformatf("round %0d: CH_CMD.ROLLBACK refused", index));
      status_read_at(written + (index % 2 ? LandedBy : SupersededBy), status, setup);
      $display("round %0d: CH_STATUS 0x%08h read from %0d cycles after the rollback", index,
               status, setup - written);
      if (status[22:20] != ResultSuperseded || status[7:6] != 2'd0 || !status[5])
        report_error($sformatf(
                     "round %0d: CH_STATUS 0x%08h read from %0d cycles after the rollback, expected RESULT 7, an empty shadow and a pending rollback",
                     index,
                     status,
                     setup - written
                     ));
      else caught++;
      if (index % 2) begin
        flights_checked++;
        if (status[4])
          report_error($sformatf(
                       "round %0d: CH_STATUS 0x%08h read from %0d cycles after the rollback, expected IN_FLIGHT clear from %0d",
                       index,
                       status,
                       setup - written,
                       LandedBy
                       ));
      end
      while (status[4] && setup - written < 100000) status_read_at(-1, status, setup);
      $display("round %0d: out of flight in the read from %0d cycles after the rollback", index,
               setup - written);
      if (setup - written > longest_flight) longest_flight = setup - written;
      stop_observing(0);
      check_status(0, "rollback of a ready update");
      single_strobe(10);
      env.wait_cycles(250);
      check_status(0, "rolled back");
      init_over_judged();
    endtask

    task run();
      set_up_adapting(5000.0, 3000000);
      env.source.make_ofdm(200, 5000.0);
      write_expect(RegSolveCtrl, 32'h0218_0401, 0, "SOLVE_CTRL");
      start_observing(32'hffff_ffff);
      wait_completed(0, 1);
      stop_observing(0);
      init_over_judged();
      for (int index = 0; index < Rounds; index++) round(index);
      $display("%0d of %0d rounds superseded, out of flight at most %0d cycles after the rollback",
               caught, Rounds, longest_flight);
      if (flights_checked < Rounds / 2)
        report_error($sformatf("end of flight checked in %0d of %0d rounds", flights_checked, Rounds
                     ));
      check_latency("end");
      finish_checks();
    endtask
  endclass

  // CH_CMD.INIT written with the builder idle in cycle t + d around the strobe in cycle t of a
  // commit that changes the chain's CH_ENV. The banks are invalidated in t + 2 and take the
  // init's start in t + d + 5, so the init is aborted with RESULT 7 for d up to -4 and built
  // after the invalidation from -3 on (LUT banks).
  class gd_outcome_init_invalidation extends gd_safety_test;
    localparam int FirstOffset = -7;
    localparam int LastOffset = 2;
    localparam int LastAborted = -4;

    function new(gd_env env);
      super.new(env, "outcome_init_invalidation");
    endfunction

    task trial(int offset, int round);
      bit [31:0] status;
      longint strobe;
      gd_apb_item item = new;
      string where = $sformatf(
          "init at t %s %0d", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset
      );
      bit aborted = offset <= LastAborted;
      write(chain_reg(0, ChEnv), {11'd0, 5'h1f, 3'd0, 5'(1 + round % 2), 5'd0, 3'd1});
      commit();
      strobe = vif.cycle + 60;
      item.write = 1;
      item.addr = chain_reg(0, ChCmd);
      item.data = CmdInit;
      item.strb = 4'hf;
      fork
        strobe_at(strobe);
        access_at(item, strobe + offset);
      join
      while (vif.cycle < strobe + BoundaryAdvance + Latency + 40) @(negedge vif.clk);
      wait_pending_clear();
      check_status(0, where);
      read(chain_reg(0, ChStatus), status);
      $display("%s: CH_STATUS 0x%08h", where, status);
      if (aborted && (status[7:6] != 2'd0 || status[22:20] != 3'd7))
        report_error($sformatf(
                     "%s: CH_STATUS 0x%08h, expected the init aborted with RESULT 7", where, status
                     ));
      if (!aborted && status[7:6] == 2'd0)
        report_error(
            $sformatf(
            "%s: CH_STATUS 0x%08h, expected the init built after the invalidation", where, status));
      if (!aborted && status[7:6] != 2'd0) begin
        wait_ready(0);
        single_strobe(10);
        env.wait_cycles(250);
        check_status(0, {where, ", swapped in"});
      end
    endtask

    task run();
      set_budget(1000000);
      bring_up();
      start_monitors();
      env.source.kind = gd_tx_source::SrcRandom;
      for (int c = 0; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable);
      commit_held();
      for (int offset = FirstOffset; offset <= LastOffset; offset++)
        trial(offset, offset - FirstOffset);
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
      "outcome_init_invalidation": begin
        gd_outcome_init_invalidation test = new(env);
        return test;
      end
      "outcome_ready_rollback": begin
        gd_outcome_ready_rollback test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
