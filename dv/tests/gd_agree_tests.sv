package gd_agree_tests_pkg;
  import gd_tb_pkg::*;
  import gd_top_tests_pkg::*;
  import gd_safety_tests_pkg::*;
  import gd_sched_tests_pkg::*;

  localparam bit [31:0] IrqBankBits = (32'd1 << IrqSwap) | (32'd1 << IrqRollback);
  localparam bit [2:0] ResultNone = 3'd0;
  localparam bit [2:0] ResultSuperseded = 3'd7;

  // IRQ_STATUS.SWAP and ROLLBACK, the irq line behind IRQ_ENABLE, and CH_STATUS.DPD_LIVE
  class gd_agree_irq_bank extends gd_test;
    gd_coef_set set = new;
    int target;

    function new(gd_env env);
      super.new(env, "agree_irq_bank");
    endfunction

    task expect_irq_bits(bit [31:0] expected, string where);
      read_expect(RegIrqStatus, expected, IrqBankBits, {where, ", IRQ_STATUS"});
    endtask

    task expect_line(bit level, string where);
      env.wait_cycles(3);
      if (vif.irq_s !== level)
        report_error($sformatf("%s: irq %b, expected %b", where, vif.irq_s, level));
    endtask

    task expect_live(bit [Chains-1:0] live, string where);
      bit [31:0] status;
      for (int c = 0; c < Chains; c++) begin
        read(chain_reg(c, ChStatus), status);
        if (status[0] !== live[c])
          report_error(
              $sformatf(
              "%s: chain %0d CH_STATUS 0x%08h, DPD_LIVE expected %b", where, c, status, live[c]));
      end
    endtask

    task boundary(string where);
      single_strobe(10);
      env.wait_cycles(250);
      check_status_all(where);
    endtask

    task run();
      bit [Chains-1:0] others;
      set_budget(3000000);
      bring_up();
      observed_traffic();
      target = $urandom_range(0, Chains - 1);
      others = ~(Chains'(1) << target);
      $display("chain %0d rolled back", target);

      // reset
      expect_irq_bits(0, "after reset");
      expect_live('0, "after reset");
      write(RegIrqEnable, IrqBankBits);
      expect_line(0, "after reset");

      // dpd on, no valid bank yet
      for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl),
              c == target ? CtrlEnable | CtrlDpdEn | CtrlAdaptEn : CtrlEnable | CtrlDpdEn);
      commit_held();
      expect_line(0, "COMMIT raised, not enabled");
      expect_live('0, "no valid bank");

      // first swap
      init_chains();
      expect_irq_bits(0, "shadows ready, no boundary yet");
      boundary("identity swapped in");
      expect_irq_bits(32'd1 << IrqSwap, "identity swapped in");
      expect_line(1, "identity swapped in");
      expect_live('1, "identity swapped in");
      write(RegIrqStatus, IrqBankBits);
      expect_irq_bits(0, "SWAP cleared");
      expect_line(0, "SWAP cleared");

      // judged, then swapped so that last-good is valid
      judge_chains(Chains'(1) << target);
      expect_irq_bits(0, "observation without an update");
      if (!set.randomize() with {saturating == 0;})
        report_error("randomize of a coefficient set failed");
      load_image_dma(target, set, 32'h0020_0000);
      model_image(target, set);
      wait_ready(target);
      boundary("judged set kept as last-good");
      expect_irq_bits(32'd1 << IrqSwap, "image swapped in");
      write(RegIrqStatus, IrqBankBits);

      // rollback
      command(target, CmdRollback);
      env.wait_cycles(20);
      check_status(target, "rollback accepted");
      boundary("rollback applied");
      expect_irq_bits(32'd1 << IrqRollback, "rollback applied");
      expect_line(1, "rollback applied");
      expect_live('1, "rollback applied");

      // the line follows IRQ_ENABLE, the status stays
      write(RegIrqEnable, 32'd1 << IrqSwap);
      expect_line(0, "ROLLBACK set, only SWAP enabled");
      expect_irq_bits(32'd1 << IrqRollback, "ROLLBACK set, only SWAP enabled");
      write(RegIrqEnable, IrqBankBits);
      expect_line(1, "ROLLBACK enabled again");
      write(RegIrqStatus, IrqBankBits);
      expect_line(0, "ROLLBACK cleared");
      write(RegIrqEnable, 0);

      // dpd off by commit
      write(chain_reg(target, ChCtrl), CtrlEnable | CtrlAdaptEn);
      commit_held();
      expect_live(others, "target's DPD_EN cleared");
      expect_irq_bits(0, "commit alone");
      check_counters_quiet();
    endtask
  endclass

  // a ready shadow replaced by a later build counts as superseded, whichever job built it
  class gd_agree_result_replaced extends gd_test;
    gd_coef_set set = new;
    int image_count;

    function new(gd_env env);
      super.new(env, "agree_result_replaced");
    endfunction

    task image(int chain);
      if (!set.randomize() with {saturating == 0;})
        report_error("randomize of a coefficient set failed");
      image_count++;
      load_image_dma(chain, set, 32'h0030_0000 + 32'(image_count) * 32'h400);
      model_image(chain, set);
    endtask

    task job(int chain, bit is_image);
      if (is_image) image(chain);
      else command(chain, CmdInit);
    endtask

    task wait_building(int chain, string where);
      bit [31:0] status;
      longint start = vif.cycle;
      do
        read(chain_reg(chain, ChStatus), status);
      while (status[7:6] != 2'd1 && vif.cycle - start < 5000);
      if (status[7:6] != 2'd1) begin
        report_error($sformatf(
                     "%s: chain %0d never seen building, CH_STATUS 0x%08h", where, chain, status));
        return;
      end
      if (status[9])
        report_error(
            $sformatf(
            "%s: chain %0d SHADOW_VALID while building, CH_STATUS 0x%08h", where, chain, status));
    endtask

    task expect_shadow(int chain, bit [2:0] result, string where);
      bit [31:0] status;
      read(chain_reg(chain, ChStatus), status);
      if (status[22:20] != result || status[7:6] != 2'd2 || !status[9])
        report_error($sformatf(
                     "%s: chain %0d CH_STATUS 0x%08h, expected a ready valid shadow and RESULT %0d",
                     where,
                     chain,
                     status,
                     result
                     ));
    endtask

    task replace(int chain, bit first_image, bit second_image);
      string where = $sformatf(
          "%s replaced by %s", first_image ? "image" : "init", second_image ? "image" : "init"
      );
      bit [31:0] status;
      read(chain_reg(chain, ChStatus), status);
      if (status[22:20] != ResultNone)
        report_error($sformatf(
                     "%s: chain %0d CH_STATUS 0x%08h before the first job", where, chain, status));
      job(chain, first_image);
      wait_ready(chain);
      read(chain_reg(chain, ChStatus), status);
      if (status[22:20] == ResultSuperseded || status[7:6] != 2'd2 || !status[9])
        report_error($sformatf(
                     "%s: chain %0d CH_STATUS 0x%08h after the first build", where, chain, status));
      job(chain, second_image);
      wait_building(chain, where);
      wait_ready(chain);
      expect_shadow(chain, ResultSuperseded, where);
    endtask

    task run();
      set_budget(2000000);
      bring_up();
      observed_traffic();
      for (int c = 0; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn);
      commit_held();
      replace(0, 0, 0);
      replace(1, 0, 1);
      replace(2, 1, 0);
      replace(3, 1, 1);

      // the later build is the one swapped in
      single_strobe(10);
      env.wait_cycles(250);
      check_status_all("after the swap");
      check_latency("after the swap");
      check_counters_quiet();
    endtask
  endclass

  // overrange aborts up to OVR_LIMIT through a renewal, the fault's reports, and the chain
  // left out until CLEAR_FAULT
  class gd_agree_overrange_fault extends gd_sched_test;
    localparam int OverrangeLimit = 4;

    function new(gd_env env);
      super.new(env, "agree_overrange_fault");
    endfunction

    task run();
      bit [31:0] status, observations, irq, faults;
      longint start;
      int picks_before;
      set_budget(3000000);
      bring_up();
      start_monitors();
      fork
        watch_picks();
      join_none
      observed_traffic();
      settle = 64;
      capture_delay = 4;
      target = $urandom_range(0, Chains - 1);
      target_input = input_of(target);
      $display("chain %0d on input %0d", target, target_input);

      // target alone adapts
      for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl),
              c == target ? CtrlEnable | CtrlDpdEn | CtrlAdaptEn : CtrlEnable | CtrlDpdEn);
      commit_held();
      init_chains();
      single_strobe(10);
      env.wait_cycles(250);
      check_status_all("identity swapped in");
      write(RegIrqStatus, 32'h1ff);

      // every capture of the target overranged
      receiver.full_scale[target] = 1;
      observing(1, 16, OverrangeLimit);
      start = vif.cycle;
      do begin
        env.wait_cycles(300);
        read(chain_reg(target, ChStatus), status);
      end while (!status[2] && vif.cycle - start < 400000);
      read(chain_reg(target, ChObs), observations);
      read(RegIrqStatus, irq);
      read(RegFaultLo, faults);
      $display("cycle %0d: CH_STATUS 0x%08h, CH_OBS 0x%08h, IRQ_STATUS 0x%08h, FAULT_LO 0x%08h",
               vif.cycle, status, observations, irq, faults);
      if (!status[2] || !status[23] || status[5])
        report_error($sformatf(
                     "chain %0d: CH_STATUS 0x%08h, expected FAULTED and RENEWED without a rollback",
                     target,
                     status
                     ));
      if (observations[31:16] != OverrangeLimit || observations[15:0] != 0)
        report_error($sformatf(
                     "chain %0d: CH_OBS 0x%08h at the fault, expected %0d aborts and no observation",
                     target,
                     observations,
                     OverrangeLimit
                     ));
      if (!irq[IrqFault] || !irq[IrqRenewed])
        report_error($sformatf("IRQ_STATUS 0x%08h, expected FAULT and RENEWED", irq));
      if (faults != (32'd1 << target))
        report_error($sformatf("FAULT_LO 0x%08h, expected chain %0d alone", faults, target));

      // left out while faulted
      picks_before = picks.size();
      env.wait_cycles(30000);
      if (picks.size() != picks_before)
        report_error(
            $sformatf(
            "%0d picks while the only adapting chain was faulted", picks.size() - picks_before));
      read(chain_reg(target, ChObs), observations);
      if (observations[31:16] != OverrangeLimit)
        report_error($sformatf(
                     "chain %0d: CH_OBS 0x%08h after the wait while faulted", target, observations
                     ));

      // the fault handed to the model with the loop stopped, so that the scoreboard compares
      // FAULT_LO and IRQ_STATUS.FAULT of a chain that is faulted and not muted
      stop_and_settle();
      gd_model_guard_checks(GuardFaults);
      env.wait_cycles(20);
      read(RegFaultLo, faults);
      read(RegIrqStatus, irq);
      check_status_all("faulted, loop stopped");

      // clear, then a completed observation
      receiver.full_scale[target] = 0;
      command(target, CmdClearFault);
      env.wait_cycles(20);
      read(chain_reg(target, ChStatus), status);
      if (status[2] || status[23])
        report_error($sformatf("chain %0d: CH_STATUS 0x%08h after CLEAR_FAULT", target, status));
      read_expect(RegFaultLo, 0, '1, "FAULT_LO after CLEAR_FAULT");
      read(RegIrqStatus, irq);
      check_status_all("fault cleared");
      gd_model_guard_checks(0);
      observing(1, 16, OverrangeLimit);
      start = vif.cycle;
      do begin
        env.wait_cycles(500);
        read(chain_reg(target, ChObs), observations);
      end while (observations[15:0] == 0 && vif.cycle - start < 300000);
      if (observations[15:0] == 0)
        report_error($sformatf(
                     "chain %0d: no completed observation after CLEAR_FAULT, CH_OBS 0x%08h",
                     target,
                     observations
                     ));

      // counter cleared by a write of any value
      stop_and_settle();
      write(chain_reg(target, ChObs), 32'h5a5a_a5a5);
      read_expect(chain_reg(target, ChObs), 0, '1, "CH_OBS after a write");
      finish_checks();
    endtask
  endclass

  // DMA_LEN taken or ignored by each kind, and the export of a buffer that has held no capture
  class gd_agree_dma_lengths extends gd_test;
    localparam int ExportBeats = 5153;
    localparam int TableBeats = 161;
    gd_coef_set set = new;
    int target;

    function new(gd_env env);
      super.new(env, "agree_dma_lengths");
    endfunction

    task command_done(bit [31:0] addr, int length, bit [31:0] cmd, int span, string where);
      bit [31:0] previous, status;
      longint start;
      for (int k = 0; k < span; k++) env.axi.mem.delete(longint'(addr >> 4) + k);
      read(RegDmaStatus, previous);
      write(RegDmaAddr, addr);
      write(RegDmaLen, length);
      write_expect(RegDmaCmd, cmd, 0, {where, ", DMA_CMD"});
      start = vif.cycle;
      do begin
        env.wait_cycles(50);
        read(RegDmaStatus, status);
      end while ((status[31:24] == previous[31:24] || status[8]) && vif.cycle - start < 100000);
      if (status[31:24] != previous[31:24] + 8'd1 || status[8] || status[16])
        report_error($sformatf(
                     "%s: DMA_STATUS 0x%08h (0x%08h before), expected one more command done without error",
                     where,
                     status,
                     previous
                     ));
    endtask

    // every beat below COUNT written and none from COUNT to SPAN
    task expect_beats(bit [31:0] addr, int count, int span, string where);
      int missing = 0, extra = 0;
      for (int k = 0; k < span; k++) begin
        bit written = env.axi.mem.exists(longint'(addr >> 4) + k);
        if (k < count && !written) missing++;
        if (k >= count && written) extra++;
      end
      if (missing != 0 || extra != 0)
        report_error($sformatf(
                     "%s: %0d of the first %0d beats missing, %0d beats written beyond them",
                     where,
                     missing,
                     count,
                     extra
                     ));
    endtask

    function bit [127:0] beat(bit [31:0] addr, int index);
      longint line = longint'(addr >> 4) + index;
      return env.axi.mem.exists(line) ? env.axi.mem[line] : '1;
    endfunction

    task run();
      bit [31:0] addr;
      bit [31:0] registers[Chains][4];
      set_budget(1000000);
      bring_up();
      observed_traffic();
      target = $urandom_range(0, Chains - 1);

      // capture buffers that have held no capture
      for (int input_index = 0; input_index < Obs; input_index++) begin
        string where = $sformatf("input %0d before any capture", input_index);
        addr = 32'h0040_0000 + 32'(input_index) * 32'h0002_0000;
        command_done(addr, 32'h0002_0000, {23'd0, 1'(input_index), 6'd0, 2'd2}, ExportBeats + 64,
                     where);
        expect_beats(addr, ExportBeats, ExportBeats + 64, where);
        if (beat(addr, ExportBeats - 1) != '0)
          report_error($sformatf(
                       "%s: trailer 0x%032h, expected zero", where, beat(addr, ExportBeats - 1)));
      end

      // capture export cut by DMA_LEN
      addr = 32'h0048_0000;
      command_done(addr, 48, 32'h2, 64, "capture export of 48 bytes");
      expect_beats(addr, 3, 64, "capture export of 48 bytes");

      // table export ignores DMA_LEN
      addr = 32'h0050_0000;
      command_done(addr, 16, {18'd0, 6'(target), 5'd0, 3'd5}, TableBeats + 64,
                   "table export with DMA_LEN 16");
      expect_beats(addr, TableBeats, TableBeats + 64, "table export with DMA_LEN 16");
      if (beat(addr, TableBeats - 1) != {114'd0, 6'(target), 8'd0})
        report_error($sformatf(
                     "table export: beat 160 0x%032h, expected chain %0d and no valid point",
                     beat(
                         addr, TableBeats - 1
                     ),
                     target
                     ));

      // image load ignores DMA_LEN
      for (int c = 0; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn);
      commit_held();
      if (!set.randomize() with {saturating == 0;})
        report_error("randomize of a coefficient set failed");
      addr = 32'h0058_0000;
      env.axi.write_image(addr, set.coef_i, set.coef_q);
      command_done(addr, 0, {18'd0, 6'(target), 6'd0, 2'd1}, 0, "image load with DMA_LEN 0");
      model_image(target, set);
      wait_ready(target);
      single_strobe(10);
      env.wait_cycles(250);
      check_status_all("image swapped in");
      single_strobe(10);
      env.wait_cycles(250);

      // metrics export ignores DMA_LEN
      for (int c = 0; c < Chains; c++) begin
        read(chain_reg(c, ChObs), registers[c][0]);
        read(chain_reg(c, ChUpdates), registers[c][1]);
        read(chain_reg(c, ChPower), registers[c][2]);
        read(chain_reg(c, ChErr), registers[c][3]);
      end
      addr = 32'h0060_0000;
      command_done(addr, 16, 32'h3, Chains + 64, "metrics export with DMA_LEN 16");
      expect_beats(addr, Chains, Chains + 64, "metrics export with DMA_LEN 16");
      for (int c = 0; c < Chains; c++)
        if (beat(addr, c) != {registers[c][0], registers[c][1], registers[c][2], registers[c][3]})
          report_error($sformatf(
                       "metrics export: chain %0d beat 0x%032h, registers %08h %08h %08h %08h",
                       c,
                       beat(
                           addr, c
                       ),
                       registers[c][0],
                       registers[c][1],
                       registers[c][2],
                       registers[c][3]
                       ));
      if (registers[target][1] != 32'h1)
        report_error($sformatf(
                     "chain %0d: CH_UPDATES 0x%08h after one swap", target, registers[target][1]));
      check_counters_quiet();
    endtask
  endclass

  // first picks of every input: never-observed chains by index, then the oldest observation
  class gd_agree_pick_order extends gd_sched_test;
    function new(gd_env env);
      super.new(env, "agree_pick_order");
    endfunction

    task run();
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
      observing(1);

      for (int input_index = 0; input_index < Obs; input_index++) begin
        int served[$];
        int seen  [$];
        for (int c = 0; c < Chains; c++) if (input_of(c) == input_index) served.push_back(c);
        target_input = input_index;
        wait_input_picks(0, 2 * served.size(), 400000);
        foreach (picks[k]) if (picks[k].input_index == input_index) seen.push_back(picks[k].chain);
        for (int k = 0; k < 2 * served.size() && k < seen.size(); k++)
        if (seen[k] != served[k%served.size()])
          report_error($sformatf(
                       "input %0d: pick %0d of chain %0d, expected chain %0d (picks %p)",
                       input_index,
                       k,
                       seen[k],
                       served[k%served.size()],
                       seen
                       ));
        $display("input %0d picks %p", input_index, seen);
      end
      finish_up();
    endtask
  endclass

  // a capture of the target with a strobe inside it: a plain boundary, a commit boundary and
  // a swap of the chain's banks
  class gd_agree_capture_aborts extends gd_sched_test;
    bit [31:0] error_before;
    int completed_before;

    function new(gd_env env);
      super.new(env, "agree_capture_aborts");
    endfunction

    task counts(output int completed, output int aborts);
      bit [31:0] value;
      read(chain_reg(target, ChObs), value);
      completed = int'(value[15:0]);
      aborts = int'(value[31:16]);
    endtask

    // The scheduler is stopped until the buffer is certainly free, so that the capture of the
    // next pick starts once settle has elapsed and the strobe falls 1,000 cycles into it.
    task strobed_capture(bit with_commit, bit with_image, bit expect_abort, string where);
      int index, completed, aborts, completed_after, aborts_after;
      longint start;
      stop_and_settle();
      env.wait_cycles(4000);
      read(chain_reg(target, ChErr), error_before);
      if (with_image) begin
        image(target);
        wait_ready(target);
      end
      counts(completed, aborts);
      completed_before = completed;
      observing(1);
      next_input_pick(picks.size(), index);
      if (index < 0) return;
      if (picks[index].chain != target)
        report_error($sformatf(
                     "%s: chain %0d picked, expected %0d", where, picks[index].chain, target));
      if (with_commit) commit();
      strobe_at(picks[index].rise + settle + 1000);
      start = vif.cycle;
      do begin
        env.wait_cycles(200);
        counts(completed_after, aborts_after);
      end while (completed_after == completed && aborts_after == aborts &&
                 vif.cycle - start < 100000);
      if (expect_abort && (aborts_after != aborts + 1 || completed_after != completed))
        report_error($sformatf(
                     "%s: CH_OBS went from %0d completed and %0d aborts to %0d and %0d, expected one abort",
                     where,
                     completed,
                     aborts,
                     completed_after,
                     aborts_after
                     ));
      if (!expect_abort && (aborts_after != aborts || completed_after != completed + 1))
        report_error($sformatf(
                     "%s: CH_OBS went from %0d completed and %0d aborts to %0d and %0d, expected one completed",
                     where,
                     completed,
                     aborts,
                     completed_after,
                     aborts_after
                     ));
      if (with_commit) wait_pending_clear();
      $display("%s: CH_OBS %0d completed, %0d aborts", where, completed_after, aborts_after);
    endtask

    task run();
      bit [31:0] status, observations, error_metric;
      longint start;
      set_budget(3000000);
      bring_up();
      start_monitors();
      fork
        watch_picks();
      join_none
      observed_traffic();
      settle = 64;
      capture_delay = 4;
      target = $urandom_range(0, Chains - 1);
      target_input = input_of(target);
      $display("chain %0d on input %0d", target, target_input);
      for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl),
              c == target ? CtrlEnable | CtrlDpdEn | CtrlAdaptEn : CtrlEnable | CtrlDpdEn);
      commit_held();
      init_chains();
      single_strobe(10);
      env.wait_cycles(250);
      check_status_all("identity swapped in");
      strobed_capture(0, 0, 0, "plain boundary");
      strobed_capture(1, 0, 1, "commit boundary");
      strobed_capture(0, 1, 1, "swap");
      read(chain_reg(target, ChStatus), status);
      if (status[31:24] != 8'd2)
        report_error($sformatf("chain %0d: CH_STATUS 0x%08h, expected two swaps", target, status));

      // the verdict on the capture after the swap, and a failed one's rollback
      observing(0);
      start = vif.cycle;
      do begin
        env.wait_cycles(300);
        read(chain_reg(target, ChStatus), status);
      end while (status[4] && !status[5] && vif.cycle - start < 300000);
      stop_and_settle(Chains'(1) << target);
      read(chain_reg(target, ChObs), observations);
      read(chain_reg(target, ChErr), error_metric);
      $display("chain %0d: CH_STATUS 0x%08h, CH_ERR 0x%08h before the swap and 0x%08h after it",
               target, status, error_before, error_metric);
      if (observations[15:0] == completed_before + 1) begin
        bit failed = gd_model_verdict_fails(
            int'(error_before[15:0]), int'(error_metric[31:16])
        ) != 0;
        if (failed && (!status[5] || status[22:20] != 3'd6 || error_metric[15:0] != error_before[15:0]))
          report_error($sformatf(
                       "chain %0d: verdict code 0x%04h fails against stored 0x%04h at the reset GUARD_MARGIN, CH_STATUS 0x%08h and stored code 0x%04h",
                       target,
                       error_metric[31:16],
                       error_before[15:0],
                       status,
                       error_metric[15:0]
                       ));
        if (!failed && (status[5] || error_metric[15:0] != error_metric[31:16]))
          report_error($sformatf(
                       "chain %0d: verdict code 0x%04h passes against stored 0x%04h at the reset GUARD_MARGIN, CH_STATUS 0x%08h and stored code 0x%04h",
                       target,
                       error_metric[31:16],
                       error_before[15:0],
                       status,
                       error_metric[15:0]
                       ));
      end else begin
        $display("chain %0d: no observation completed after the swap", target);
      end
      if (status[5]) begin
        single_strobe(10);
        env.wait_cycles(250);
      end
      stop_and_settle();
      finish_checks();
    endtask
  endclass

  // overrange aborts with one abort on the downlink gate among them: the gate abort restarts
  // the overrange count and each third abort in a row is a renewal
  class gd_agree_overrange_restart extends gd_sched_test;
    localparam int OverrangeLimit = 4;
    localparam int GatePick = 2;
    localparam int FaultAbort = GatePick + 1 + OverrangeLimit;

    function new(gd_env env);
      super.new(env, "agree_overrange_restart");
    endfunction

    // the gate falls 50 cycles into the capture of the pick given, ahead of the first
    // observation sample
    task gate_drop(int pick_number);
      int index = 0, seen = 0;
      forever begin
        next_input_pick(index, index, 400000);
        if (index < 0) return;
        if (seen++ == pick_number) break;
        index++;
      end
      while (vif.cycle + 1 < picks[index].rise + settle + 50) @(negedge vif.clk);
      env.radio.dl_mode = 2;
      env.wait_cycles(20);
      env.radio.dl_mode = 0;
    endtask

    task run();
      bit [31:0] status, observations;
      longint start;
      set_budget(3000000);
      bring_up();
      start_monitors();
      fork
        watch_picks();
      join_none
      observed_traffic();
      settle = 64;
      capture_delay = 200;
      target = $urandom_range(0, Chains - 1);
      target_input = input_of(target);
      $display("chain %0d on input %0d", target, target_input);
      for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl),
              c == target ? CtrlEnable | CtrlDpdEn | CtrlAdaptEn : CtrlEnable | CtrlDpdEn);
      commit_held();
      init_chains();
      single_strobe(10);
      env.wait_cycles(250);
      check_status_all("identity swapped in");

      receiver.full_scale[target] = 1;
      fork
        gate_drop(GatePick);
      join_none
      observing(1, 16, OverrangeLimit);
      start = vif.cycle;
      do begin
        env.wait_cycles(300);
        read(chain_reg(target, ChStatus), status);
      end while (!status[2] && vif.cycle - start < 400000);
      read(chain_reg(target, ChObs), observations);
      $display("cycle %0d: CH_STATUS 0x%08h, CH_OBS 0x%08h, %0d picks", vif.cycle, status,
               observations, picks.size());
      if (!status[2] || !status[23])
        report_error($sformatf(
                     "chain %0d: CH_STATUS 0x%08h, expected FAULTED and RENEWED", target, status));
      if (observations[31:16] != FaultAbort || observations[15:0] != 0)
        report_error($sformatf(
                     "chain %0d: CH_OBS 0x%08h at the fault, expected %0d aborts and no observation",
                     target,
                     observations,
                     FaultAbort
                     ));
      receiver.full_scale[target] = 0;
      command(target, CmdClearFault);
      env.wait_cycles(20);
      read(chain_reg(target, ChStatus), status);
      if (status[2] || status[23])
        report_error($sformatf("chain %0d: CH_STATUS 0x%08h after CLEAR_FAULT", target, status));
      finish_up();
    endtask
  endclass

  // E of one observation against E worked out from the exported capture at the integer lag
  // of the largest correlation
  class gd_agree_error_metric extends gd_safety_test;
    localparam int ExportBeats = 5153;
    localparam int Window = 3840;
    localparam int WindowStart = 128;
    localparam real Tolerance = 1.0 / 256.0;
    int target;
    bit [31:0] driven[longint];

    function new(gd_env env);
      super.new(env, "agree_error_metric");
    endfunction

    function int word_i(bit [127:0] beat, int k);
      return sample_i(beat[32*k+:32]);
    endfunction

    function int word_q(bit [127:0] beat, int k);
      return sample_q(beat[32*k+:32]);
    endfunction

    // the observation input of the target's switch, every cycle it is enabled
    task record_observation();
      forever begin
        @(negedge vif.clk);
        if (vif.m_obs_en_s[input_of(target)] === 1'b1)
          driven[vif.cycle] = vif.s_obs_data_s[32*input_of(target)+:32];
      end
    endtask

    // the exported observation samples against consecutive samples of the input
    function void check_observation(const ref int oi[4096], const ref int oq[4096]);
      longint first = -1;
      int mismatches = 0, dropped = 0, first_mismatch = -1;
      foreach (driven[t]) begin
        bit match = 1;
        for (int n = 0; n < 16 && match; n++)
        match = driven.exists(t + n) && sample_i(driven[t+n]) == oi[n] &&
            sample_q(driven[t+n]) == oq[n];
        if (match) begin
          first = t;
          break;
        end
      end
      if (first < 0) begin
        report_error("exported observation samples 0 to 15 found nowhere on the input");
        return;
      end
      for (int n = 0; n < 4096; n++) begin
        bit [31:0] word = driven.exists(first + n) ? driven[first+n] : 32'hffff_ffff;
        if (sample_i(word) != oi[n] || sample_q(word) != oq[n]) begin
          mismatches++;
          if (first_mismatch < 0) first_mismatch = n;
          if (oi[n] == 0 && oq[n] == 0 && word != 0) dropped++;
        end
      end
      $display(
          "observation samples from cycle %0d: %0d of 4096 differ from the input, %0d of them zero",
          first, mismatches, dropped);
      if (mismatches != 0)
        report_error($sformatf(
                     "exported observation: %0d of 4096 samples differ from the input from cycle %0d on, the first at sample %0d, %0d exported as zero",
                     mismatches,
                     first,
                     first_mismatch,
                     dropped
                     ));
    endfunction

    task export_capture(bit [31:0] addr);
      bit [31:0] previous, status;
      longint start;
      for (int k = 0; k < ExportBeats; k++) env.axi.mem.delete(longint'(addr >> 4) + k);
      read(RegDmaStatus, previous);
      write(RegDmaAddr, addr);
      write(RegDmaLen, 16 * ExportBeats);
      write_expect(RegDmaCmd, {23'd0, 1'(input_of(target)), 6'd0, 2'd2}, 0, "capture export");
      start = vif.cycle;
      do begin
        env.wait_cycles(200);
        read(RegDmaStatus, status);
      end while ((status[31:24] == previous[31:24] || status[8]) && vif.cycle - start < 100000);
      if (status[31:24] != previous[31:24] + 8'd1 || status[16])
        report_error($sformatf("capture export: DMA_STATUS 0x%08h", status));
    endtask

    task run();
      bit [31:0] addr = 32'h0070_0000;
      bit [31:0] observations, error_metric;
      bit [127:0] trailer;
      longint start, base;
      int xi[4096], xq[4096], yi[4096], yq[4096], oi[4096], oq[4096];
      int lag, expected_code;
      real best, expected, seen;
      set_budget(2000000);
      observed_bring_up(0);
      target = $urandom_range(0, Chains - 1);
      $display("chain %0d on input %0d", target, input_of(target));
      for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl),
              c == target ? CtrlEnable | CtrlDpdEn | CtrlAdaptEn : CtrlEnable | CtrlDpdEn);
      commit_held();
      init_chains();
      single_strobe(10);
      env.wait_cycles(250);
      check_status_all("identity swapped in");

      // one completed observation
      fork
        record_observation();
      join_none
      observing(1);
      start = vif.cycle;
      do begin
        env.wait_cycles(500);
        read(chain_reg(target, ChObs), observations);
      end while (observations[15:0] == 0 && vif.cycle - start < 200000);
      stop_and_settle();
      read(chain_reg(target, ChObs), observations);
      read(chain_reg(target, ChErr), error_metric);
      if (observations != 32'd1) begin
        report_error(
            $sformatf(
            "chain %0d: CH_OBS 0x%08h, expected one completed observation", target, observations));
        return;
      end

      // the capture as the buffer holds it
      export_capture(addr);
      base = longint'(addr >> 4);
      trailer = env.axi.mem.exists(base + ExportBeats - 1) ? env.axi.mem[base+ExportBeats-1] : '1;
      if (trailer[5:0] != 6'(target) || !trailer[24])
        report_error($sformatf(
                     "trailer 0x%032h, expected a complete capture of chain %0d", trailer, target));
      for (int n = 0; n < 4096; n++) begin
        bit [127:0] beat = env.axi.mem.exists(base + n) ? env.axi.mem[base+n] : '0;
        bit [127:0] samples = env.axi.mem.exists(
            base + 4096 + n / 4
        ) ? env.axi.mem[base+4096+n/4] : '0;
        xi[n] = word_i(beat, 0);
        xq[n] = word_q(beat, 0);
        yi[n] = word_i(beat, 1);
        yq[n] = word_q(beat, 1);
        oi[n] = word_i(samples, n % 4);
        oq[n] = word_q(samples, n % 4);
      end

      check_observation(oi, oq);

      // lag of the largest |R|^2 of the observation against the actuator output
      best = -1.0;
      lag  = 0;
      for (int shift = -64; shift < 64; shift++) begin
        longint re = 0, im = 0;
        real power;
        for (int n = WindowStart; n < WindowStart + Window; n++) begin
          re += longint'(oi[n+shift]) * yi[n] + longint'(oq[n+shift]) * yq[n];
          im += longint'(oq[n+shift]) * yi[n] - longint'(oi[n+shift]) * yq[n];
        end
        power = real'(re) * real'(re) + real'(im) * real'(im);
        if (power > best) begin
          best = power;
          lag  = shift;
        end
      end

      // E at that lag against the actuator input, coded from the exact sums
      begin
        longint syy = 0, sxx = 0, re = 0, im = 0;
        for (int n = WindowStart; n < WindowStart + Window; n++) begin
          syy += longint'(oi[n+lag]) * oi[n+lag] + longint'(oq[n+lag]) * oq[n+lag];
          sxx += longint'(xi[n]) * xi[n] + longint'(xq[n]) * xq[n];
          re += longint'(oi[n+lag]) * xi[n] + longint'(oq[n+lag]) * xq[n];
          im += longint'(oq[n+lag]) * xi[n] - longint'(oi[n+lag]) * xq[n];
        end
        expected_code = gd_model_error_code(sxx, syy, re, im);
      end
      expected = error_value(16'(expected_code));
      seen = error_value(error_metric[31:16]);
      $display("chain %0d: lag %0d, code 0x%04h (E %g) from the export, CH_ERR 0x%08h (E %g)",
               target, lag, expected_code, expected, error_metric, seen);
      if (expected_code < 0 || seen > expected + Tolerance)
        report_error($sformatf(
                     "chain %0d: CH_ERR 0x%08h reads E %g, the export gives code 0x%04h (E %g) at lag %0d",
                     target,
                     error_metric,
                     seen,
                     expected_code,
                     expected,
                     lag
                     ));
      finish_checks();
    endtask
  endclass

  // the builder's queue of four inits: refusal when full, build order, a chain queued twice
  class gd_agree_init_queue extends gd_test;
    localparam int QueueDepth = 4;
    gd_coef_set set = new;
    int image_count;
    bit [7:0] bank_gen[Chains];
    int swaps[Chains];
    bit active_valid[Chains];
    bit replaced[Chains];
    bit [Chains-1:0] ready_chains;

    function new(gd_env env);
      super.new(env, "agree_init_queue");
    endfunction

    task status_of(int chain, output bit [31:0] status);
      read(chain_reg(chain, ChStatus), status);
    endtask

    task init(int chain, bit refused, string where);
      write_expect(chain_reg(chain, ChCmd), CmdInit, refused, $sformatf(
                   "%s, CH_CMD.INIT of chain %0d", where, chain));
    endtask

    // The command is written without waiting for the transfer, and the call returns once the
    // builder is seen writing the chain's shadow.
    task start_image(int chain, string where);
      bit [31:0] addr = 32'h0030_0000 + 32'(image_count) * 32'h400;
      bit [31:0] status;
      longint start;
      image_count++;
      if (!set.randomize() with {saturating == 0;})
        report_error("randomize of a coefficient set failed");
      env.axi.write_image(addr, set.coef_i, set.coef_q);
      write(RegDmaAddr, addr);
      write(RegDmaLen, 320);
      write_expect(RegDmaCmd, {18'd0, 6'(chain), 6'd0, 2'd1}, 0, {where, ", image load"});
      model_image(chain, set);
      start = vif.cycle;
      do status_of(chain, status); while (status[7:6] == 2'd0 && vif.cycle - start < 50000);
      if (status[7:6] != 2'd1)
        report_error($sformatf(
                     "%s: chain %0d image not seen building, CH_STATUS 0x%08h", where, chain, status
                     ));
      else $display("cycle %0d: chain %0d image building", vif.cycle, chain);
    endtask

    task expect_building(int chain, string where);
      bit [31:0] status;
      status_of(chain, status);
      if (status[7:6] != 2'd1)
        report_error($sformatf(
                     "%s: chain %0d CH_STATUS 0x%08h, expected its shadow still building",
                     where,
                     chain,
                     status
                     ));
    endtask

    // Polled until every chain of the list reads ready. A chain queued twice is ready only for
    // a few cycles between its two builds, so the order is taken from each chain's last entry
    // into ready.
    task watch_builds(int order[$], string where);
      bit [1:0] last[Chains];
      longint entered[Chains];
      int expected[$];
      int seen[$];
      bit all_ready;
      longint start = vif.cycle;
      foreach (last[c]) begin
        last[c] = 2'd3;
        entered[c] = -1;
      end
      foreach (order[k]) begin
        bit later = 0;
        for (int j = k + 1; j < order.size(); j++) if (order[j] == order[k]) later = 1;
        if (!later) expected.push_back(order[k]);
      end
      do begin
        all_ready = 1;
        foreach (expected[k]) begin
          bit [31:0] status;
          int c = expected[k];
          status_of(c, status);
          if (status[7:6] == 2'd2 && last[c] != 2'd2) begin
            entered[c] = vif.cycle;
            $display("cycle %0d: chain %0d ready, CH_STATUS 0x%08h", vif.cycle, c, status);
          end
          if (status[7:6] != 2'd2) all_ready = 0;
          last[c] = status[7:6];
        end
      end while (!all_ready && vif.cycle - start < 200000);
      if (!all_ready) report_error($sformatf("%s: builds not all ready", where));
      seen = expected;
      seen.sort() with (entered[item]);
      if (seen != expected)
        report_error($sformatf(
                     "%s: builds last ready in the order %p, expected %p", where, seen, expected));
      foreach (expected[k]) ready_chains[expected[k]] = 1'b1;
    endtask

    // model told of every build once its final result is ready in the design
    task hand_to_model();
      for (int c = 0; c < Chains; c++) if (ready_chains[c]) wait_ready(c);
    endtask

    task expect_ready(string where);
      for (int c = 0; c < Chains; c++) begin
        bit [31:0] status;
        bit ready = ready_chains[c];
        status_of(c, status);
        if (status[7:6] != (ready ? 2'd2 : 2'd0) || status[9] != ready)
          report_error($sformatf(
                       "%s: chain %0d CH_STATUS 0x%08h, expected SHADOW %0d and SHADOW_VALID %b",
                       where,
                       c,
                       status,
                       ready ? 2 : 0,
                       ready
                       ));
        if (replaced[c] && status[22:20] != ResultSuperseded)
          report_error(
              $sformatf(
              "%s: chain %0d CH_STATUS 0x%08h, expected RESULT superseded", where, c, status));
        if (!replaced[c] && status[22:20] == ResultSuperseded)
          report_error($sformatf(
                       "%s: chain %0d CH_STATUS 0x%08h, RESULT superseded with no build replaced",
                       where,
                       c,
                       status
                       ));
      end
    endtask

    task boundary(string where);
      single_strobe(10);
      env.wait_cycles(250);
      for (int c = 0; c < Chains; c++)
        if (ready_chains[c]) begin
          swaps[c]++;
          bank_gen[c]++;
          active_valid[c] = 1;
        end
      ready_chains = '0;
      replaced = '{default: 0};
      check_status_all(where);
      for (int c = 0; c < Chains; c++) begin
        bit [31:0] status, updates;
        status_of(c, status);
        read(chain_reg(c, ChUpdates), updates);
        if (status[0] != active_valid[c] || status[8] != active_valid[c] || status[7:6] != 2'd0 ||
            status[9] || status[31:24] != bank_gen[c])
          report_error($sformatf(
                       "%s: chain %0d CH_STATUS 0x%08h, expected DPD_LIVE and ACTIVE_VALID %b, an empty shadow and BANK_GEN %0d",
                       where,
                       c,
                       status,
                       active_valid[c],
                       bank_gen[c]
                       ));
        if (updates != 32'(swaps[c]))
          report_error($sformatf(
                       "%s: chain %0d CH_UPDATES 0x%08h, expected %0d swaps and no rollback",
                       where,
                       c,
                       updates,
                       swaps[c]
                       ));
      end
    endtask

    task run();
      bit [31:0] status;
      int order[$];
      int twice;
      set_budget(1500000);
      if (Chains < 8) begin
        report_error($sformatf("%0d chains, the test needs 8", Chains));
        return;
      end
      bring_up();
      observed_traffic();
      for (int c = 0; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn);
      commit_held();
      for (int c = 0; c < Chains; c++) begin
        status_of(c, status);
        if (status[31:24] != 0 || status[8] || status[0])
          report_error($sformatf("chain %0d: CH_STATUS 0x%08h before any build", c, status));
      end

      // four inits wait behind an image, the fifth is refused
      start_image(0, "queue full");
      for (int c = 1; c <= QueueDepth; c++) init(c, 0, "queue filling");
      init(5, 1, "four inits waiting");
      expect_building(0, "after the fifth INIT");
      status_of(5, status);
      if (status[7:6] != 2'd0 || status[9])
        report_error($sformatf("chain 5: CH_STATUS 0x%08h after its refused INIT", status));
      status_of(QueueDepth, status);
      $display("cycle %0d: chain %0d waiting, CH_STATUS 0x%08h", vif.cycle, QueueDepth, status);

      // one place again once the builder starts the first init
      begin
        longint start = vif.cycle;
        do status_of(1, status); while (status[7:6] != 2'd1 && vif.cycle - start < 50000);
        $display("cycle %0d: chain 1 building, CH_STATUS 0x%08h", vif.cycle, status);
      end
      init(6, 0, "first init started");
      init(7, 1, "first init started, queue full again");
      expect_building(1, "after the INIT refused again");
      order = {0, 1, 2, 3, 4, 6};
      watch_builds(order, "queue of inits");
      expect_ready("inits built");
      hand_to_model();
      boundary("inits swapped in");

      // a chain queued twice takes two places; its index is a variable, because the build of
      // four chains also compiles this test and a constant 7 is out of range there
      twice = 7;
      start_image(5, "chain queued twice");
      init(twice, 0, "chain queued twice");
      init(twice, 0, "chain queued twice");
      init(2, 0, "chain queued twice");
      init(3, 0, "chain queued twice");
      init(4, 1, "chain queued twice, four inits waiting");
      expect_building(5, "after the INIT refused behind the chain queued twice");
      replaced[twice] = 1;
      order = {5, 7, 7, 2, 3};
      watch_builds(order, "chain queued twice");
      expect_ready("second build of the chain queued twice ready");
      hand_to_model();
      boundary("chain queued twice swapped in once");

      // nothing left in the queue
      env.wait_cycles(5000);
      boundary("boundary with no build");
      check_counters_quiet();
    endtask
  endclass

  function automatic gd_test gd_make_agree_test(string name, gd_env env);
    case (name)
      "agree_irq_bank": begin
        gd_agree_irq_bank test = new(env);
        return test;
      end
      "agree_result_replaced": begin
        gd_agree_result_replaced test = new(env);
        return test;
      end
      "agree_overrange_fault": begin
        gd_agree_overrange_fault test = new(env);
        return test;
      end
      "agree_dma_lengths": begin
        gd_agree_dma_lengths test = new(env);
        return test;
      end
      "agree_pick_order": begin
        gd_agree_pick_order test = new(env);
        return test;
      end
      "agree_capture_aborts": begin
        gd_agree_capture_aborts test = new(env);
        return test;
      end
      "agree_overrange_restart": begin
        gd_agree_overrange_restart test = new(env);
        return test;
      end
      "agree_error_metric": begin
        gd_agree_error_metric test = new(env);
        return test;
      end
      "agree_init_queue": begin
        gd_agree_init_queue test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
