package gd_sched_tests_pkg;
  import gd_tb_pkg::*;
  import gd_top_tests_pkg::*;
  import gd_safety_tests_pkg::*;

  typedef struct {
    int input_index;
    int chain;
    longint rise;
  } gd_pick_t;

  // requests that the scheduler must hold until a chain can be picked
  class gd_sched_test extends gd_safety_test;
    gd_pick_t picks[$];
    int target;
    int target_input;

    function new(gd_env env, string name);
      super.new(env, name);
    endfunction

    task watch_picks();
      bit on[Obs];
      foreach (on[i]) on[i] = 0;
      forever begin
        @(negedge vif.clk);
        for (int i = 0; i < Obs; i++) begin
          bit now_on = vif.m_obs_en_s[i] === 1'b1;
          if (now_on && !on[i]) begin
            gd_pick_t pick;
            pick.input_index = i;
            pick.chain = int'(vif.m_obs_sel_s[6*i+:6]);
            pick.rise = vif.cycle;
            picks.push_back(pick);
          end
          on[i] = now_on;
        end
      end
    endtask

    // picks of the target's input from index FROM on
    function int input_picks(int from);
      int count = 0;
      for (int k = from; k < picks.size(); k++) if (picks[k].input_index == target_input) count++;
      return count;
    endfunction

    task wait_input_picks(int from, int count, longint limit = 200000);
      longint start = vif.cycle;
      while (input_picks(from) < count && vif.cycle - start < limit) env.wait_cycles(50);
      if (input_picks(from) < count)
        report_error($sformatf(
                     "input %0d: %0d picks in %0d cycles, expected %0d",
                     target_input,
                     input_picks(
                         from
                     ),
                     limit,
                     count
                     ));
    endtask

    // first pick of the target's input from index FROM on, -1 if none came within the limit
    task next_input_pick(int from, output int index, input longint limit = 200000);
      longint start = vif.cycle;
      index = -1;
      forever begin
        for (int k = from; k < picks.size(); k++)
        if (picks[k].input_index == target_input) begin
          index = k;
          return;
        end
        if (vif.cycle - start >= limit) break;
        @(negedge vif.clk);
      end
      report_error($sformatf("input %0d: no pick within %0d cycles", target_input, limit));
    endtask

    task status_at(int chain, output bit [31:0] status, output longint cycle);
      gd_apb_item item = new;
      item.write = 0;
      item.addr  = chain_reg(chain, ChStatus);
      env.apb.transfer(item);
      status = item.rdata;
      cycle  = item.setup_cycle;
    endtask

    // reads of the target until IN_FLIGHT clears: the last read still in flight and the first
    // one out of it
    task wait_flight_end(output longint busy, output longint free, input longint limit = 200000);
      bit [31:0] status;
      longint cycle, start = vif.cycle;
      busy = -1;
      free = -1;
      forever begin
        status_at(target, status, cycle);
        if (!status[4]) begin
          free = cycle;
          return;
        end
        busy = cycle;
        if (vif.cycle - start > limit) break;
      end
      report_error(
          $sformatf(
          "chain %0d still in flight after %0d cycles, CH_STATUS 0x%08h", target, limit, status));
    endtask

    // The target became eligible between the reads BUSY and FREE, so a pick of another chain
    // that rose in between may have been made before it was. The pick after that one is then
    // the target's.
    task expect_next_pick(longint busy, longint free, string what);
      int first, second;
      next_input_pick(0, first);
      while (first >= 0 && picks[first].rise <= busy) next_input_pick(first + 1, first);
      if (first < 0) return;
      if (picks[first].chain == target) begin
        $display("%s: chain %0d picked in cycle %0d, eligible from cycle %0d to %0d", what, target,
                 picks[first].rise, busy, free);
        return;
      end
      if (picks[first].rise <= free + 8) begin
        next_input_pick(first + 1, second);
        if (second >= 0 && picks[second].chain == target) begin
          $display("%s: chain %0d picked in cycle %0d after chain %0d in cycle %0d", what, target,
                   picks[second].rise, picks[first].chain, picks[first].rise);
          return;
        end
        if (second >= 0) first = second;
      end
      report_error($sformatf(
                   "%s: input %0d picked chain %0d in cycle %0d, expected the forced chain %0d, out of flight by cycle %0d",
                   what,
                   target_input,
                   picks[first].chain,
                   picks[first].rise,
                   target,
                   free
                   ));
    endtask

    task set_control(int chain, bit [31:0] control);
      write(chain_reg(chain, ChCtrl), control);
      commit();
      strobe_at(vif.cycle + 20);
      wait_pending_clear();
    endtask

    task start_up();
      set_budget(2000000);
      bring_up();
      start_monitors();
      fork
        watch_picks();
      join_none
      observed_traffic();
      settle = 64;
      capture_delay = 4;
      identity_all(CtrlEnable | CtrlDpdEn | CtrlAdaptEn);
      target = $urandom_range(0, Chains - 1);
      target_input = input_of(target);
      $display("chain %0d on input %0d", target, target_input);
    endtask

    task finish_up();
      bit [31:0] observations;
      stop_and_settle();
      for (int c = 0; c < Chains; c++) begin
        read(chain_reg(c, ChObs), observations);
        $display("chain %0d: %0d observations, %0d aborts", c, observations[15:0],
                 observations[31:16]);
      end
      finish_checks();
    endtask
  endclass

  // FORCE written while the chain is in flight: its input picks it as soon as it is eligible
  class gd_sched_force_in_flight extends gd_sched_test;
    function new(gd_env env);
      super.new(env, "sched_force_in_flight");
    endfunction

    task run();
      bit [31:0] status;
      longint busy, free, cycle;
      int index;
      start_up();

      // SHARE of one, so the oldest pick of the target itself earns the credit
      observing(1, 1);
      index = 0;
      do next_input_pick(index, index); while (index >= 0 && picks[index++].chain != target);
      if (index < 0) return;
      command(target, CmdForce);
      status_at(target, status, cycle);
      if (!status[4])
        report_error($sformatf(
                     "chain %0d not in flight at the force, CH_STATUS 0x%08h", target, status));
      picks.delete();
      wait_flight_end(busy, free);
      expect_next_pick(busy, free, "force in flight");
      finish_up();
    endtask
  endclass

  // FORCE written while the chain waits, eligible, behind older chains: the next pick is its own
  class gd_sched_force_waiting extends gd_sched_test;
    function new(gd_env env);
      super.new(env, "sched_force_waiting");
    endfunction

    task run();
      bit [31:0] status;
      longint busy, free, written;
      int index;
      start_up();

      observing(1, 1);
      index = 0;
      do next_input_pick(index, index); while (index >= 0 && picks[index++].chain != target);
      if (index < 0) return;
      wait_flight_end(busy, free);
      status_at(target, status, busy);
      command(target, CmdForce);
      written = vif.cycle;
      if (status[4] || !status[8])
        report_error($sformatf(
                     "chain %0d not eligible before the force, CH_STATUS 0x%08h", target, status));
      index = 0;
      do next_input_pick(index, index); while (index >= 0 && picks[index++].rise <= written);
      if (index < 0) return;
      index--;
      if (picks[index].chain != target)
        report_error($sformatf(
                     "input %0d picked chain %0d in cycle %0d, expected the chain %0d forced in cycle %0d",
                     target_input,
                     picks[index].chain,
                     picks[index].rise,
                     target,
                     written
                     ));
      else
        $display(
            "force while waiting: chain %0d picked in cycle %0d, forced in cycle %0d",
            target,
            picks[index].rise,
            written
        );
      finish_up();
    endtask
  endclass

  // FORCE written while adaptation is off: the chain is picked first once a commit turns it on.
  // The chain has just been observed, so without the force the older chains of its input would
  // come first.
  class gd_sched_force_ineligible extends gd_sched_test;
    function new(gd_env env);
      super.new(env, "sched_force_ineligible");
    endfunction

    task run();
      bit [31:0] status;
      longint strobe, busy, free;
      int index;
      start_up();

      observing(1, 1);
      index = 0;
      do next_input_pick(index, index); while (index >= 0 && picks[index++].chain != target);
      if (index < 0) return;
      next_input_pick(index, index);
      if (index < 0) return;
      set_control(target, CtrlEnable | CtrlDpdEn);
      control_ok[target] = 0;
      wait_flight_end(busy, free);
      command(target, CmdForce);
      env.wait_cycles(2000);
      status_at(target, status, busy);
      if (status[4])
        report_error($sformatf(
                     "chain %0d picked with adaptation off, CH_STATUS 0x%08h", target, status));

      write(chain_reg(target, ChCtrl), CtrlEnable | CtrlDpdEn | CtrlAdaptEn);
      commit();
      picks.delete();
      strobe = vif.cycle + 20;
      strobe_at(strobe);
      wait_pending_clear();
      control_ok[target] = 1;
      index = 0;
      do next_input_pick(index, index); while (index >= 0 && picks[index++].rise <= strobe);
      if (index < 0) return;
      index--;
      if (picks[index].chain != target)
        report_error($sformatf(
                     "input %0d picked chain %0d in cycle %0d, expected the forced chain %0d once the commit of the strobe in cycle %0d enabled it",
                     target_input,
                     picks[index].chain,
                     picks[index].rise,
                     target,
                     strobe
                     ));
      else
        $display(
            "force while ineligible: chain %0d picked in cycle %0d, strobe in cycle %0d",
            target,
            picks[index].rise,
            strobe
        );
      finish_up();
    endtask
  endclass

  // The same FORCE twice on one chain, written while the scheduler is off. Kept through two
  // commits that leave the chain enabled, it makes the chain the first pick of its input. Cancelled
  // by a commit that disables the chain, it leaves the chain to wait its turn by age.
  class gd_sched_force_cancel extends gd_sched_test;
    int served;

    function new(gd_env env);
      super.new(env, "sched_force_cancel");
    endfunction

    // The scheduler is stopped once the pick after a new one of the target has risen. The target's
    // capture completed, so it is younger than every other chain of its input but the one picked
    // after it, whose capture the stop may cut.
    task stop_behind_target();
      bit [31:0] at_pick, at_stop;
      int index, next, from = picks.size();
      forever begin
        next_input_pick(from, index);
        if (index < 0) return;
        from = index + 1;
        if (picks[index].chain != target) continue;
        read(chain_reg(target, ChObs), at_pick);
        next_input_pick(from, next);
        if (next < 0) return;
        break;
      end
      stop_and_settle();
      read(chain_reg(target, ChObs), at_stop);
      if (at_stop[15:0] != at_pick[15:0] + 16'd1 || at_stop[31:16] != at_pick[31:16])
        report_error($sformatf(
                     "chain %0d: CH_OBS 0x%08h at its pick, 0x%08h at the stop, expected one more completed capture",
                     target,
                     at_pick,
                     at_stop
                     ));
      $display("chain %0d picked last but one on input %0d, chain %0d last", target, target_input,
               picks[next].chain);
    endtask

    // position of the target among the first picks of its input after a restart, -1 if absent
    task restart(output int order);
      int index = 0;
      picks.delete();
      observing(1, 1);
      wait_input_picks(0, served);
      order = -1;
      for (int k = 0; k < served; k++) begin
        next_input_pick(index, index);
        if (index < 0) return;
        if (picks[index].chain == target) begin
          order = k;
          return;
        end
        index++;
      end
    endtask

    task run();
      int order;
      start_up();
      for (int c = 0; c < Chains; c++) if (input_of(c) == target_input) served++;

      // held: the enable stays set through the same commits
      observing(1, 1);
      stop_behind_target();
      command(target, CmdForce);
      set_control(target, CtrlEnable | CtrlDpdEn | CtrlAdaptEn);
      set_control(target, CtrlEnable | CtrlDpdEn | CtrlAdaptEn);
      restart(order);
      if (order != 0)
        report_error($sformatf(
                     "held force: chain %0d picked as pick %0d of input %0d after the restart, expected pick 1",
                     target,
                     order + 1,
                     target_input
                     ));
      else $display("force held: chain %0d picked as pick 1 of %0d", target, served);

      // cancelled: disabled and enabled again before the restart
      stop_behind_target();
      command(target, CmdForce);
      set_control(target, CtrlDpdEn | CtrlAdaptEn);
      control_ok[target] = 0;
      set_control(target, CtrlEnable | CtrlDpdEn | CtrlAdaptEn);
      control_ok[target] = 1;
      restart(order);
      if (order >= 0 && order < served - 2)
        report_error($sformatf(
                     "cancelled force: chain %0d picked as pick %0d of input %0d after the restart, expected pick %0d or later by age",
                     target,
                     order + 1,
                     target_input,
                     served - 1
                     ));
      else
        $display("force cancelled: chain %0d picked as pick %0d of %0d", target, order + 1, served);
      finish_up();
    endtask
  endclass

  // CLEAR_FAULT on a faulted chain while the rollback of its mute on probation waits
  class gd_sched_clear_fault_rollback extends gd_sched_test;
    function new(gd_env env);
      super.new(env, "sched_clear_fault_rollback");
    endfunction

    task expect_bits(bit [31:0] mask, bit [31:0] value, string where);
      bit [31:0] status;
      longint cycle;
      status_at(target, status, cycle);
      if ((status & mask) != value)
        report_error($sformatf(
                     "%s: chain %0d CH_STATUS 0x%08h in cycle %0d, bits 0x%08h expected 0x%08h",
                     where,
                     target,
                     status,
                     cycle,
                     mask,
                     value
                     ));
    endtask

    task run();
      bit [31:0] status;
      longint start, strobe;
      gd_apb_item clear = new;
      set_budget(2000000);
      observed_bring_up(1);
      target = $urandom_range(0, Chains - 1);
      target_input = input_of(target);
      write(RegClipLevel, 32'h1800);
      identity_all(CtrlEnable | CtrlDpdEn | CtrlAdaptEn);
      set_control(target, CtrlEnable | CtrlDpdEn | CtrlAdaptEn | CtrlCfrEn);
      judge_chains('1);

      // faulted on overrange, with OVR_LIMIT 2, while not on probation
      receiver.full_scale[target] = 1;
      observing(1, 16, 2);
      start = vif.cycle;
      do begin
        env.wait_cycles(300);
        read(chain_reg(target, ChStatus), status);
      end while (!status[2] && vif.cycle - start < 400000);
      receiver.full_scale[target] = 0;
      stop_and_settle();
      if (!status[2] || status[5]) begin
        report_error(
            $sformatf(
            "chain %0d: CH_STATUS 0x%08h, expected FAULTED without a rollback", target, status));
        return;
      end

      // a new set on probation, then muted by the clip limit
      image(target, 0);
      wait_ready(target);
      single_strobe(10);
      env.wait_cycles(250);
      expect_bits(32'h0000_000e, 32'h0000_000c, "faulted, swapped in on probation");
      env.source.kind = gd_tx_source::SrcPeaky;
      env.wait_cycles(3000);
      guard_limits(32'hffff_ffff, 3, 32'hffff);

      // The mute comes 4 cycles after the strobe and its rollback lands at the boundary 32
      // cycles after it, so the clear completes in between.
      strobe = vif.cycle + 40;
      clear.write = 1;
      clear.addr = chain_reg(target, ChCmd);
      clear.data = CmdClearFault;
      clear.strb = 4'hf;
      fork
        strobe_at(strobe);
        access_at(clear, strobe + 12);
      join
      guard_limits();
      expect_bits(32'h0000_0026, 32'h0000_0026, "CLEAR_FAULT while the mute's rollback waits");
      env.wait_cycles(400);
      expect_bits(32'h0000_0026, 32'h0000_0006, "after the rollback");
      read_expect(RegFaultLo, 32'(1) << target, 32'(1) << target,
                  "FAULT_LO after the ignored clear");

      // a clear after the rollback ends the fault and the mute
      quiet();
      command(target, CmdClearFault);
      env.wait_cycles(20);
      expect_bits(32'h0000_0026, 32'h0000_0000, "cleared after the rollback");
      check_status_all("end");
    endtask
  endclass

  // CLEAR_FAULT on a faulted chain while its neighbor captures, twice, with the chain faulted
  // alone or faulted and muted. Only the two chains adapt, so the neighbor's capture starts on a
  // free buffer once settle has elapsed.
  class gd_clear_fault_mid_capture extends gd_sched_test;
    localparam int ClearIntoCapture = 2000;
    localparam int BufferFree = 4000;
    int capturer;
    bit muted;

    static function string test_name(bit muted);
      if (muted) return "clear_fault_muted_mid_capture";
      return "clear_fault_mid_capture";
    endfunction

    function new(gd_env env, bit muted);
      super.new(env, test_name(muted));
      this.muted = muted;
    endfunction

    task expect_bits(int chain, bit [31:0] mask, bit [31:0] value, string where);
      bit [31:0] status;
      longint cycle;
      status_at(chain, status, cycle);
      if ((status & mask) != value)
        report_error($sformatf(
                     "%s: chain %0d CH_STATUS 0x%08h in cycle %0d, bits 0x%08h expected 0x%08h",
                     where,
                     chain,
                     status,
                     cycle,
                     mask,
                     value
                     ));
    endtask

    task wait_fall(longint rise, output longint fall);
      longint start = vif.cycle;
      fall = -1;
      while (fall < 0 && vif.cycle - start < 100000) begin
        foreach (monitor.ended[k]) if (monitor.ended[k].rise == rise) fall = monitor.ended[k].fall;
        if (fall < 0) env.wait_cycles(20);
      end
      if (fall < 0) report_error($sformatf("switch on since cycle %0d never fell", rise));
    endtask

    // a pick of the target after the cycle given, on whichever input serves it
    task wait_target_pick(longint after);
      longint start = vif.cycle;
      forever begin
        foreach (picks[k]) if (picks[k].chain == target && picks[k].rise > after) return;
        if (vif.cycle - start > 200000) break;
        env.wait_cycles(20);
      end
      report_error($sformatf("chain %0d not picked after its clear in cycle %0d", target, after));
    endtask

    task wait_out_of_flight(int chain);
      bit [31:0] status;
      longint cycle, start = vif.cycle;
      do status_at(chain, status, cycle); while (status[4] && vif.cycle - start < 200000);
      if (status[4]) report_error($sformatf("chain %0d still in flight", chain));
    endtask

    // faulted on overrange with OVR_LIMIT 2, and muted by a clip limit of 3 at one strobe
    task fault_target(bit mute);
      bit [31:0] status;
      longint start;
      receiver.full_scale[target] = 1;
      observing(1, 16, 2);
      start = vif.cycle;
      do begin
        env.wait_cycles(300);
        read(chain_reg(target, ChStatus), status);
      end while (!status[2] && vif.cycle - start < 400000);
      receiver.full_scale[target] = 0;
      stop_and_settle();
      if (mute) begin
        guard_limits(32'hffff_ffff, 3, 32'hffff);
        strobe_at(vif.cycle + 20);
        env.wait_cycles(20);
        guard_limits();
      end
      expect_bits(target, 32'h0000_0006, {29'd0, 1'b1, mute, 1'b0}, "before the clear");
    endtask

    task round(bit mute);
      string what = "faulted";
      bit [31:0] before_capture, after_capture, target_before, target_after;
      longint clear_done, fall;
      int index;
      gd_apb_item item = new;

      if (mute) what = "faulted and muted";
      fault_target(mute);
      read(chain_reg(capturer, ChObs), before_capture);
      read(chain_reg(target, ChObs), target_before);

      // The buffer is free within 3,900 cycles of the last flight, so the neighbor's capture
      // starts once settle has elapsed and the clear lands inside it.
      env.wait_cycles(BufferFree);
      observing(1, 16, 4);
      next_input_pick(picks.size(), index);
      if (index < 0) return;
      if (picks[index].chain != capturer)
        report_error($sformatf(
                     "%s: chain %0d picked while chain %0d is faulted, expected chain %0d",
                     what,
                     picks[index].chain,
                     target,
                     capturer
                     ));
      clear_done = picks[index].rise + settle + ClearIntoCapture;
      item.write = 1;
      item.addr  = chain_reg(target, ChCmd);
      item.data  = CmdClearFault;
      item.strb  = 4'hf;
      access_at(item, clear_done);
      env.wait_cycles(10);
      expect_bits(target, 32'h0000_0006, 32'h0, {what, ", cleared"});

      // A muted neighbor turns live at the clear, so the capture aborts (Capture). Without the
      // mute the capture runs on to its end. The cleared chain is picked after it either way.
      wait_fall(picks[index].rise, fall);
      if (mute) begin
        if (fall < clear_done || fall > clear_done + 100)
          report_error($sformatf(
                       "%s: switch of chain %0d fell in cycle %0d, expected an abort after the clear in cycle %0d",
                       what,
                       capturer,
                       fall,
                       clear_done
                       ));
        read(chain_reg(capturer, ChObs), after_capture);
        if (after_capture[15:0] != before_capture[15:0] ||
            after_capture[31:16] == before_capture[31:16])
          report_error($sformatf(
                       "%s: chain %0d CH_OBS 0x%08h, 0x%08h before, expected an abort and no completed capture",
                       what,
                       capturer,
                       after_capture,
                       before_capture
                       ));
      end else begin
        if (fall - picks[index].rise < settle + CaptureLength + capture_delay)
          report_error($sformatf(
                       "%s: switch of chain %0d on from cycle %0d to %0d, shorter than a capture",
                       what,
                       capturer,
                       picks[index].rise,
                       fall
                       ));
        if (clear_done <= fall - CaptureLength - capture_delay)
          report_error($sformatf(
                       "%s: clear in cycle %0d before the capture ending in cycle %0d",
                       what,
                       clear_done,
                       fall
                       ));
        wait_out_of_flight(capturer);
        read(chain_reg(capturer, ChObs), after_capture);
        if (after_capture[15:0] == before_capture[15:0] ||
          after_capture[31:16] != before_capture[31:16])
          report_error($sformatf(
                       "%s: chain %0d CH_OBS 0x%08h, 0x%08h before, expected a completed capture and no abort",
                       what,
                       capturer,
                       after_capture,
                       before_capture
                       ));
      end
      wait_target_pick(clear_done);
      wait_out_of_flight(target);
      stop_and_settle();
      read(chain_reg(target, ChObs), target_after);
      if (target_after[15:0] == target_before[15:0])
        report_error($sformatf(
                     "%s: chain %0d CH_OBS 0x%08h, 0x%08h before, no capture completed after the clear",
                     what,
                     target,
                     target_after,
                     target_before
                     ));
      $display(
          "%s: clear of chain %0d in cycle %0d, inside the capture of chain %0d ending in cycle %0d",
          what, target, clear_done, capturer, fall);
      check_status_all({what, ", after the clear"});
    endtask

    task run();
      set_budget(3000000);
      bring_up();
      start_monitors();
      gd_model_guard_checks(GuardFaults);
      fork
        watch_picks();
      join_none
      observed_traffic();
      settle = 64;
      capture_delay = 4;
      target = $urandom_range(0, Chains - 1);
      capturer = (target + 1) % Chains;
      target_input = input_of(capturer);
      $display("chain %0d faulted, chain %0d captures on input %0d", target, capturer,
               target_input);
      write(RegClipLevel, 32'h1800);
      identity_all(CtrlEnable | CtrlDpdEn | CtrlAdaptEn);
      for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl),
              c == target ? CtrlEnable | CtrlDpdEn | CtrlAdaptEn | CtrlCfrEn :
              c == capturer ? CtrlEnable | CtrlDpdEn | CtrlAdaptEn : CtrlEnable | CtrlDpdEn);
      commit_held();
      control_ok = '0;
      control_ok[target] = 1;
      control_ok[capturer] = 1;

      repeat (2) round(muted);
      finish_up();
    endtask
  endclass

  function automatic gd_test gd_make_sched_test(string name, gd_env env);
    case (name)
      "sched_force_in_flight": begin
        gd_sched_force_in_flight test = new(env);
        return test;
      end
      "sched_force_waiting": begin
        gd_sched_force_waiting test = new(env);
        return test;
      end
      "sched_force_ineligible": begin
        gd_sched_force_ineligible test = new(env);
        return test;
      end
      "sched_force_cancel": begin
        gd_sched_force_cancel test = new(env);
        return test;
      end
      "sched_clear_fault_rollback": begin
        gd_sched_clear_fault_rollback test = new(env);
        return test;
      end
      "clear_fault_mid_capture": begin
        gd_clear_fault_mid_capture test = new(env, 0);
        return test;
      end
      "clear_fault_muted_mid_capture": begin
        gd_clear_fault_mid_capture test = new(env, 1);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
