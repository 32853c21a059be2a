package gd_corner_tests_pkg;
  import gd_tb_pkg::*;
  import gd_top_tests_pkg::*;

  typedef struct {
    int chain;
    longint rise;
    longint fall;
  } gd_pick_t;

  class gd_corner_test extends gd_test;
    localparam int Settle = 64;
    localparam int CaptureDelay = 4;
    localparam int CaptureLength = 4096;
    localparam int BufferRelease = 40000;
    localparam bit [31:0] MinDriveReset = 32'h0010_0000;
    localparam bit [2:0] ResultLowDrive = 3'd2;
    localparam bit [2:0] ResultRank = 3'd3;
    localparam bit [2:0] ResultSuperseded = 3'd7;

    gd_pick_t picks[$];
    int open_pick = -1;

    function new(gd_env env, string name);
      super.new(env, name);
    endfunction

    // picks on observation input 0
    task watch_switch();
      forever begin
        @(negedge vif.clk);
        if (vif.m_obs_en_s[0] === 1'b1 && open_pick < 0) begin
          gd_pick_t pick;
          pick.chain = int'(vif.m_obs_sel_s[5:0]);
          pick.rise  = vif.cycle;
          pick.fall  = -1;
          picks.push_back(pick);
          open_pick = picks.size() - 1;
        end else if (vif.m_obs_en_s[0] !== 1'b1 && open_pick >= 0) begin
          picks[open_pick].fall = vif.cycle;
          open_pick = -1;
        end
      end
    endtask

    // next pick of the chain, -1 after the limit
    task next_pick(int chain, int from, output int index, input longint limit = 200000);
      longint start = vif.cycle;
      index = -1;
      forever begin
        for (int k = from; k < picks.size(); k++)
        if (picks[k].chain == chain) begin
          index = k;
          return;
        end
        if (vif.cycle - start >= limit) break;
        @(negedge vif.clk);
      end
      report_error($sformatf("no pick of chain %0d within %0d cycles", chain, limit));
    endtask

    task wait_fall(int index, longint limit = 100000);
      longint start = vif.cycle;
      while (picks[index].fall < 0 && vif.cycle - start < limit) @(negedge vif.clk);
      if (picks[index].fall < 0)
        report_error($sformatf("switch still on %0d cycles after the wait began", limit));
    endtask

    task wait_until(longint cycle);
      while (vif.cycle < cycle) @(negedge vif.clk);
    endtask

    task observations(int chain, output int completed, output int aborts);
      bit [31:0] value;
      read(chain_reg(chain, ChObs), value);
      completed = int'(value[15:0]);
      aborts = int'(value[31:16]);
    endtask

    task wait_completed(int chain, int count, input longint limit = 200000);
      int completed, aborts;
      longint start = vif.cycle;
      do begin
        env.wait_cycles(400);
        observations(chain, completed, aborts);
      end while (completed < count && vif.cycle - start < limit);
      if (completed < count)
        report_error($sformatf(
                     "chain %0d: %0d completed observations after %0d cycles, expected %0d",
                     chain,
                     completed,
                     limit,
                     count
                     ));
    endtask

    task check_observations(int chain, int completed, int aborts, string where);
      int seen_completed, seen_aborts;
      observations(chain, seen_completed, seen_aborts);
      if (seen_completed != completed || seen_aborts != aborts)
        report_error($sformatf(
                     "%s: chain %0d CH_OBS %0d completed and %0d aborts, expected %0d and %0d",
                     where,
                     chain,
                     seen_completed,
                     seen_aborts,
                     completed,
                     aborts
                     ));
    endtask

    task scheduler(bit on);
      write_expect(RegObsCtrl, on ? 32'h0004_1001 : 32'h0004_1000, 0, "OBS_CTRL");
    endtask

    task start_observing(bit [31:0] min_drive);
      gd_model_obs_running(1);
      write_expect(RegSolveMinDrive, min_drive, 0, "SOLVE_MIN_DRIVE");
      write(RegObsSettle, Settle);
      write(RegObsCdelay, CaptureDelay);
      scheduler(1);
    endtask

    // An init swapped in over a judged bank makes last-good valid and leaves no stored metric,
    // so the next observation is not on probation and its update goes ahead.
    task init_over_judged();
      command(0, CmdInit);
      wait_ready(0);
      single_strobe(10);
      env.wait_cycles(250);
      check_status(0, "init over a judged bank");
    endtask

    // CH_STATUS of chain 0 set up in the cycle given, or at once for -1
    task status_read_at(longint setup_cycle, output bit [31:0] status, output longint setup);
      gd_apb_item item = new;
      item.write = 0;
      item.addr = chain_reg(0, ChStatus);
      item.start_cycle = setup_cycle;
      env.apb.transfer(item);
      status = item.rdata;
      setup  = item.setup_cycle;
    endtask

    // scheduler off, chain out of flight
    task stop_observing(int chain);
      bit [31:0] status;
      longint start;
      scheduler(0);
      start = vif.cycle;
      do begin
        env.wait_cycles(200);
        read(chain_reg(chain, ChStatus), status);
      end while (status[4] && vif.cycle - start < 200000);
      if (status[4]) report_error($sformatf("chain %0d still in flight", chain));
      if (status[11]) gd_model_set_judged(chain);
      gd_model_obs_running(0);
    endtask

    // chain 0 adapting, identity sets
    task set_up_adapting(real rms, int budget);
      set_budget(budget);
      bring_up();
      env.obs.mode = 1;
      env.source.make_ofdm(24, rms);
      env.source.kind = gd_tx_source::SrcOfdm;
      write(chain_reg(0, ChCtrl), CtrlEnable | CtrlDpdEn | CtrlAdaptEn);
      for (int c = 1; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn);
      commit_held();
      for (int c = 0; c < Chains; c++) command(c, CmdInit);
      for (int c = 0; c < Chains; c++) wait_ready(c);
      single_strobe(10);
      env.wait_cycles(250);
      for (int c = 0; c < Chains; c++) check_status(c, "identity swapped in");
      fork
        watch_switch();
      join_none
    endtask

    // A capture waits for the buffer, which the alignment and solve of the chain's previous
    // observation hold for a while after it leaves flight, so the pick is taken after a quiet
    // spell and its capture starts when settle has elapsed.
    task fresh_pick(int chain, output int index);
      bit [31:0] status;
      longint start;
      scheduler(0);
      start = vif.cycle;
      do begin
        env.wait_cycles(100);
        read(chain_reg(chain, ChStatus), status);
      end while (status[4] && vif.cycle - start < 200000);
      if (status[4]) report_error($sformatf("chain %0d still in flight", chain));
      if (status[11]) gd_model_set_judged(chain);
      env.wait_cycles(BufferRelease);
      scheduler(1);
      next_pick(chain, picks.size(), index);
    endtask

    task check_not_renewed(int chain, string where);
      bit [31:0] status;
      read(chain_reg(chain, ChStatus), status);
      if (status[23])
        report_error($sformatf(
                     "%s: chain %0d CH_STATUS 0x%08h, RENEWED after aborts that never ran three in a row",
                     where,
                     chain,
                     status
                     ));
    endtask

    task finish_checks();
      quiet();
      for (int c = 0; c < Chains; c++) begin
        check_status(c, "end");
        check_counters(c, "end");
      end
    endtask
  endclass

  // commits completing in the strobe cycle
  class gd_corner_commit_strobe extends gd_corner_test;
    localparam int Period = 1100;
    localparam int Rounds = 6;
    gd_cfr_settings settings = new;
    bit [Chains-1:0] enabled;

    function new(gd_env env);
      super.new(env, "corner_commit_strobe");
    endfunction

    task new_settings();
      enabled = Chains'($urandom) | Chains'(1);
      if (!settings.randomize()) report_error("randomize of CFR settings failed");
      set_cfr(settings);
      for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl),
              (enabled[c] ? CtrlEnable : 0) | (settings.cfr_on[c] ? CtrlCfrEn : 0));
    endtask

    task access_at(gd_apb_item item, longint done_cycle);
      item.start_cycle = done_cycle - 1;
      env.apb.transfer(item);
      if (item.done_cycle != done_cycle)
        report_error(
            $sformatf(
            "%s completed in cycle %0d, wanted %0d", item.describe(), item.done_cycle, done_cycle));
    endtask

    task status_at(longint done_cycle, output bit [31:0] status);
      gd_apb_item item = new;
      item.write = 0;
      item.addr  = RegCommitStatus;
      access_at(item, done_cycle);
      status = item.rdata;
    endtask

    task round(int index);
      gd_apb_item item = new;
      bit [31:0] status;
      bit [15:0] previous;
      longint strobe, applying;
      new_settings();
      previous = generation;
      strobe   = env.radio.next_strobe;
      while (strobe - vif.cycle < 40) strobe += Period;
      applying = strobe + Period;

      // write in the strobe cycle
      generation++;
      item.write = 1;
      item.addr  = RegCommit;
      item.data  = {16'd0, generation};
      item.strb  = 4'hf;
      access_at(item, strobe);
      if (item.slverr) report_error($sformatf("round %0d: COMMIT refused", index));
      if (!env.radio.strobes.size() || env.radio.strobes[$] != strobe)
        report_error($sformatf("round %0d: no strobe in cycle %0d", index, strobe));

      // still pending after that strobe
      status_at(strobe + BoundaryAdvance + Latency + 8, status);
      if (status[15:0] != previous || !status[16])
        report_error($sformatf(
                     "round %0d: COMMIT_STATUS 0x%08h after the strobe of the write, expected 0x%08h",
                     index,
                     status,
                     32'h1_0000 | 32'(previous)
                     ));
      write_expect(RegCfrThr1, 32'h1234, 1, "CFR_THR1 while the commit waits");
      write_expect(RegCommit, 32'hbeef, 1, "second COMMIT while the commit waits");

      // applied at the next strobe
      status_at(applying + 2, status);
      if (status[15:0] != generation || !status[16])
        report_error($sformatf(
                     "round %0d: COMMIT_STATUS 0x%08h after the following strobe, expected 0x%08h",
                     index,
                     status,
                     32'h1_0000 | 32'(generation)
                     ));
      status_at(applying + CommitHold - 1, status);
      if (!status[16]) report_error($sformatf("round %0d: pending cleared early", index));
      status_at(applying + CommitHold + 1, status);
      if (status[16]) report_error($sformatf("round %0d: pending still set", index));
      read_expect(RegIrqStatus, 32'h10, 32'h10, "IRQ_STATUS.COMMIT");
      write(RegIrqStatus, 32'h10);
      read_expect(RegCfrThr1, {16'd0, settings.thr1}, 32'hffff, "CFR_THR1 kept");
    endtask

    task run();
      set_budget(30000 + Rounds * 3 * Period + 60000);
      env.radio.period = Period;
      bring_up();
      env.radio.start(200);
      env.source.make_ofdm(24, 5000.0);
      env.source.kind = gd_tx_source::SrcPeaky;
      new_settings();
      commit_and_wait();
      for (int index = 0; index < Rounds; index++) round(index);
      env.radio.hold();
      check_latency("end", enabled);
      finish_checks();
    endtask
  endclass

  // chain or neighbor disabled mid-capture
  class gd_corner_disable_capture extends gd_corner_test;
    localparam int Rounds = 3;

    function new(gd_env env);
      super.new(env, "corner_disable_capture");
    endfunction

    task disable_in_capture(int index, int chain, int offset, output longint strobe);
      wait_until(picks[index].rise + Settle + offset);
      if (picks[index].fall >= 0) report_error("capture ended before the disable");
      write_expect(chain_reg(chain, ChCtrl), chain == 0 ? CtrlDpdEn | CtrlAdaptEn : CtrlDpdEn, 0,
                   "CH_CTRL");
      commit();
      strobe = vif.cycle + 5;
      single_strobe(4);
    endtask

    task own_chain(int round_index, int offset);
      int index, completed, aborts;
      longint strobe;
      fresh_pick(0, index);
      if (index < 0) return;
      observations(0, completed, aborts);
      disable_in_capture(index, 0, offset, strobe);
      wait_fall(index);
      if (picks[index].fall > strobe + BoundaryAdvance + Latency + 256)
        report_error($sformatf(
                     "round %0d: switch off %0d cycles after the strobe",
                     round_index,
                     picks[index].fall - strobe
                     ));
      wait_pending_clear();
      check_observations(0, completed, aborts + 1, $sformatf("round %0d, disabled", round_index));

      // not picked while disabled
      env.wait_cycles(3 * (Settle + CaptureLength));
      if (picks.size() > index + 1 || open_pick >= 0)
        report_error($sformatf(
                     "round %0d: a pick while the only adapting chain is disabled", round_index));
      read_expect(chain_reg(0, ChStatus), 0, 32'h10, "disabled chain not in flight");
      check_observations(0, completed, aborts + 1, $sformatf("round %0d, left out", round_index));

      // picked and observed again once enabled
      write(chain_reg(0, ChCtrl), CtrlEnable | CtrlDpdEn | CtrlAdaptEn);
      commit_held();
      wait_completed(0, completed + 1);
      check_not_renewed(0, $sformatf("round %0d", round_index));
    endtask

    // neighbor B disabled mid-capture
    task neighbor(int offset);
      int index, again, completed, aborts;
      longint strobe;
      fresh_pick(0, index);
      if (index < 0) return;
      observations(0, completed, aborts);
      disable_in_capture(index, Chains - 1, offset, strobe);
      wait_fall(index);
      wait_pending_clear();
      check_observations(0, completed, aborts + 1, "neighbor disabled");
      next_pick(0, index + 1, again);
      if (again != index + 1) report_error("another pick came between the abort and chain 0");
      wait_completed(0, completed + 1);
      stop_observing(0);
      write(chain_reg(Chains - 1, ChCtrl), CtrlEnable | CtrlDpdEn);
      commit_held();
      gd_model_obs_running(1);
      scheduler(1);
    endtask

    task run();
      set_up_adapting(5000.0, 1200000);
      start_observing(32'hffff_ffff);
      for (int round_index = 0; round_index < Rounds; round_index++)
        own_chain(round_index, 200 + 1500 * round_index);
      neighbor(900);
      stop_observing(0);
      check_latency("end");
      finish_checks();
    endtask
  endclass

  // uplink periods starting mid-capture
  class gd_corner_uplink_capture extends gd_corner_test;
    function new(gd_env env);
      super.new(env, "corner_uplink_capture");
    endfunction

    task uplink(int offset, int length);
      int index, again, completed, aborts;
      longint fall, rise, start;
      fresh_pick(0, index);
      if (index < 0) return;
      observations(0, completed, aborts);
      wait_until(picks[index].rise + Settle + offset);
      if (picks[index].fall >= 0) report_error("capture ended before the gate fell");
      env.radio.dl_mode = 2;
      fall = vif.cycle + 1;
      env.wait_cycles(length);
      env.radio.dl_mode = 0;
      rise = vif.cycle + 1;
      wait_fall(index);
      if (picks[index].fall > fall + 256)
        report_error($sformatf(
                     "uplink at %0d: switch off %0d cycles after the gate fell",
                     offset,
                     picks[index].fall - fall
                     ));
      check_observations(0, completed, aborts + 1, $sformatf("uplink at %0d", offset));

      // same chain, sampled after the gate rises
      next_pick(0, index + 1, again);
      if (again < 0) return;
      if (again != index + 1) report_error("another pick came between the abort and chain 0");
      wait_fall(again);
      start = picks[again].rise + Settle;
      if (rise > start) start = rise;
      if (picks[again].fall < start + CaptureLength)
        report_error($sformatf(
                     "uplink at %0d for %0d cycles: capture from pick %0d ended %0d cycles after the gate rose",
                     offset,
                     length,
                     picks[again].rise,
                     picks[again].fall - rise
                     ));
      wait_completed(0, completed + 1);
      check_observations(0, completed + 1, aborts + 1, $sformatf("after the uplink at %0d", offset
                         ));
      check_not_renewed(0, $sformatf("uplink at %0d", offset));
    endtask

    task run();
      set_up_adapting(5000.0, 1000000);
      start_observing(32'hffff_ffff);
      uplink(20, 40);
      uplink(1800, 600);
      uplink(3900, 3000);
      uplink(800, 2);
      stop_observing(0);
      check_latency("end");
      finish_checks();
    endtask
  endclass

  // rollback while an image or init builds
  class gd_corner_rollback_build extends gd_corner_test;
    localparam int Rounds = 8;
    gd_coef_set set = new;
    int mask;

    function new(gd_env env);
      super.new(env, "corner_rollback_build");
    endfunction

    function bit [31:0] image_address(int chain, int round_index);
      return 32'h0080_0000 + 32'(chain) * 32'h1000 + 32'(round_index) * 32'h200;
    endfunction

    task image(int chain, int round_index);
      if (!set.randomize()) report_error("randomize of a coefficient set failed");
      load_image_dma(chain, set, image_address(chain, round_index));
      model_image(chain, set);
    endtask

    // last-good made valid
    task last_good(int chain, int round_index);
      image(chain, round_index);
      wait_ready(chain);
      single_strobe(10);
      env.wait_cycles(250);
      check_status(chain, "last-good made valid");
    endtask

    // rollback once the shadow shows building
    task rollback_in_build(int chain, int round_index, bit by_image);
      bit [31:0] status;
      int tries = 0;
      if (by_image) image(chain, round_index + 100);
      else command(chain, CmdInit);
      do begin
        read(chain_reg(chain, ChStatus), status);
        tries++;
      end while (status[7:6] == 2'd0 && tries < 40);
      if (status[7:6] != 2'd1) begin
        report_error($sformatf(
                     "round %0d: chain %0d CH_STATUS 0x%08h, shadow not seen building",
                     round_index,
                     chain,
                     status
                     ));
        return;
      end
      write_expect(chain_reg(chain, ChCmd), CmdRollback, 0, "CH_CMD.ROLLBACK");
      env.wait_cycles(20);
      read(chain_reg(chain, ChStatus), status);
      if (status[7:6] != 2'd0 || status[9] || !status[5] || status[22:20] != ResultSuperseded)
        report_error($sformatf(
                     "round %0d: chain %0d CH_STATUS 0x%08h after the rollback, expected an empty shadow, a pending rollback and RESULT superseded",
                     round_index,
                     chain,
                     status
                     ));
      check_status(chain, "rollback while building");

      // build never completes
      env.wait_cycles(4000);
      check_status(chain, "shadow still empty");
      single_strobe(10);
      env.wait_cycles(250);
      check_status(chain, "rolled back");
      check_latency($sformatf("round %0d", round_index));
    endtask

    task run();
      set_budget(3000000);
      bring_up();
      env.obs.mode = 1;
      env.source.make_ofdm(24, 5000.0);
      env.source.kind = gd_tx_source::SrcOfdm;
      for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn | CtrlAdaptEn);
      commit_held();
      for (int c = 0; c < Chains; c++) command(c, CmdInit);
      for (int c = 0; c < Chains; c++) wait_ready(c);
      single_strobe(10);
      env.wait_cycles(250);
      judge_chains('1);
      for (int c = 0; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn);
      commit_held();
      for (int round_index = 0; round_index < Rounds; round_index++) begin
        int chain = round_index % Chains;
        last_good(chain, round_index);
        rollback_in_build(chain, round_index, round_index % 2);
      end
      finish_checks();
    endtask
  endclass

  // rollback while an adaptive update builds
  class gd_corner_rollback_update extends gd_corner_test;
    localparam int Rounds = 3;

    function new(gd_env env);
      super.new(env, "corner_rollback_update");
    endfunction

    // A low-drive observation comes first, so that RESULT shows the outcome of this round.
    task round(int index, ref int caught);
      bit [31:0] status;
      bit withheld;
      longint start;
      int completed, aborts;
      observations(0, completed, aborts);
      start_observing(32'hffff_ffff);
      wait_completed(0, completed + 1);
      stop_observing(0);
      read_expect(chain_reg(0, ChStatus), {9'd0, ResultLowDrive, 20'd0}, 32'h0070_0000,
                  "low-drive observation");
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
      write_expect(chain_reg(0, ChCmd), CmdRollback, 0, "CH_CMD.ROLLBACK");
      env.wait_cycles(20);
      read(chain_reg(0, ChStatus), status);
      $display("round %0d: CH_STATUS 0x%08h after the rollback", index, status);
      if (status[7:6] != 2'd0 || status[9] || !status[5])
        report_error($sformatf(
                     "round %0d: CH_STATUS 0x%08h after the rollback, expected an empty shadow and a pending rollback",
                     index,
                     status
                     ));
      caught++;
      stop_observing(0);
      check_status(0, "rollback while the update builds");
      env.wait_cycles(4000);
      check_status(0, "shadow still empty");
      read(chain_reg(0, ChStatus), status);
      if (status[22:20] != ResultSuperseded || status[4])
        report_error($sformatf(
                     "round %0d: CH_STATUS 0x%08h 4,000 cycles after the rollback, RESULT %0d, expected superseded and out of flight",
                     index,
                     status,
                     status[22:20]
                     ));
      single_strobe(10);
      env.wait_cycles(250);
      check_status(0, "rolled back");
      check_latency($sformatf("round %0d", index));
      init_over_judged();
    endtask

    // A strong Tikhonov term and many tones keep the update of a clean observation in bounds.
    task run();
      int caught = 0;
      set_up_adapting(5000.0, 2500000);
      env.source.make_ofdm(200, 5000.0);
      write_expect(RegSolveCtrl, 32'h0218_0401, 0, "SOLVE_CTRL");
      start_observing(32'hffff_ffff);
      wait_completed(0, 1);
      stop_observing(0);
      init_over_judged();
      for (int index = 0; index < Rounds; index++) round(index, caught);
      if (caught < 2)
        report_error($sformatf("the update build was caught in %0d of %0d rounds", caught, Rounds));
      finish_checks();
    endtask
  endclass

  // updates withheld at low drive
  class gd_corner_rank extends gd_corner_test;
    localparam real Rms = 600.0;
    localparam bit [31:0] MinDriveLowered = 32'h0001_0000;

    function new(gd_env env);
      super.new(env, "corner_rank");
    endfunction

    task withheld(bit [31:0] min_drive, bit [2:0] expected, int observed);
      bit [31:0] status, irq, updates_before, updates_after;
      int completed, aborts;
      string what = expected == ResultRank ? "rank" : "low drive";
      observations(0, completed, aborts);
      read(chain_reg(0, ChUpdates), updates_before);
      write(RegIrqStatus, 32'h40);
      start_observing(min_drive);
      for (int k = 1; k <= observed; k++) begin
        // the result of the previous observation stays until this one's is in
        wait_completed(0, completed + k);
        if (k == 1) continue;
        read(chain_reg(0, ChStatus), status);
        if (status[22:20] != expected)
          report_error($sformatf(
                       "%s: observation %0d, CH_STATUS 0x%08h, RESULT %0d, expected %0d",
                       what,
                       k,
                       status,
                       status[22:20],
                       expected
                       ));
      end
      stop_observing(0);
      read(chain_reg(0, ChStatus), status);
      if (status[22:20] != expected)
        report_error($sformatf(
                     "%s: CH_STATUS 0x%08h at the end, RESULT %0d", what, status, status[22:20]));
      read(chain_reg(0, ChUpdates), updates_after);
      if (updates_after != updates_before)
        report_error($sformatf(
                     "%s: CH_UPDATES 0x%08h, was 0x%08h", what, updates_after, updates_before));
      read(RegIrqStatus, irq);
      if (!irq[IrqWithheld])
        report_error($sformatf("%s: IRQ_STATUS 0x%08h without WITHHELD", what, irq));

      // a boundary swaps nothing in
      single_strobe(10);
      env.wait_cycles(250);
      check_status(0, {what, ", after a boundary"});
    endtask

    task run();
      set_up_adapting(Rms, 900000);
      withheld(MinDriveLowered, ResultRank, 3);
      withheld(MinDriveReset, ResultLowDrive, 2);
      withheld(MinDriveLowered, ResultRank, 2);
      check_latency("end");
      finish_checks();
    endtask
  endclass

  // guard slot edges and mute edges
  class gd_corner_guard_edges extends gd_corner_test;
    localparam int Period = 2000;
    localparam int Target = 1;
    localparam int Taker = 0;
    localparam int MuteRaise = 4;
    localparam int ClearDrop = 2;
    localparam int FeedLead = 8;
    localparam int Window = 24;
    localparam bit [31:0] ClipLevel = 32'h1800;
    localparam bit [31:0] Peak = 32'h0000_4e20;
    bit [32*Chains-1:0] inputs[longint];
    bit clipped[longint];
    gd_coef_set set = new;

    function new(gd_env env);
      super.new(env, "corner_guard_edges");
    endfunction

    task watch_inputs();
      forever begin
        @(negedge vif.clk);
        inputs[vif.cycle] = vif.s_tx_data_s;
        if (inputs.exists(vif.cycle - 4000)) inputs.delete(vif.cycle - 4000);
      end
    endtask

    function bit [31:0] sent(int chain, longint cycle);
      return inputs[cycle-Latency][32*chain+:32];
    endfunction

    function bit [31:0] shown(int chain, longint cycle);
      return env.dac.history[cycle][32*chain+:32];
    endfunction

    // identity plus 0.5 on neighbor A: y = (2^14 x + 2^13 xA + 2^13) >> 14, exact
    function bit [31:0] taker_output(longint cycle, bit fed);
      bit [31:0] own = sent(Taker, cycle);
      bit [31:0] neighbor = fed ? sent(Target, cycle) : 32'd0;
      int i = (16384 * sample_i(own) + 8192 * sample_i(neighbor) + 8192) >>> 14;
      int q = (16384 * sample_q(own) + 8192 * sample_q(neighbor) + 8192) >>> 14;
      return pack_iq(i, q);
    endfunction

    // gating edges of the output and the neighbor term
    task check_edges(string what, bit on, longint output_edge, longint feed_edge);
      env.wait_cycles(int'(feed_edge + Window - vif.cycle + 2));
      for (longint k = output_edge - Window; k < output_edge + Window; k++) begin
        bit live = (k >= output_edge) == on;
        bit [31:0] expected = live ? sent(Target, k) : 32'd0;
        if (clipped.exists(k)) continue;
        if (shown(Target, k) !== expected)
          report_error($sformatf(
                       "%s: cycle %0d (edge %0d) chain %0d output 0x%08h, expected 0x%08h",
                       what,
                       k,
                       output_edge,
                       Target,
                       shown(
                           Target, k
                       ),
                       expected
                       ));
      end
      for (longint k = feed_edge - Window; k < feed_edge + Window; k++) begin
        bit fed = (k >= feed_edge) == on;
        if (clipped.exists(k)) continue;
        if (shown(Taker, k) !== taker_output(k, fed))
          report_error($sformatf(
                       "%s: cycle %0d (edge %0d) chain %0d output 0x%08h, expected 0x%08h with the neighbor term %s",
                       what,
                       k,
                       feed_edge,
                       Taker,
                       shown(
                           Taker, k
                       ),
                       taker_output(
                           k, fed
                       ),
                       fed ? "in" : "out"
                       ));
      end
    endtask

    task check_unmuted(string what, longint strobe);
      env.wait_cycles(int'(strobe + FeedLead + Window - vif.cycle + 2));
      for (longint k = strobe + 1; k < strobe + FeedLead + Window; k++) begin
        bit gated = shown(Target, k) !== sent(Target, k) || shown(Taker, k) !== taker_output(k, 1);
        if (gated && !clipped.exists(k))
          report_error($sformatf(
                       "%s: cycle %0d, %0d after the strobe, output of chain %0d or %0d gated",
                       what,
                       k,
                       k - strobe,
                       Target,
                       Taker
                       ));
      end
    endtask

    task clip(longint leaves);
      clipped[leaves] = 1;
      env.source.inject(leaves - Latency, Target, Peak);
    endtask

    // one clipped sample, then mute and clear
    task clip_round(string what, longint leaves, longint spared, longint muting);
      gd_apb_item item = new;
      longint done;
      clip(leaves);
      if (spared > 0) check_unmuted({what, ", strobe before the mute"}, spared);
      check_edges({what, ", mute"}, 0, muting + MuteRaise + 1, muting + MuteRaise + 1 + FeedLead);
      check_status(Target, {what, ", muted"});
      read_expect(RegFaultLo, 32'(1 << Target), '1, {what, ", FAULT_LO"});

      // clear between strobes
      wait_until(muting + Period / 2);
      item.write = 1;
      item.addr  = chain_reg(Target, ChCmd);
      item.data  = CmdClearFault;
      item.strb  = 4'hf;
      env.apb.transfer(item);
      done = item.done_cycle;
      check_edges({what, ", clear"}, 1, done + ClearDrop + 1, done + ClearDrop + 1 + FeedLead);
      check_status(Target, {what, ", cleared"});
      write(RegIrqStatus, 32'h1);
    endtask

    function longint strobe_after(longint cycle);
      longint s = env.radio.next_strobe;
      while (s < cycle) s += Period;
      return s;
    endfunction

    task run();
      longint s;
      set_budget(200000);
      bring_up();
      gd_model_guard_checks(GuardFaults);
      env.source.kind = gd_tx_source::SrcRandom;
      env.source.amplitude = 3000;
      write(RegClipLevel, ClipLevel);
      for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl),
              c == Target ? CtrlEnable | CtrlCfrEn :
                                  c == Taker ? CtrlEnable | CtrlDpdEn : CtrlEnable);
      commit_held();
      set.identity();
      set.coef_i[34] = 32'h0080_0000;
      load_image_dma(Taker, set, 32'h00a0_0000);
      model_image(Taker, set);
      wait_ready(Taker);
      single_strobe(10);
      env.wait_cycles(300);
      check_status(Taker, "neighbor set swapped in");
      fork
        watch_inputs();
      join_none
      guard_limits(32'hffff_ffff, 0, 32'hffff);
      env.radio.period = Period;
      env.radio.start(400);
      env.wait_cycles(500);

      // the first counted sample of a slot, one outside before it
      s = strobe_after(vif.cycle + 300);
      clip_round("first sample of the slot", s + 1, s, s + Period);

      // the last counted sample of a slot, one outside after it
      s = strobe_after(vif.cycle + 300);
      clip_round("last sample of the slot", s, 0, s);
      check_unmuted("sample after the slot", s + Period);

      // the same edges at the next strobes
      s = strobe_after(vif.cycle + 300);
      clip_round("first sample again", s + 1, s, s + Period);
      s = strobe_after(vif.cycle + 300);
      clip_round("last sample again", s, 0, s);

      // a count equal to the limit leaves the chain on, the first and last samples make two
      guard_limits(32'hffff_ffff, 1, 32'hffff);
      s = strobe_after(vif.cycle + 300);
      clip(s + 1);
      check_unmuted("one clip at a limit of one", s + Period);
      s = strobe_after(vif.cycle + 300);
      clip(s + 1);
      clip_round("first and last samples at a limit of one", s + Period, s, s + Period);
      env.radio.hold();
      check_latency("end");
      finish_checks();
    endtask
  endclass

  // slot clip counts above 0xffff
  class gd_corner_guard_count extends gd_corner_test;
    localparam int Target = 1;
    localparam int ShortSlot = 60000;
    localparam int LongSlot = 70000;

    function new(gd_env env);
      super.new(env, "corner_guard_count");
    endfunction

    task strobe_at(longint cycle);
      env.radio.start(int'(cycle - vif.cycle - 1));
      wait_strobe();
      env.radio.hold();
    endtask

    task check_muted(string what, bit expected);
      bit [31:0] status;
      int count;
      env.wait_cycles(40);
      count = gd_model_guard_count(Target, SlotClip);
      read(chain_reg(Target, ChStatus), status);
      $display("%s: %0d clips in the slot, CH_STATUS 0x%08h", what, count, status);
      if (status[1] != expected)
        report_error($sformatf(
                     "%s: %0d clips, limit 0xffff, CH_STATUS 0x%08h, MUTED expected %0b",
                     what,
                     count,
                     status,
                     expected
                     ));
      check_status(Target, what);
    endtask

    task run();
      longint first;
      set_budget(LongSlot + ShortSlot + 60000);
      bring_up();
      gd_model_guard_checks(GuardFaults);
      write(RegClipLevel, 32'h1800);
      write(chain_reg(Target, ChCtrl), CtrlEnable | CtrlCfrEn);
      commit_held();
      guard_limits(32'hffff_ffff, 32'hffff, 32'hffff);
      first = vif.cycle + 100;
      strobe_at(first);
      env.source.kind = gd_tx_source::SrcFullScale;
      strobe_at(first + ShortSlot);
      check_muted("short slot", 0);
      strobe_at(first + ShortSlot + LongSlot);
      check_muted("long slot", 1);
      quiet();
      clear_mutes();
      env.wait_cycles(40);
      check_status(Target, "cleared");
      finish_checks();
    endtask
  endclass

  function automatic gd_test gd_make_corner_test(string name, gd_env env);
    case (name)
      "corner_commit_strobe": begin
        gd_corner_commit_strobe test = new(env);
        return test;
      end
      "corner_disable_capture": begin
        gd_corner_disable_capture test = new(env);
        return test;
      end
      "corner_uplink_capture": begin
        gd_corner_uplink_capture test = new(env);
        return test;
      end
      "corner_rollback_build": begin
        gd_corner_rollback_build test = new(env);
        return test;
      end
      "corner_rollback_update": begin
        gd_corner_rollback_update test = new(env);
        return test;
      end
      "corner_rank": begin
        gd_corner_rank test = new(env);
        return test;
      end
      "corner_guard_count": begin
        gd_corner_guard_count test = new(env);
        return test;
      end
      "corner_guard_edges": begin
        gd_corner_guard_edges test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
