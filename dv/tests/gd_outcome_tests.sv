package gd_outcome_tests_pkg;
  import gd_tb_pkg::*;
  import gd_top_tests_pkg::*;
  import gd_safety_tests_pkg::*;
  import gd_corner_tests_pkg::*;
  import gd_stress_tests_pkg::*;

  localparam bit [2:0] ResultLowDrive = 3'd2;
  localparam bit [2:0] ResultStale = 3'd5;
  localparam bit [2:0] ResultSuperseded = 3'd7;

  function automatic bit [1:0] active_of(bit [31:0] status);
    return status[13:12];
  endfunction

  function automatic bit [1:0] shadow_of(bit [31:0] status);
    return status[15:14];
  endfunction

  function automatic bit [1:0] last_good_of(bit [31:0] status);
    return status[17:16];
  endfunction

  function automatic bit [7:0] bank_gen_of(bit [31:0] status);
    return status[31:24];
  endfunction

  // A chain muted by its clip limit gets a new set swapped in while the mute holds, and the
  // next strobe over the limit meets a ready shadow. The strobe distances are those of the
  // coverage run of safety_settings_storm_obs2 in which the design kept the set on air.
  class gd_outcome_remute_rollback extends gd_safety_test;
    localparam int Target = 2;
    localparam int SwapToStrobe = 2244;
    localparam int BuildAfterSwap = 245;
    localparam int CommitBefore = 20;

    function new(gd_env env);
      super.new(env, "outcome_remute_rollback");
    endfunction

    // target clipping at a low clip level, the other chains with zero counts, clip limit zero
    task clip_target();
      write(RegClipLevel, 32'h1000);
      for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl),
              c == Target ? CtrlEnable | CtrlDpdEn | CtrlCfrEn : CtrlEnable | CtrlDpdEn);
      commit();
      strobe_at(vif.cycle + 40);
      wait_pending_clear();
      strobe_at(vif.cycle + 300);
      strobe_at(vif.cycle + 400);
      env.wait_cycles(200);
      guard_limits(32'hffff_ffff, 0, 32'hffff);
    endtask

    task expect_status(bit [31:0] mask, bit [31:0] value, string where);
      bit [31:0] status;
      read(chain_reg(Target, ChStatus), status);
      if ((status & mask) != value)
        report_error($sformatf(
                     "%s: chain %0d CH_STATUS 0x%08h, bits 0x%08h expected 0x%08h",
                     where,
                     Target,
                     status,
                     mask,
                     value
                     ));
    endtask

    // strobe with a COMMIT completing the given number of cycles ahead of it
    task strobe_with_commit(longint strobe, int lead);
      gd_apb_item item = new;
      env.radio.period = 1 << 30;
      env.radio.start(int'(strobe - vif.cycle - 1));
      generation++;
      item.write = 1;
      item.addr  = RegCommit;
      item.data  = {16'd0, generation};
      item.strb  = 4'hf;
      access_at(item, strobe - lead);
      while (vif.cycle < strobe + 2) @(negedge vif.clk);
      env.radio.hold();
      if (env.radio.last_strobe != strobe)
        report_error($sformatf("strobe seen in cycle %0d, wanted %0d", env.radio.last_strobe, strobe
                     ));
    endtask

    task run();
      bit [31:0] prior, after;
      bit rolled_back;
      longint swap_strobe, mute_strobe;
      set_budget(1200000);
      bring_up();
      start_monitors();
      gd_model_guard_checks(GuardFaults);
      env.obs.mode = 1;
      env.source.make_ofdm(24, 5000.0);
      env.source.kind = gd_tx_source::SrcPeaky;
      env.source.peak_per_mille = 6;

      // judged identity banks, then images on probation
      identity_all(CtrlEnable | CtrlDpdEn | CtrlAdaptEn);
      judge_chains('1);
      for (int c = 0; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn);
      commit_held();
      for (int c = 0; c < Chains; c++) begin
        image(c);
        wait_ready(c);
      end
      single_strobe(10);
      env.wait_cycles(250);
      for (int c = 0; c < Chains; c++) check_status(c, "images swapped in");

      // the first mute rolls the image back
      clip_target();
      strobe_at(vif.cycle + 300);
      env.wait_cycles(250);
      for (int c = 0; c < Chains; c++) check_status(c, "first mute");
      expect_status(32'h0000_0c22, 32'h0000_0802, "first mute, image rolled back");

      // a set swapped in while muted goes on probation, and the next one is ready behind it
      image(Target);
      wait_ready(Target);
      swap_strobe = vif.cycle + 300;
      strobe_at(swap_strobe);
      while (vif.cycle < swap_strobe + BuildAfterSwap) @(negedge vif.clk);
      image(Target);
      wait_ready(Target);
      for (int c = 0; c < Chains; c++) check_status(c, "swapped in while muted");
      expect_status(32'h0000_0eca, 32'h0000_068a, "on probation, muted, shadow ready");
      read(chain_reg(Target, ChStatus), prior);

      // the next strobe over the limit meets the ready shadow
      mute_strobe = swap_strobe + SwapToStrobe;
      if (mute_strobe < vif.cycle + CommitBefore + 20) begin
        $display("build ready in cycle %0d, strobe moved from cycle %0d", vif.cycle, mute_strobe);
        mute_strobe = vif.cycle + CommitBefore + 20;
      end
      strobe_with_commit(mute_strobe, CommitBefore);
      env.wait_cycles(20);
      expect_status(32'h0000_02e2, 32'h0000_0022, "strobe over the limit, rollback pending");
      while (vif.cycle < mute_strobe + BoundaryAdvance + Latency + 40) @(negedge vif.clk);
      for (int c = 0; c < Chains; c++) check_status(c, "after the boundary");
      read(chain_reg(Target, ChStatus), after);
      rolled_back = active_of(after) == last_good_of(prior) &&
          last_good_of(after) == active_of(prior);
      rolled_back = rolled_back && after[11] && !after[10];
      if (!rolled_back || bank_gen_of(after) != bank_gen_of(prior) + 8'd1)
        report_error($sformatf(
                     "chain %0d: CH_STATUS 0x%08h after the boundary, 0x%08h before, expected the rollback",
                     Target,
                     after,
                     prior
                     ));

      // mute ended
      guard_limits();
      strobe_at(vif.cycle + 50);
      quiet(400);
      clear_mutes();
      env.wait_cycles(300);
      for (int c = 0; c < Chains; c++) check_status(c, "mute cleared");
      env.source.kind = gd_tx_source::SrcPeaky;
      env.wait_cycles(2000);
      check_latency("end");
      finish_checks();
    endtask
  endclass


  // A rollback accepted while an adaptive update builds: CH_STATUS.RESULT shows superseded
  // from a fixed number of cycles after the write on. Odd rounds read the status in exactly
  // that cycle, even rounds read it back to back from the write on.
  class gd_outcome_rollback_superseded extends gd_corner_test;
    localparam int Rounds = 6;
    localparam int SupersededBy = 64;
    int earliest = -1;
    int latest   = -1;

    function new(gd_env env);
      super.new(env, "outcome_rollback_superseded");
    endfunction

    task check_result(bit [31:0] status, longint setup, longint written, int index);
      if (setup - written >= SupersededBy && status[22:20] != ResultSuperseded)
        report_error($sformatf(
                     "round %0d: CH_STATUS 0x%08h read from cycle %0d, %0d cycles after the rollback, RESULT %0d, expected superseded",
                     index,
                     status,
                     setup,
                     setup - written,
                     status[22:20]
                     ));
    endtask

    task round(int index, ref int caught);
      bit [31:0] status;
      bit withheld;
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
        read(chain_reg(0, ChStatus), status);
        withheld = !status[4] && status[22:20] inside {[3'd2 : 3'd6]};
      end while (status[7:6] == 2'd0 && !withheld && vif.cycle - start < 400000);
      if (status[7:6] != 2'd1) begin
        $display("round %0d: CH_STATUS 0x%08h, the update build was not caught", index, status);
        if (status[7:6] == 2'd2) command(0, CmdRollback);
        stop_observing(0);
        single_strobe(10);
        env.wait_cycles(250);
        init_over_judged();
        return;
      end

      item.write = 1;
      item.addr  = chain_reg(0, ChCmd);
      item.data  = CmdRollback;
      item.strb  = 4'hf;
      env.apb.transfer(item);
      written = item.done_cycle;
      if (item.slverr) report_error($sformatf("round %0d: CH_CMD.ROLLBACK refused", index));
      caught++;
      if (index % 2) begin
        status_read_at(written + SupersededBy, status, setup);
        check_result(status, setup, written, index);
        $display("round %0d: CH_STATUS 0x%08h read %0d cycles after the rollback", index, status,
                 setup - written);
      end else begin
        longint first = -1;
        do begin
          status_read_at(-1, status, setup);
          check_result(status, setup, written, index);
          if (first < 0 && status[22:20] == ResultSuperseded) first = setup;
        end while (setup - written < SupersededBy + 40);
        $display("round %0d: superseded first in the read from %0d cycles after the rollback",
                 index, first - written);
        if (first >= 0 && (earliest < 0 || first - written < earliest)) earliest = first - written;
        if (first - written > latest) latest = int'(first - written);
      end
      if (status[7:6] != 2'd0 || status[9] || !status[5])
        report_error($sformatf(
                     "round %0d: CH_STATUS 0x%08h after the rollback, expected an empty shadow and a pending rollback",
                     index,
                     status
                     ));
      stop_observing(0);
      check_status(0, "rollback while the update builds");
      read(chain_reg(0, ChStatus), status);
      if (status[22:20] != ResultSuperseded)
        report_error($sformatf(
                     "round %0d: CH_STATUS 0x%08h once out of flight, RESULT %0d, expected superseded",
                     index,
                     status,
                     status[22:20]
                     ));
      single_strobe(10);
      env.wait_cycles(250);
      check_status(0, "rolled back");
      init_over_judged();
    endtask

    task run();
      int caught = 0;
      set_up_adapting(5000.0, 3000000);
      env.source.make_ofdm(200, 5000.0);
      write_expect(RegSolveCtrl, 32'h0218_0401, 0, "SOLVE_CTRL");
      start_observing(32'hffff_ffff);
      wait_completed(0, 1);
      stop_observing(0);
      init_over_judged();
      for (int index = 0; index < Rounds; index++) round(index, caught);
      $display("superseded first seen %0d to %0d cycles after the rollback", earliest, latest);
      if (caught < Rounds / 2)
        report_error($sformatf("the update build was caught in %0d of %0d rounds", caught, Rounds));
      check_latency("end");
      finish_checks();
    endtask
  endclass

  // Chains 0 and 1 observed in turn with their updates withheld for low drive. The capture
  // of the one picked next waits for the buffer, which the other's alignment and discarded
  // stream hold past its flight. The capture start is found from the switch fall, whose
  // distance from the start is measured on the first capture, which has the buffer free.
  class gd_outcome_buffer_wait extends gd_corner_test;
    localparam int Rounds = 8;
    localparam int FreeWithin = 3900;
    longint capture_span;
    int waited;
    longint longest;

    function new(gd_env env);
      super.new(env, "outcome_buffer_wait");
    endfunction

    // setup cycle of the last read that showed the chain in flight
    task flight_end(int chain, output longint last_seen);
      gd_apb_item item;
      longint start = vif.cycle;
      last_seen = -1;
      do begin
        item = new;
        item.write = 0;
        item.addr = chain_reg(chain, ChStatus);
        env.apb.transfer(item);
        if (item.rdata[4]) last_seen = item.setup_cycle;
      end while (item.rdata[4] && vif.cycle - start < 100000);
      if (item.rdata[4]) report_error($sformatf("chain %0d still in flight", chain));
    endtask

    task pick_after(int index, input longint limit = 100000);
      longint start = vif.cycle;
      while (picks.size() <= index && vif.cycle - start < limit) @(negedge vif.clk);
      if (picks.size() <= index) report_error($sformatf("no pick after pick %0d", index - 1));
    endtask

    task run();
      int index = 0;
      set_up_adapting(5000.0, 1500000);
      write(chain_reg(1, ChCtrl), CtrlEnable | CtrlDpdEn | CtrlAdaptEn);
      commit_held();
      start_observing(32'hffff_ffff);
      pick_after(0);
      wait_fall(0);
      capture_span = picks[0].fall - picks[0].rise - Settle;
      $display("capture start to switch fall: %0d cycles", capture_span);
      for (int round_index = 0; round_index < Rounds; round_index++) begin
        longint last_seen, start;
        int chain = picks[index].chain;
        flight_end(chain, last_seen);
        pick_after(index + 1);
        if (picks.size() <= index + 1) break;
        index++;
        wait_fall(index);
        start = picks[index].fall - capture_span;
        $display(
            "round %0d: chain %0d in flight until cycle %0d or later, chain %0d switched on from %0d, its capture from %0d, %0d cycles after that flight",
            round_index, chain, last_seen, picks[index].chain, picks[index].rise, start,
            start - last_seen);
        if (start > picks[index].rise + Settle) waited++;
        if (start - last_seen > longest) longest = start - last_seen;
        if (start - last_seen > FreeWithin)
          report_error($sformatf(
                       "round %0d: capture of chain %0d started %0d cycles after chain %0d was last seen in flight, expected %0d or fewer",
                       round_index,
                       picks[index].chain,
                       start - last_seen,
                       chain,
                       FreeWithin
                       ));
      end
      stop_observing(0);
      stop_observing(1);
      $display("%0d of %0d captures waited for the buffer, longest %0d cycles after the flight",
               waited, Rounds, longest);
      if (waited < Rounds / 2)
        report_error($sformatf("only %0d of %0d captures waited for the buffer", waited, Rounds));
      check_latency("end");
      finish_checks();
    endtask
  endclass

  // Captures of chain 0 below the minimum drive, made stale by the swap of an init's build
  // whose boundary read falls between the end of the capture and its verdict.
  class gd_outcome_stale_low_drive extends gd_corner_test;
    localparam int ReadDelay = 124;
    longint verdict_lead;

    function new(gd_env env);
      super.new(env, "outcome_stale_low_drive");
    endfunction

    // one capture of chain 0, the scheduler stopped once its switch falls
    task capture(output int index);
      scheduler(1);
      next_pick(0, picks.size(), index);
      if (index < 0) return;
      wait_fall(index);
      scheduler(0);
    endtask

    task landed(output bit [31:0] status);
      longint start = vif.cycle;
      do begin
        env.wait_cycles(50);
        read(chain_reg(0, ChStatus), status);
      end while (status[4] && vif.cycle - start < 200000);
      if (status[4]) report_error("chain 0 still in flight");
    endtask

    // a capture with no strobe near it: the judged bit gives the verdict's distance from the fall
    task calibrate();
      bit [31:0] status;
      int index;
      capture(index);
      do read(chain_reg(0, ChStatus), status); while (!status[11] && status[4]);
      verdict_lead = vif.cycle - picks[index].fall;
      $display("judged bit seen %0d cycles after the switch fell", verdict_lead);
      landed(status);
      if (status[11]) gd_model_set_judged(0);
      if (status[22:20] != ResultLowDrive)
        report_error(
            $sformatf(
            "calibration: CH_STATUS 0x%08h, RESULT %0d, expected low drive", status, status[22:20]
            ));
    endtask

    task trial(int distance);
      bit [31:0] prior, status;
      longint strobe;
      int index;
      command(0, CmdInit);
      wait_ready(0);
      read(chain_reg(0, ChStatus), prior);
      capture(index);
      if (index < 0) return;
      strobe = picks[index].fall + distance - ReadDelay;
      if (strobe < vif.cycle + 4) strobe = vif.cycle + 4;
      env.radio.start(int'(strobe - vif.cycle - 1));
      wait_strobe();
      env.radio.hold();
      landed(status);
      $display("swap read %0d cycles after the capture ended: CH_STATUS 0x%08h", distance, status);
      if (active_of(status) != shadow_of(prior))
        report_error(
            $sformatf(
            "distance %0d: no swap, CH_STATUS 0x%08h before 0x%08h", distance, status, prior));
      if (status[22:20] != ResultStale || status[11])
        report_error($sformatf(
                     "distance %0d: CH_STATUS 0x%08h, RESULT %0d, expected stale capture and the new bank unjudged",
                     distance,
                     status,
                     status[22:20]
                     ));
      check_status(0, $sformatf("distance %0d", distance));
    endtask

    task run();
      set_up_adapting(5000.0, 2500000);
      write(RegSolveMinDrive, 32'hffff_ffff);
      gd_model_obs_running(1);
      calibrate();
      for (int distance = 300; distance < verdict_lead - 300; distance += (verdict_lead - 600) / 6)
        trial(distance);
      stop_observing(0);
      check_latency("end");
      finish_checks();
    endtask
  endclass

  // Two-input build: chains 0 and 2 picked in one cycle capture in lockstep, and both are
  // withheld for low drive, so the order of their results is the order of their solves.
  class gd_outcome_capture_order extends gd_corner_test;
    localparam int Rounds = 4;
    localparam int Second = Chains / 2;
    longint fall_at[2][$];

    function new(gd_env env);
      super.new(env, "outcome_capture_order");
    endfunction

    task watch_falls();
      bit on[2] = '{0, 0};
      forever begin
        @(negedge vif.clk);
        for (int i = 0; i < 2; i++) begin
          bit now = vif.m_obs_en_s[i] === 1'b1;
          if (on[i] && !now) fall_at[i].push_back(vif.cycle);
          on[i] = now;
        end
      end
    endtask

    task round(int index);
      bit [31:0] first, second;
      longint start, landed[2];
      int falls0 = fall_at[0].size();
      int falls1 = fall_at[1].size();
      scheduler(1);
      start = vif.cycle;
      while ((fall_at[0].size() == falls0 || fall_at[1].size() == falls1) &&
             vif.cycle - start < 100000)
        @(negedge vif.clk);
      scheduler(0);
      if (fall_at[0].size() == falls0 || fall_at[1].size() == falls1) begin
        report_error($sformatf("round %0d: no capture on both inputs", index));
        return;
      end
      if (fall_at[0][falls0] != fall_at[1][falls1])
        report_error($sformatf(
                     "round %0d: captures ended in cycles %0d and %0d, not in one cycle",
                     index,
                     fall_at[0][falls0],
                     fall_at[1][falls1]
                     ));
      landed = '{-1, -1};
      while ((landed[0] < 0 || landed[1] < 0) && vif.cycle - start < 200000) begin
        read(chain_reg(0, ChStatus), first);
        if (!first[4] && landed[0] < 0) landed[0] = vif.cycle;
        read(chain_reg(Second, ChStatus), second);
        if (!second[4] && landed[1] < 0) landed[1] = vif.cycle;
      end
      $display("round %0d: chain 0 out of flight in cycle %0d, chain %0d in cycle %0d", index,
               landed[0], Second, landed[1]);
      if (landed[0] < 0 || landed[1] < 0 || landed[0] >= landed[1])
        report_error($sformatf(
                     "round %0d: chain 0 out of flight in cycle %0d, chain %0d in cycle %0d, expected input 0 first",
                     index,
                     landed[0],
                     Second,
                     landed[1]
                     ));
      if (first[22:20] != ResultLowDrive || second[22:20] != ResultLowDrive)
        report_error($sformatf(
                     "round %0d: RESULT %0d and %0d, expected low drive on both",
                     index,
                     first[22:20],
                     second[22:20]
                     ));
      env.wait_cycles(BufferRelease);
    endtask

    task run();
      bit [31:0] status;
      set_budget(1500000);
      bring_up();
      env.obs.mode = 1;
      env.source.make_ofdm(24, 5000.0);
      env.source.kind = gd_tx_source::SrcOfdm;
      for (int c = 0; c < Chains; c++)
        write(
            chain_reg(c, ChCtrl),
            c == 0 || c == Second ? CtrlEnable | CtrlDpdEn | CtrlAdaptEn : CtrlEnable | CtrlDpdEn);
      commit_held();
      for (int c = 0; c < Chains; c++) command(c, CmdInit);
      for (int c = 0; c < Chains; c++) wait_ready(c);
      single_strobe(10);
      env.wait_cycles(250);
      fork
        watch_falls();
      join_none
      start_observing(32'hffff_ffff);
      scheduler(0);
      for (int index = 0; index < Rounds; index++) round(index);
      for (int c = 0; c < Chains; c++) begin
        read(chain_reg(c, ChStatus), status);
        if (status[11]) gd_model_set_judged(c);
      end
      gd_model_obs_running(0);
      check_latency("end");
      finish_checks();
    endtask
  endclass

  // An invalidation leaves the judged bit as it was, and the next swap clears it.
  class gd_outcome_invalidate_judged extends gd_test;
    function new(gd_env env);
      super.new(env, "outcome_invalidate_judged");
    endfunction

    task finish_checks();
      quiet();
      for (int c = 0; c < Chains; c++) begin
        check_status(c, "end");
        check_counters(c, "end");
      end
    endtask

    task expect_bits(int chain, bit [31:0] mask, bit [31:0] value, string where);
      bit [31:0] status;
      read(chain_reg(chain, ChStatus), status);
      if ((status & mask) != value)
        report_error($sformatf(
                     "%s: chain %0d CH_STATUS 0x%08h, bits 0x%08h expected 0x%08h",
                     where,
                     chain,
                     status,
                     mask,
                     value
                     ));
    endtask

    task run();
      bit [31:0] prior  [Chains];
      bit [31:0] status;
      set_budget(1200000);
      bring_up();
      env.obs.mode = 1;
      env.source.make_ofdm(24, 5000.0);
      env.source.kind = gd_tx_source::SrcOfdm;
      for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl),
              c < 2 ? CtrlEnable | CtrlDpdEn | CtrlAdaptEn : CtrlEnable | CtrlDpdEn);
      commit_held();
      init_chains();
      single_strobe(10);
      env.wait_cycles(250);

      // chains 0 and 1 judged, 2 and 3 not
      judge_chains(4'b0011);
      for (int c = 0; c < Chains; c++) check_status(c, "judged on chains 0 and 1");
      for (int c = 0; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable);
      commit_held();

      // every chain invalidated by a new envelope shift
      for (int c = 0; c < Chains; c++) begin
        read(chain_reg(c, ChStatus), prior[c]);
        write_expect(chain_reg(c, ChEnv), 32'h001f_0102, 0, "CH_ENV");
      end
      commit_held();
      env.wait_cycles(250);
      for (int c = 0; c < Chains; c++) begin
        check_status(c, "invalidated");
        expect_bits(c, 32'hff00_0fc0, {bank_gen_of(prior[c]) + 8'd1, 12'd0, prior[c][11], 11'd0},
                    "invalidated, judged bit kept");
      end

      // an init swapped in clears it
      for (int c = 0; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn);
      commit_held();
      init_chains();
      single_strobe(10);
      env.wait_cycles(250);
      for (int c = 0; c < Chains; c++) begin
        check_status(c, "init after the invalidation");
        expect_bits(c, 32'h0000_0d00, 32'h0000_0100, "init after the invalidation");
      end
      check_latency("end");
      finish_checks();
    endtask
  endclass

  // CH_CMD.INIT and ROLLBACK in one write with no build of the chain in progress, first with
  // the builder idle, then with builds of the other chains queued ahead of the init, so that
  // the rollback takes effect before the init's build would start.
  class gd_outcome_init_rollback extends gd_test;
    function new(gd_env env);
      super.new(env, "outcome_init_rollback");
    endfunction

    task finish_checks();
      quiet();
      for (int c = 0; c < Chains; c++) begin
        check_status(c, "end");
        check_counters(c, "end");
      end
    endtask

    task expect_bits(int chain, bit [31:0] mask, bit [31:0] value, string where);
      bit [31:0] status;
      read(chain_reg(chain, ChStatus), status);
      if ((status & mask) != value)
        report_error($sformatf(
                     "%s: chain %0d CH_STATUS 0x%08h, bits 0x%08h expected 0x%08h",
                     where,
                     chain,
                     status,
                     mask,
                     value
                     ));
    endtask

    // last-good made valid on every chain: judged identity, then another identity swapped in
    task last_good_all();
      init_chains();
      single_strobe(10);
      env.wait_cycles(250);
      judge_chains('1);
      init_chains();
      single_strobe(10);
      env.wait_cycles(250);
      for (int c = 0; c < Chains; c++) begin
        check_status(c, "last-good valid");
        expect_bits(c, 32'h0000_0500, 32'h0000_0500, "last-good valid");
      end
    endtask

    task run();
      bit [31:0] status;
      longint start;
      set_budget(1500000);
      bring_up();
      env.obs.mode = 1;
      env.source.make_ofdm(24, 5000.0);
      env.source.kind = gd_tx_source::SrcOfdm;
      for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn | CtrlAdaptEn);
      commit_held();
      last_good_all();
      for (int c = 0; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn);
      commit_held();

      // builder idle: the init's build is dropped
      write_expect(chain_reg(0, ChCmd), CmdInit | CmdRollback, 0, "init and rollback");
      env.wait_cycles(20);
      expect_bits(0, 32'h0070_02e0, {9'd0, ResultSuperseded, 20'h0_0020},
                  "builder idle, init dropped behind the rollback");
      env.wait_cycles(4000);
      check_status(0, "builder idle, no build");
      single_strobe(10);
      env.wait_cycles(250);
      for (int c = 0; c < Chains; c++) check_status(c, "builder idle, rolled back");
      expect_bits(0, 32'h0000_02c0, 32'h0, "builder idle, shadow empty after the boundary");

      // builder busy: the rollback takes effect first and the init builds after it; the
      // judged bank that came back keeps last-good valid across the next swap
      command(0, CmdInit);
      wait_ready(0);
      single_strobe(10);
      env.wait_cycles(250);
      check_status(0, "last-good valid again");
      expect_bits(0, 32'h0000_0500, 32'h0000_0500, "last-good valid again");
      for (int c = 1; c < Chains; c++) command(c, CmdInit);
      write_expect(chain_reg(0, ChCmd), CmdInit | CmdRollback, 0, "init and rollback, queued");
      env.wait_cycles(20);
      expect_bits(0, 32'h0000_00e0, 32'h0000_0020, "builder busy, rollback pending");
      single_strobe(10);
      env.wait_cycles(250);
      for (int c = 1; c < Chains; c++) check_status(c, "builder busy, other chains");
      start = vif.cycle;
      do
        read(chain_reg(0, ChStatus), status);
      while (status[7:6] == 2'd0 && vif.cycle - start < 20000);
      if (status[7:6] == 2'd0)
        report_error($sformatf("builder busy: init never built, CH_STATUS 0x%08h", status));
      for (int c = 0; c < Chains; c++) wait_ready(c);
      for (int c = 0; c < Chains; c++)
        check_status(c, "builder busy, init built after the rollback");
      single_strobe(10);
      env.wait_cycles(250);
      for (int c = 0; c < Chains; c++) check_status(c, "builder busy, init swapped in");
      check_latency("end");
      finish_checks();
    endtask
  endclass

  // An init or an image load for a chain whose rollback is pending, with the builder idle, so
  // the build would start before the boundary. The image's DMA command itself ends as usual.
  class gd_outcome_build_rollback extends gd_outcome_init_rollback;
    bit image_request;
    gd_coef_set set = new;

    function new(gd_env env, bit image_request);
      super.new(env);
      this.image_request = image_request;
      name = image_request ? "outcome_image_rollback" : "outcome_build_rollback";
    endfunction

    task image_behind_rollback();
      bit [31:0] earlier, later, irq;
      if (!set.randomize() with {saturating == 0;})
        report_error("randomize of a coefficient set failed");
      write(RegIrqStatus, 32'h2);
      read(RegDmaStatus, earlier);
      load_image_dma(0, set, 32'h0060_0000);
      read(RegDmaStatus, later);
      read(RegIrqStatus, irq);
      if (later[16] || later[31:24] != earlier[31:24] + 8'd1 || !irq[IrqDmaDone])
        report_error($sformatf(
                     "image behind a rollback: DMA_STATUS 0x%08h (0x%08h before), IRQ_STATUS 0x%08h, expected one more command done without error",
                     later,
                     earlier,
                     irq
                     ));
      for (int k = 0; k < 40; k++) gd_model_coef(k, set.coef_i[k], set.coef_q[k]);
      if (gd_model_image(0) != -1) report_error("image behind a rollback: the model built it");
    endtask

    task run();
      set_budget(1500000);
      bring_up();
      env.obs.mode = 1;
      env.source.make_ofdm(24, 5000.0);
      env.source.kind = gd_tx_source::SrcOfdm;
      for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn | CtrlAdaptEn);
      commit_held();
      last_good_all();
      for (int c = 0; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn);
      commit_held();

      // rollback pending, then the request with the builder idle
      write_expect(chain_reg(0, ChCmd), CmdRollback, 0, "rollback");
      env.wait_cycles(20);
      expect_bits(0, 32'h0000_00e0, 32'h0000_0020, "rollback pending");
      if (image_request) image_behind_rollback();
      else write_expect(chain_reg(0, ChCmd), CmdInit, 0, "init behind the rollback");
      env.wait_cycles(20);
      expect_bits(0, 32'h0070_02e0, {9'd0, ResultSuperseded, 20'h0_0020},
                  "build dropped behind the rollback");
      env.wait_cycles(4000);
      check_status(0, "no build behind the rollback");
      expect_bits(0, 32'h0070_02e0, {9'd0, ResultSuperseded, 20'h0_0020},
                  "still no build behind the rollback");

      // the rollback takes effect with the shadow empty
      single_strobe(10);
      env.wait_cycles(250);
      for (int c = 0; c < Chains; c++) check_status(c, "rolled back");
      expect_bits(0, 32'h0000_02e0, 32'h0, "shadow empty after the boundary");

      // the same request after the boundary builds and swaps in
      if (image_request) install_image(0, set, 32'h0060_0000);
      else begin
        command(0, CmdInit);
        wait_ready(0);
      end
      check_status(0, "built after the rollback");
      single_strobe(10);
      env.wait_cycles(250);
      for (int c = 0; c < Chains; c++) check_status(c, "swapped in after the rollback");
      check_latency("end");
      finish_checks();
    endtask
  endclass

  // An init or an image load for a chain whose rollback is pending, queued behind inits of
  // every other chain, so its build would start only after the boundary that applies the
  // rollback. It must be built and swapped in like any other.
  class gd_outcome_build_queued extends gd_outcome_build_rollback;
    localparam int ReadyWithin = 12000;
    localparam int StageWithin = 200;

    static function string test_name(bit image_request);
      if (image_request) return "outcome_image_queued";
      return "outcome_build_queued";
    endfunction

    function new(gd_env env, bit image_request);
      super.new(env, image_request);
      name = test_name(image_request);
    endfunction

    // The DMA command ends only when the builder takes the image's coefficients, so the
    // command is left running across the boundary and the model is told of the image once
    // its beats are staged.
    task image_queued(output bit [31:0] earlier);
      if (!set.randomize() with {saturating == 0;})
        report_error("randomize of a coefficient set failed");
      env.axi.write_image(32'h0060_0000, set.coef_i, set.coef_q);
      read(RegDmaStatus, earlier);
      write(RegDmaAddr, 32'h0060_0000);
      write(RegDmaLen, 320);
      write_expect(RegDmaCmd, {18'd0, 6'd0, 6'd0, 2'd1}, 0, "image load");
      env.wait_cycles(StageWithin);
      for (int k = 0; k < 40; k++) gd_model_coef(k, set.coef_i[k], set.coef_q[k]);
      if (gd_model_image(0) != 1)
        report_error("queued image: the model did not hold it behind the rollback");
    endtask

    task image_done(bit [31:0] earlier);
      bit [31:0] later;
      longint start = vif.cycle;
      do
        read(RegDmaStatus, later);
      while ((later[31:24] == earlier[31:24] || later[8]) && vif.cycle - start < ReadyWithin);
      if (later[16] || later[31:24] != earlier[31:24] + 8'd1)
        report_error($sformatf(
                     "queued image: DMA_STATUS 0x%08h (0x%08h before), expected one more command done without error",
                     later,
                     earlier
                     ));
    endtask

    task run();
      bit [31:0] status, prior, dma_before;
      longint start;
      set_budget(1500000);
      bring_up();
      env.obs.mode = 1;
      env.source.make_ofdm(24, 5000.0);
      env.source.kind = gd_tx_source::SrcOfdm;
      for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn | CtrlAdaptEn);
      commit_held();
      last_good_all();
      for (int c = 0; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn);
      commit_held();

      // builder busy with the other chains, then the rollback and the request
      for (int c = 1; c < Chains; c++) command(c, CmdInit);
      write_expect(chain_reg(0, ChCmd), CmdRollback, 0, "rollback");
      env.wait_cycles(20);
      expect_bits(0, 32'h0000_00e0, 32'h0000_0020, "rollback pending");
      read(chain_reg(0, ChStatus), prior);
      if (image_request) image_queued(dma_before);
      else write_expect(chain_reg(0, ChCmd), CmdInit, 0, "init behind the rollback");
      env.wait_cycles(20);
      expect_bits(0, 32'h0070_00e0, {9'd0, prior[22:20], 20'h0_0020}, "request queued");

      // the rollback takes effect while the builder still serves the other chains
      single_strobe(10);
      env.wait_cycles(250);
      read(chain_reg(Chains - 1, ChStatus), status);
      if (status[7:6] == 2'd2)
        report_error($sformatf(
                     "chain %0d ready before the rollback took effect, CH_STATUS 0x%08h, so the request was not queued",
                     Chains - 1,
                     status
                     ));
      for (int c = 0; c < Chains; c++) check_status(c, "rolled back, request queued");
      expect_bits(0, 32'h0000_0b20, 32'h0000_0900, "rolled back, judged");

      // the request builds after the other chains and swaps in
      for (int c = 1; c < Chains; c++) wait_ready(c);
      if (image_request) image_done(dma_before);
      start = vif.cycle;
      do
        read(chain_reg(0, ChStatus), status);
      while (status[7:6] != 2'd2 && vif.cycle - start < ReadyWithin);
      if (status[7:6] != 2'd2)
        report_error($sformatf(
                     "request queued behind the rollback never built, CH_STATUS 0x%08h", status));
      else if (gd_model_build_ready(0) != 0) report_error("chain 0: the model holds no build");
      if (status[22:20] == ResultSuperseded)
        report_error($sformatf("CH_STATUS 0x%08h, RESULT superseded after the build", status));
      for (int c = 0; c < Chains; c++) check_status(c, "built after the rollback");
      single_strobe(10);
      env.wait_cycles(250);
      for (int c = 0; c < Chains; c++) check_status(c, "swapped in after the rollback");
      check_latency("end");
      finish_checks();
    endtask
  endclass

  // A mute on probation whose rollback is refused because a software rollback waits. Probation
  // ends with the request, so a second strobe over the limit requests no rollback, before the
  // boundary or after it. With clear_early, two CLEAR_FAULT writes between the refusal and the
  // boundary that applies the software rollback are ignored, and one written after it is served.
  class gd_outcome_mute_refused extends gd_safety_test;
    bit clear_early;

    // the name comes from a function, because Verilator drops the temporary of a conditional
    // string in the argument of super.new
    static function string test_name(bit clear_early);
      if (clear_early) return "outcome_mute_refused_clear";
      return "outcome_mute_refused";
    endfunction

    function new(gd_env env, bit clear_early);
      super.new(env, test_name(clear_early));
      this.clear_early = clear_early;
    endfunction

    // one read of chain 0, against the model and against the bits given
    task expect_bits(bit [31:0] mask, bit [31:0] value, string where);
      bit [31:0] status;
      int model_mask;
      int expected;
      read(chain_reg(0, ChStatus), status);
      expected = gd_model_ch_status(0, model_mask);
      if (((status ^ expected) & model_mask) != 0)
        report_error($sformatf(
                     "%s: chain 0 CH_STATUS 0x%08h, model 0x%08h under 0x%08h",
                     where,
                     status,
                     expected,
                     model_mask
                     ));
      if ((status & mask) != value)
        report_error(
            $sformatf(
            "%s: chain 0 CH_STATUS 0x%08h, bits 0x%08h expected 0x%08h", where, status, mask, value
            ));
    endtask

    task clear_at(longint done_cycle);
      gd_apb_item item = new;
      item.write = 1;
      item.addr  = chain_reg(0, ChCmd);
      item.data  = CmdClearFault;
      item.strb  = 4'hf;
      access_at(item, done_cycle);
    endtask

    task run();
      longint first, second, applied;
      set_budget(3000000);
      bring_up();
      gd_model_guard_checks(GuardFaults);
      observed_traffic();
      write(chain_reg(0, ChCtrl), CtrlEnable | CtrlDpdEn | CtrlAdaptEn | CtrlCfrEn);
      for (int c = 1; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn);
      write(RegClipLevel, 32'h0800);
      commit_held();
      init_chains();
      single_strobe(10);
      env.wait_cycles(250);

      // judged, then a swap on probation with last-good valid
      judge_chains(1);
      image(0);
      wait_ready(0);
      single_strobe(10);
      env.wait_cycles(250);
      check_status_all("swap on probation");
      expect_bits(32'h0000_0528, 32'h0000_0508, "on probation, last-good valid");
      env.source.kind = gd_tx_source::SrcPeaky;
      env.wait_cycles(3000);

      // software rollback pending, then the mute: its request is refused and probation ends
      write_expect(chain_reg(0, ChCmd), CmdRollback, 0, "rollback");
      guard_limits(32'hffff_ffff, 0, 32'hffff);
      first = vif.cycle + 20;
      strobe_at(first);
      env.wait_cycles(16);
      expect_bits(32'h0004_002a, 32'h0004_0022, "refused, probation ended, muted");

      // clear ignored while the software rollback waits
      applied = first + BoundaryAdvance + Latency;
      if (clear_early) begin
        clear_at(first + 40);
        env.wait_cycles(4);
        expect_bits(32'h0004_002a, 32'h0004_0022, "clear ignored, rollback still pending");
      end

      // a second strobe over the limit before the boundary requests nothing
      second = first + 72;
      strobe_at(second);
      env.wait_cycles(12);
      expect_bits(32'h0000_000a, 32'h0000_0002, "muted again, probation still ended");

      // a clear shortly before the boundary is ignored too, one after it is served
      if (clear_early) begin
        clear_at(applied - 16);
        while (vif.cycle < applied + 8) @(negedge vif.clk);
        expect_bits(32'h0004_0f2a, 32'h0004_0902, "rolled back, both clears ignored");
        clear_at(applied + 32);
        env.wait_cycles(4);
        expect_bits(32'h0004_002a, 32'h0, "cleared after the boundary");
      end

      // after the rollback, cleared, and a later strobe over the limit requests nothing either
      while (vif.cycle < applied + 100) @(negedge vif.clk);
      check_status_all("rolled back");
      if (!clear_early) begin
        expect_bits(32'h0004_0f2a, 32'h0004_0902, "rolled back, judged, muted");
        clear_mutes();
        env.wait_cycles(20);
        expect_bits(32'h0004_002a, 32'h0, "cleared after the rollback");
      end
      strobe_at(vif.cycle + 300);
      env.wait_cycles(250);
      check_status_all("strobe over the limit after the rollback");
      expect_bits(32'h0004_002a, 32'h0000_0002, "no request after the rollback");

      guard_limits();
      strobe_at(vif.cycle + 50);
      quiet(400);
      clear_mutes();
      env.wait_cycles(300);
      check_status_all("mute cleared");
      env.source.kind = gd_tx_source::SrcPeaky;
      env.wait_cycles(2000);
      check_latency("end");
      finish_checks();
    endtask
  endclass

  // A strobe over the clip limit at distances from a swap strobe, so that its probation check
  // falls before, in or after the boundary read of the swap, with a chain either on probation
  // before the swap or judged, so that the swap itself would start probation.
  class gd_outcome_strobe_at_swap extends gd_safety_test;
    typedef enum int {
      OutcomeBefore,
      OutcomeStale,
      OutcomeAfter,
      OutcomeNone
    } outcome_e;

    // The sweep starts after the input register and both CFR stages and ends with the actuator
    // read of B. The bank state shows the boundary from B + 90, and the request of a check in
    // B + 87 to B + 89 reaches the banks after that and is dropped as stale.
    localparam int FirstRead = 81;
    localparam int LastRead = Latency - 1;
    localparam int BoundaryShows = 90;
    localparam int FirstStale = 87;
    localparam bit [31:0] StatusMask = 32'hff0f_ffea;

    outcome_e outcome_at[2][int];

    function new(gd_env env);
      super.new(env, "outcome_strobe_at_swap");
    endfunction

    // the name comes from a function, because Verilator pads the shorter string of a conditional
    static function string role_name(bit on_probation);
      if (on_probation) return "on probation";
      return "judged";
    endfunction

    // distance from the swap strobe of a strobe whose check falls k cycles after B entered
    static function int distance_of(int k);
      return BoundaryAdvance + k - 3;
    endfunction

    static function bit [31:0] expected_status(
        bit [7:0] bank_gen, bit [1:0] active, bit [1:0] shadow, bit [1:0] last_good,
        bit last_good_valid, bit judged, bit pending, bit probation, bit refused, bit stale = 0);
      return {
        bank_gen,
        4'd0,
        stale,
        refused,
        last_good,
        shadow,
        active,
        judged,
        last_good_valid,
        2'b01,
        2'd0,
        pending,
        1'b0,
        probation,
        1'b0,
        1'b1,
        1'b0
      };
    endfunction

    task expect_bits(int chain, bit [31:0] mask, bit [31:0] value, string where);
      bit [31:0] status;
      read(chain_reg(chain, ChStatus), status);
      if ((status & mask) != value)
        report_error($sformatf(
                     "%s: chain %0d CH_STATUS 0x%08h, bits 0x%08h expected 0x%08h (bits 0x%08h differ)",
                     where,
                     chain,
                     status,
                     mask,
                     value,
                     (status ^ value) & mask
                     ));
    endtask

    task expect_updates(int chain, bit [31:0] prior, int swaps, int rollbacks, string where);
      bit [31:0] updates;
      read(chain_reg(chain, ChUpdates), updates);
      if (updates[15:0] != prior[15:0] + 16'(swaps) || updates[31:16] != prior[31:16] + 16'(rollbacks))
        report_error($sformatf(
                     "%s: chain %0d CH_UPDATES 0x%08h, 0x%08h before, expected %0d more swaps and %0d more rollbacks",
                     where,
                     chain,
                     updates,
                     prior,
                     swaps,
                     rollbacks
                     ));
    endtask

    // the chain sends until the mute, and zero from cycle t + 5 on
    task expect_muted_output(int chain, longint strobe, string where);
      bit sent = 0;
      for (longint k = strobe - 20; k <= strobe + 4; k++)
        if (env.dac.history.exists(k) && env.dac.history[k][32*chain+:32] != 0) sent = 1;
      if (!sent) report_error($sformatf("%s: chain %0d silent before the mute", where, chain));
      for (longint k = strobe + 5; k < strobe + 200; k++)
        if (env.dac.history.exists(k) && env.dac.history[k][32*chain+:32] != 0) begin
          report_error($sformatf(
                       "%s: chain %0d sent 0x%08h in cycle %0d, %0d after the strobe, expected zero",
                       where,
                       chain,
                       env.dac.history[k][32*chain+:32],
                       k,
                       k - strobe
                       ));
          break;
        end
    endtask

    task write_at(bit [15:0] addr, bit [31:0] data, longint done_cycle);
      gd_apb_item item = new;
      item.write = 1;
      item.addr  = addr;
      item.data  = data;
      item.strb  = 4'hf;
      access_at(item, done_cycle);
    endtask

    // The swap strobe under the limits, then the clip limit at zero for the second strobe. The
    // chains with CFR on clip nearly every sample at a clip level of 0x800.
    task strobe_pair(int distance, output longint second, input int refused_chain = -1);
      longint first;
      env.source.kind = gd_tx_source::SrcOfdm;
      env.wait_cycles(300);
      first = vif.cycle + 20;
      strobe_at(first);
      write_at(RegGuardClipLimit, 0, first + 40);
      second = first + distance;
      strobe_at(second);

      // a rollback accepted for the mute makes a software rollback before its boundary a
      // refused one
      if (refused_chain >= 0) write_at(chain_reg(refused_chain, ChCmd), CmdRollback, second + 20);
      write_at(RegGuardClipLimit, 32'hffff, second + 24);
    endtask

    // chain 0 alone, against the model, where the order of the check and the read is fixed
    task model_round(bit on_probation, int distance);
      string what = $sformatf(
          "%s, strobe %0d cycles after the swap strobe", role_name(on_probation), distance
      );
      bit requested = on_probation || distance >= distance_of(BoundaryShows);
      bit swapped = !on_probation || distance >= distance_of(BoundaryShows);
      bit refuse = requested && swapped;
      bit [31:0] prior, updates, middle, final_value;
      bit [1:0] active, shadow, last_good;
      bit [7:0] bank_gen;
      longint second;

      // X on probation, or the judged set alone, then Y ready behind it
      if (on_probation) begin
        image(0);
        wait_ready(0);
        single_strobe(10);
        env.wait_cycles(250);
        expect_bits(0, 32'h0000_0d08, 32'h0000_0508, {what, ", X on probation"});
      end else expect_bits(0, 32'h0000_0d08, 32'h0000_0900, {what, ", judged"});
      image(0);
      wait_ready(0);
      check_status_all({what, ", Y ready"});
      read(chain_reg(0, ChStatus), prior);
      read(chain_reg(0, ChUpdates), updates);
      active = active_of(prior);
      shadow = shadow_of(prior);
      last_good = last_good_of(prior);
      bank_gen = bank_gen_of(prior);
      strobe_pair(distance, second, refuse ? 0 : -1);

      // before the boundary of the second strobe
      while (vif.cycle < second + 60) @(negedge vif.clk);
      if (!swapped)
        middle = expected_status(bank_gen + 8'd1, last_good, shadow, active, 0, 1, 0, 0, 0);
      else if (on_probation)
        middle = expected_status(
            bank_gen + 8'd1, shadow, active, last_good, 1, 0, requested, 0, refuse
        );
      else
        middle = expected_status(
            bank_gen + 8'd1, shadow, last_good, active, 1, 0, requested, !requested, refuse
        );
      expect_bits(0, StatusMask, middle, {what, ", before the boundary of the second strobe"});
      check_status_all({what, ", before the boundary of the second strobe"});

      // after it
      while (vif.cycle < second + BoundaryAdvance + Latency + 60) @(negedge vif.clk);
      final_value = middle;
      if (requested && swapped)
        final_value = expected_status(
            bank_gen + 8'd2, middle[17:16], middle[15:14], middle[13:12], 0, 1, 0, 0, refuse
        );
      expect_bits(0, StatusMask, final_value, {what, ", after the boundary of the second strobe"});
      expect_updates(0, updates, swapped, requested, what);
      check_status_all({what, ", after the boundary of the second strobe"});
      expect_muted_output(0, second, what);

      // unmuted, and back on a judged set
      quiet();
      check_counters(0, what);
      clear_mutes();
      env.wait_cycles(20);
      expect_bits(0, 32'h000c_0002, 32'h0, {what, ", cleared"});
      if (!requested) begin
        command(0, CmdRollback);
        single_strobe(10);
        env.wait_cycles(250);
      end
      check_status_all({what, ", end of round"});
    endtask

    // the outcome that the boundary timing gives for a check in B + k
    static function outcome_e expected_outcome(int chain, int k);
      if (k >= BoundaryShows) return OutcomeAfter;
      if (chain == 0 && k >= FirstStale) return OutcomeStale;
      return OutcomeBefore;
    endfunction

    // Chain 0 on probation and chain 1 judged, both with Y ready, and one strobe pair. The
    // outcome of each is read off CH_STATUS and CH_UPDATES, must be the one that the boundary
    // timing gives, and is compared with the model as well.
    task sweep_round(int distance);
      bit [31:0] prior[2], updates[2], status, counts;
      bit [1:0] active, shadow, last_good;
      bit [7:0] bank_gen;
      longint second;
      string what;
      image(0);
      wait_ready(0);
      single_strobe(10);
      env.wait_cycles(250);
      expect_bits(0, 32'h0000_0dc8, 32'h0000_0508, "sweep, X on probation");
      expect_bits(1, 32'h0000_0dc8, 32'h0000_0900, "sweep, judged");
      for (int c = 0; c < 2; c++) begin
        image(c);
        wait_ready(c);
      end
      check_status_all($sformatf("sweep at %0d, Y ready", distance));
      for (int c = 0; c < 2; c++) begin
        read(chain_reg(c, ChStatus), prior[c]);
        read(chain_reg(c, ChUpdates), updates[c]);
      end
      strobe_pair(distance, second);
      while (vif.cycle < second + BoundaryAdvance + Latency + 60) @(negedge vif.clk);

      for (int c = 0; c < 2; c++) begin
        outcome_e outcome = OutcomeNone;
        outcome_e expected;
        bit [31:0] before_value, stale_value, after_value;
        int swaps, rollbacks;
        active = active_of(prior[c]);
        shadow = shadow_of(prior[c]);
        last_good = last_good_of(prior[c]);
        bank_gen = bank_gen_of(prior[c]);
        read(chain_reg(c, ChStatus), status);
        read(chain_reg(c, ChUpdates), counts);
        swaps = int'(counts[15:0] - updates[c][15:0]);
        rollbacks = int'(counts[31:16] - updates[c][31:16]);
        if (c == 0) begin
          before_value = expected_status(bank_gen + 8'd1, last_good, shadow, active, 0, 1, 0, 0, 0);
          stale_value =
              expected_status(bank_gen + 8'd1, shadow, active, last_good, 1, 0, 0, 1, 0, 1);
          after_value = expected_status(bank_gen + 8'd2, last_good, active, shadow, 0, 1, 0, 0, 0);
        end else begin
          before_value = expected_status(bank_gen + 8'd1, shadow, last_good, active, 1, 0, 0, 1, 0);
          stale_value = '1;
          after_value = expected_status(bank_gen + 8'd2, active, last_good, shadow, 0, 1, 0, 0, 0);
        end
        if ((status & StatusMask) == before_value && swaps == c && rollbacks == 1 - c)
          outcome = OutcomeBefore;
        else if ((status & StatusMask) == stale_value && swaps == 1 && rollbacks == 0)
          outcome = OutcomeStale;
        else if ((status & StatusMask) == after_value && swaps == 1 && rollbacks == 1)
          outcome = OutcomeAfter;
        what = $sformatf(
            "chain %0d %s, strobe %0d cycles after the swap strobe (check in B + %0d)",
            c,
            role_name(
                c == 0
            ),
            distance,
            distance + 3 - BoundaryAdvance
        );
        if (outcome == OutcomeNone)
          report_error($sformatf(
                       "%s: CH_STATUS 0x%08h, 0x%08h before, CH_UPDATES 0x%08h, 0x%08h before, is no outcome that the order of the check and the swap allows",
                       what,
                       status,
                       prior[c],
                       counts,
                       updates[c]
                       ));
        $display("%s: %s", what, outcome.name());
        expected = expected_outcome(c, distance + 3 - BoundaryAdvance);
        if (outcome != OutcomeNone && outcome != expected)
          report_error($sformatf("%s: %s, expected %s", what, outcome.name(), expected.name()));
        outcome_at[c][distance] = outcome;
        expect_muted_output(c, second, what);
        check_status(c, what);

        // back on the judged set
        command(c, CmdClearFault);
        if (outcome == OutcomeStale || (c == 1 && outcome == OutcomeBefore))
          command(c, CmdRollback);
      end
      quiet();
      for (int c = 0; c < 2; c++) check_counters(c, $sformatf("sweep at %0d", distance));
      single_strobe(10);
      env.wait_cycles(250);
      check_status_all($sformatf("sweep at %0d, back on the judged set", distance));
    endtask

    // before, stale, then after in the distance on each chain, both chains changing to after at
    // one distance, the strobe whose check falls in the cycle of the swap
    task check_order();
      int first_after[2] = '{1000, 1000};
      int last_early [2] = '{-1, -1};
      int last_before = -1, first_stale = 1000;
      for (int c = 0; c < 2; c++) begin
        int distance;
        if (!outcome_at[c].first(distance)) continue;
        do begin
          outcome_e outcome = outcome_at[c][distance];
          if (outcome == OutcomeAfter && distance < first_after[c]) first_after[c] = distance;
          if (outcome inside {OutcomeBefore, OutcomeStale} && distance > last_early[c])
            last_early[c] = distance;
          if (c == 0 && outcome == OutcomeBefore && distance > last_before) last_before = distance;
          if (c == 0 && outcome == OutcomeStale && distance < first_stale) first_stale = distance;
        end while (outcome_at[c].next(
            distance
        ));
      end
      $display(
          "request on the new generation from a strobe %0d cycles after the swap strobe, %0d on the judged chain",
          first_after[0], first_after[1]);
      for (int c = 0; c < 2; c++)
        if (first_after[c] == 1000 || last_early[c] < 0 || last_early[c] > first_after[c])
          report_error($sformatf(
                       "chain %0d: outcomes not ordered in the distance, last before the swap %0d, first after %0d",
                       c,
                       last_early[c],
                       first_after[c]
                       ));
      if (last_before > first_stale)
        report_error("chain 0: a rollback before the swap at a distance after a stale one");
      if (first_after[0] != first_after[1])
        report_error($sformatf(
                     "a check from a strobe %0d cycles after the swap strobe takes the new generation for the chain on probation, and the judged chain, whose probation that swap starts, is asked for a rollback only from %0d cycles on",
                     first_after[0],
                     first_after[1]
                     ));
    endtask

    task run();
      set_budget(4000000);
      bring_up();
      start_monitors();
      gd_model_guard_checks(GuardFaults);
      observed_traffic();
      for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl),
              c < 2 ? CtrlEnable | CtrlDpdEn | CtrlAdaptEn : CtrlEnable | CtrlDpdEn);
      write(RegClipLevel, 32'h0800);
      commit_held();
      init_chains();
      single_strobe(10);
      env.wait_cycles(250);

      // judged with the CFR off, so that no slot collects clips until the rounds send traffic
      judge_chains(2'b11);
      quiet();
      write(chain_reg(0, ChCtrl), CtrlEnable | CtrlDpdEn | CtrlAdaptEn | CtrlCfrEn);
      commit_held();
      check_status_all("judged, CFR on");

      for (int on_probation = 1; on_probation >= 0; on_probation--) begin
        model_round(on_probation, distance_of(FirstRead - 10));
        model_round(on_probation, distance_of(LastRead));
      end
      env.source.kind = gd_tx_source::SrcOfdm;
      env.wait_cycles(2000);
      check_latency("model rounds");
      finish_checks();

      write(chain_reg(1, ChCtrl), CtrlEnable | CtrlDpdEn | CtrlAdaptEn | CtrlCfrEn);
      commit_held();
      for (int k = FirstRead - 1; k <= LastRead; k++) sweep_round(distance_of(k));
      check_order();
      env.source.kind = gd_tx_source::SrcOfdm;
      env.wait_cycles(2000);
      check_latency("sweep");
      finish_checks();
    endtask
  endclass

  // An image load whose last read beat arrives in cycle c and a CH_CMD.INIT that completes
  // in cycle w, placed at the edge of the order stated for them, with the builder idle and no
  // job waiting. The image set joins the builder's order in c + 4 and the init in w + 1, and
  // the image goes first when both join in one cycle.
  class gd_outcome_image_init_order extends gd_stress_test;
    localparam bit [31:0] ImageAddr = 32'h0070_0000;
    localparam bit [31:0] MetricsAddr = 32'h0078_0000;
    localparam int ImageJoins = 4;
    localparam int InitJoins = 1;
    localparam int LastInitFirst = ImageJoins - InitJoins - 1;
    localparam int ImageStart = 8;
    localparam int InitStart = 5;
    localparam int BoundaryRead = 121;

    gd_coef_set half = new;
    int lead;
    int build_cycles;

    function new(gd_env env);
      super.new(env, "outcome_image_init_order");
    endfunction

    function bit [31:0] image_cmd(int chain);
      return {18'd0, 6'(chain), 6'd0, 2'd1};
    endfunction

    task swap_all();
      single_strobe(10);
      env.wait_cycles(250);
    endtask

    task read_at(bit [15:0] addr, longint setup, output gd_apb_item item);
      transfer_at(0, addr, 0, setup, item);
    endtask

    task read_item(bit [15:0] addr, output gd_apb_item item);
      transfer_at(0, addr, 0, -1, item);
    endtask

    // image command with its DMA_CMD write completing in the cycle given
    task image_at(int chain, longint done_cycle);
      gd_apb_item item;
      write(RegDmaAddr, ImageAddr);
      write(RegDmaLen, 320);
      transfer_at(1, RegDmaCmd, image_cmd(chain), done_cycle - 1, item);
      if (item.slverr || item.done_cycle != done_cycle)
        report_error(
            $sformatf(
            "image DMA_CMD: %s, wanted to complete in cycle %0d", item.describe(), done_cycle));
    endtask

    // the model learns of the image between the init's write and the init's join, on the
    // side of the write that the stated order gives
    task tell_model(int chain, longint w, bit init_first);
      longint tell = init_first ? w + 1 : w - 1;
      fork
        begin
          while (vif.cycle < tell) @(negedge vif.clk);
          model_image(chain, half);
        end
      join_none
    endtask

    task init_at(int chain, longint w);
      longint done;
      command_at(chain, CmdInit, w, done);
      if (done != w)
        report_error($sformatf("chain %0d: INIT done in %0d, wanted %0d", chain, done, w));
    endtask

    // names come from functions, because Verilator pads the shorter string of a conditional
    static function string alone_name(bit at_boundary);
      if (at_boundary) return "image alone at a boundary read";
      return "image alone";
    endfunction

    static function string set_name(bit image);
      if (image) return "image";
      return "identity";
    endfunction

    function string after_beat(longint cycle, longint c);
      if (cycle < 0) return "never";
      return $sformatf("c + %0d", cycle - c);
    endfunction

    function longint last_beat(int beats_before);
      if (r_cycles.size() < beats_before + ImageBeats) begin
        report_error(
            $sformatf(
            "%0d image beats seen, %0d expected", r_cycles.size() - beats_before, ImageBeats));
        return -1;
      end
      return r_cycles[beats_before+ImageBeats-1];
    endfunction

    // the last beat after a DMA_CMD write with the bus as set
    task calibrate();
      bit [31:0] status;
      longint done_cycle, start;
      int count, beats_before;
      beats_before = r_cycles.size();
      dma_count(count);
      dma_command(ImageAddr, 320, image_cmd(0), done_cycle);
      dma_wait(count + 1, status);
      lead = int'(last_beat(beats_before) - done_cycle);
      model_image(0, half);
      start = vif.cycle;
      do status_of(0, status); while (status[7:6] != 2'd2 && vif.cycle - start < 200000);
      build_cycles = int'(vif.cycle - start);
      wait_ready(0);
      swap_all();
      $display("last beat %0d cycles after DMA_CMD, build about %0d cycles", lead, build_cycles);
    endtask

    // One request alone and one read of the chain's CH_STATUS set up in cycle ref + offset,
    // ref being w for an init and c for an image, and the image's boundary read in c + 8 when
    // asked. Returns the SHADOW field.
    task shadow_after(int chain, bit image, int offset, bit at_boundary, output bit [1:0] shadow);
      gd_apb_item item;
      bit [31:0] status;
      longint d, ref_cycle;
      int count, beats_before;
      dma_count(count);
      beats_before = r_cycles.size();
      d = vif.cycle + 200;
      ref_cycle = image ? d + lead : d;
      if (at_boundary) env.radio.start(int'(ref_cycle + ImageStart - BoundaryRead - vif.cycle - 1));
      if (image) image_at(chain, d);
      else init_at(chain, d);
      read_at(chain_reg(chain, ChStatus), ref_cycle + offset, item);
      env.radio.hold();
      shadow = item.rdata[7:6];
      if (image && last_beat(beats_before) != ref_cycle)
        report_error($sformatf(
                     "chain %0d: last beat in cycle %0d, planned %0d",
                     chain,
                     last_beat(
                         beats_before
                     ),
                     ref_cycle
                     ));
      if (at_boundary && env.radio.last_strobe != ref_cycle + ImageStart - BoundaryRead)
        report_error($sformatf(
                     "chain %0d: strobe in cycle %0d, planned %0d",
                     chain,
                     env.radio.last_strobe,
                     ref_cycle + ImageStart - BoundaryRead
                     ));
      if (image) begin
        dma_wait(count + 1, status);
        model_image(chain, half);
      end
      wait_ready(chain);
      swap_all();
    endtask

    // A status read shows a field some cycles after its setup, so the image's start is timed
    // against the init's, whose banks take the start in w + 5 with the builder idle. The image
    // start in c + 8, or c + 9 at a boundary read, shows in reads set up 3 or 4 cycles later
    // relative to c than the init's does relative to w.
    task image_start();
      bit [1:0] shadow;
      int init_shows = -1;
      for (int x = 1; x <= 12 && init_shows < 0; x++) begin
        shadow_after(1, 0, x, 0, shadow);
        if (shadow == 2'd1) init_shows = x;
      end
      if (init_shows < 0) begin
        report_error("init alone: SHADOW never seen building");
        return;
      end
      $display("init alone: SHADOW building in reads set up from w + %0d", init_shows);
      for (int at_boundary = 0; at_boundary < 2; at_boundary++) begin
        int shows = init_shows + ImageStart - InitStart + at_boundary;
        string where = alone_name(at_boundary);
        shadow_after(2, 1, shows - 1, at_boundary, shadow);
        if (shadow != 2'd0)
          report_error(
              $sformatf(
              "%s: SHADOW %0d in a read set up in c + %0d, expected empty", where, shadow, shows - 1
              ));
        shadow_after(2, 1, shows, at_boundary, shadow);
        if (shadow != 2'd1)
          report_error(
              $sformatf(
              "%s: SHADOW %0d in a read set up in c + %0d, expected building", where, shadow, shows
              ));
      end
    endtask

    // Image for one chain and init for another, with a metrics export queued behind the
    // image. The second job must not start while the first builds, and while the init
    // builds ahead of the image the image command has not ended.
    task order_two_chains(int image_chain, int init_chain, int offset);
      gd_apb_item first_read, dma_read, irq_read, second_read;
      bit [31:0] status;
      longint d, c, w, start, export_done, first_building_until, second_building_from;
      longint export_start;
      bit init_first = offset <= LastInitFirst;
      int first_chain = init_first ? init_chain : image_chain;
      int second_chain = init_first ? image_chain : init_chain;
      int count, beats_before, aw_before;
      bit dma_seen_waiting;
      string where = $sformatf("image %0d, init %0d at c + %0d", image_chain, init_chain, offset);
      write(RegIrqStatus, 32'h2);
      dma_count(count);
      beats_before = r_cycles.size();
      aw_before = aw_cycles.size();
      d = vif.cycle + 60;
      c = d + lead;
      w = c + offset;
      image_at(image_chain, d);
      dma_command(MetricsAddr, 16 * Chains, 32'h3, export_done);
      tell_model(image_chain, w, init_first);
      init_at(init_chain, w);

      first_building_until = -1;
      second_building_from = -1;
      start = vif.cycle;
      do begin
        read_item(chain_reg(first_chain, ChStatus), first_read);
        if (first_read.rdata[7:6] == 2'd1) begin
          first_building_until = first_read.setup_cycle;
          if (init_first && dma_read != null) begin
            if (dma_read.rdata[31:24] != 8'(count) || dma_read.rdata[2:0] != 3'd1
                || !dma_read.rdata[8] || irq_read.rdata[IrqDmaDone])
              report_error($sformatf(
                           "%s: DMA_STATUS 0x%08h and IRQ_STATUS 0x%08h while the image waits behind the init, expected the image command running with the export behind it",
                           where,
                           dma_read.rdata,
                           irq_read.rdata
                           ));
            dma_seen_waiting = 1;
          end
        end
        if (init_first) begin
          read_item(RegDmaStatus, dma_read);
          read_item(RegIrqStatus, irq_read);
        end
        read_item(chain_reg(second_chain, ChStatus), second_read);
        if (second_read.rdata[7:6] != 2'd0 && second_building_from < 0)
          second_building_from = second_read.done_cycle;
      end while (second_read.rdata[7:6] != 2'd2 && vif.cycle - start < 4 * build_cycles);

      c = last_beat(beats_before);
      export_start = aw_cycles.size() > aw_before ? aw_cycles[aw_before] : -1;
      $display(
          "%s: chain %0d built first, seen building up to %s, chain %0d from %s, export started in %s",
          where, first_chain, after_beat(first_building_until, c), second_chain, after_beat(
          second_building_from, c), after_beat(export_start, c));
      if (first_building_until < 0)
        report_error($sformatf("%s: chain %0d never seen building", where, first_chain));
      if (second_read.rdata[7:6] != 2'd2)
        report_error(
            $sformatf(
            "%s: chain %0d not built, CH_STATUS 0x%08h", where, second_chain, second_read.rdata));
      if (second_building_from >= 0 && second_building_from <= first_building_until)
        report_error($sformatf(
                     "%s: chain %0d building by c + %0d while chain %0d still built in c + %0d",
                     where,
                     second_chain,
                     second_building_from - c,
                     first_chain,
                     first_building_until - c
                     ));
      if (init_first && !dma_seen_waiting)
        report_error($sformatf("%s: the image command was never seen waiting", where));
      if (init_first && export_start >= 0 && export_start <= first_building_until)
        report_error($sformatf(
                     "%s: export behind the image started in c + %0d, while the init built ahead of the image",
                     where,
                     export_start - c
                     ));

      dma_wait(count + 2, status);
      if (status[16]) report_error($sformatf("%s: DMA_STATUS 0x%08h, ERROR set", where, status));
      read_expect(RegIrqStatus, 32'h2, 32'h2, $sformatf("%s: DMA_DONE", where));
      wait_ready(image_chain);
      wait_ready(init_chain);
      swap_all();
      check_status(image_chain, where);
      check_status(init_chain, where);
    endtask

    // image and init for one chain: the later of the two in the order is built last and
    // replaces the other's ready result
    task order_one_chain(int chain, int offset);
      bit [31:0] status;
      longint d, c, w;
      int count, beats_before;
      bit init_first = offset <= LastInitFirst;
      string where = $sformatf("image and init %0d at c + %0d", chain, offset);
      read(chain_reg(chain, ChStatus), status);
      if (status[22:20] == ResultSuperseded)
        report_error($sformatf("%s: RESULT superseded before the trial", where));
      dma_count(count);
      beats_before = r_cycles.size();
      d = vif.cycle + 60;
      c = d + lead;
      w = c + offset;
      image_at(chain, d);
      tell_model(chain, w, init_first);
      init_at(chain, w);
      env.wait_cycles(2 * build_cycles + 1000);
      if (last_beat(beats_before) != c)
        report_error($sformatf(
                     "%s: last beat in cycle %0d, planned %0d", where, last_beat(beats_before), c));
      dma_wait(count + 1, status);
      wait_ready(chain);
      read(chain_reg(chain, ChStatus), status);
      if (status[22:20] != ResultSuperseded)
        report_error(
            $sformatf(
            "%s: CH_STATUS 0x%08h, RESULT %0d, expected superseded", where, status, status[22:20]));
      swap_all();
      check_status(chain, where);

      // on air: the input unchanged for the identity, halved for the image
      begin
        longint sent = vif.cycle + 20;
        bit [31:0] seen;
        env.source.inject(sent, chain, pack_iq(1800, -1400));
        env.wait_cycles(Latency + 60);
        seen = env.dac.history[sent+Latency][32*chain+:32];
        if (seen != (init_first ? pack_iq(900, -700) : pack_iq(1800, -1400)))
          report_error($sformatf(
                       "%s: marker (1800, -1400) left as (%0d, %0d), expected the %s",
                       where,
                       sample_i(
                           seen
                       ),
                       sample_q(
                           seen
                       ),
                       set_name(
                           init_first
                       )
                       ));
      end
    endtask

    task run();
      set_budget(400000);
      bring_up();
      start_watch();
      env.source.kind = gd_tx_source::SrcZero;
      dpd_on();
      identity_all("identity swapped in");
      half.identity();
      half.coef_i[0] = 32'h0080_0000;
      env.axi.write_image(ImageAddr, half.coef_i, half.coef_q);
      for (int c = 0; c < Chains; c++) env.axi.mem[longint'(MetricsAddr>>4)+c] = '0;

      // a bus without random waits, so that the last beat falls a fixed distance after DMA_CMD
      env.axi.ready_percent = 100;
      env.axi.min_latency   = 12;
      env.axi.max_latency   = 12;
      calibrate();

      image_start();
      order_two_chains(0, 1, LastInitFirst);
      order_two_chains(0, 1, LastInitFirst + 1);
      order_two_chains(1, 0, LastInitFirst);
      order_two_chains(1, 0, LastInitFirst + 1);
      order_one_chain(3, LastInitFirst);
      order_one_chain(2, LastInitFirst + 1);
      env.axi.ready_percent = 70;
      env.axi.min_latency   = 1;
      env.axi.max_latency   = 24;
      check_latency("end");
      finish_checks();
    endtask
  endclass

  function automatic gd_test gd_make_outcome_test(string name, gd_env env);
    case (name)
      "outcome_remute_rollback": begin
        gd_outcome_remute_rollback test = new(env);
        return test;
      end
      "outcome_rollback_superseded": begin
        gd_outcome_rollback_superseded test = new(env);
        return test;
      end
      "outcome_buffer_wait": begin
        gd_outcome_buffer_wait test = new(env);
        return test;
      end
      "outcome_stale_low_drive": begin
        gd_outcome_stale_low_drive test = new(env);
        return test;
      end
      "outcome_capture_order": begin
        gd_outcome_capture_order test = new(env);
        return test;
      end
      "outcome_invalidate_judged": begin
        gd_outcome_invalidate_judged test = new(env);
        return test;
      end
      "outcome_init_rollback": begin
        gd_outcome_init_rollback test = new(env);
        return test;
      end
      "outcome_build_rollback": begin
        gd_outcome_build_rollback test = new(env, 0);
        return test;
      end
      "outcome_image_rollback": begin
        gd_outcome_build_rollback test = new(env, 1);
        return test;
      end
      "outcome_build_queued": begin
        gd_outcome_build_queued test = new(env, 0);
        return test;
      end
      "outcome_image_queued": begin
        gd_outcome_build_queued test = new(env, 1);
        return test;
      end
      "outcome_mute_refused": begin
        gd_outcome_mute_refused test = new(env, 0);
        return test;
      end
      "outcome_mute_refused_clear": begin
        gd_outcome_mute_refused test = new(env, 1);
        return test;
      end
      "outcome_strobe_at_swap": begin
        gd_outcome_strobe_at_swap test = new(env);
        return test;
      end
      "outcome_image_init_order": begin
        gd_outcome_image_init_order test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
