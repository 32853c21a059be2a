package gd_reset_leak_tests_pkg;
  import gd_tb_pkg::*;
  import gd_top_tests_pkg::*;
  import gd_stress_tests_pkg::*;
  import gd_temp_tests_pkg::*;

  // resets of 1 to 3 cycles in clipped traffic, some with work left running
  class gd_test_reset_leak extends gd_stress_test;
    localparam int ClipLevel = 9000;
    localparam int Rounds = 6;
    localparam int SlotRead = 90;
    localparam int Keep = 8000;

    localparam int BusyShape = 1;
    localparam int BusyInit = 2;
    localparam int BusyExport = 3;
    localparam int BusyKinds = 4;

    gd_cfr_settings settings = new;
    bit [6:0] handshake[longint];
    bit [Chains-1:0] data_nonzero[longint];
    bit quiet_outputs[longint];
    bit [11:0] temperature[Chains];

    function new(gd_env env);
      super.new(env, "reset_leak");
    endfunction

    // handshake outputs and the flop outputs of every cycle, for the reset windows
    task watch_outputs();
      fork
        forever begin
          longint k;
          bit [Chains-1:0] nonzero;
          @(negedge vif.clk);
          k = vif.cycle;
          handshake[k] = {
            vif.pready_s === 1'b1,
            vif.arvalid_s === 1'b1,
            vif.awvalid_s === 1'b1,
            vif.wvalid_s === 1'b1,
            vif.rready_s === 1'b1,
            vif.bready_s === 1'b1,
            vif.m_tx_valid_s === 1'b1
          };
          for (int c = 0; c < Chains; c++) nonzero[c] = vif.m_tx_data_s[32*c+:32] !== 32'h0;
          data_nonzero[k]  = nonzero;
          quiet_outputs[k] = vif.m_obs_en_s === '0 && vif.irq_s === 1'b0;
          if (handshake.exists(k - Keep)) begin
            handshake.delete(k - Keep);
            data_nonzero.delete(k - Keep);
            quiet_outputs.delete(k - Keep);
          end
        end
      join_none
    endtask

    // a new strobe period after every strobe
    task vary_strobes();
      fork
        forever begin
          wait_strobe();
          env.radio.period = $urandom_range(700, 1500);
        end
      join_none
    endtask

    task cfr_on();
      if (!settings.randomize()) report_error("randomize of CFR settings failed");
      settings.clip = ClipLevel;
      set_cfr(settings);
      for (int c = 0; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable | CtrlCfrEn);
      commit_and_wait();
    endtask

    task traffic();
      env.source.make_ofdm(24, 5800.0);
      env.source.kind   = gd_tx_source::SrcPeaky;
      env.source.bursts = 0;
    endtask

    function longint word_power(bit [31:0] word);
      longint i = sample_i(word);
      longint q = sample_q(word);
      return (i * i + q * q) >>> 16;
    endfunction

    // output power of the samples leaving in cycles first..last, from the output history
    function longint output_power(int chain, longint first, longint last);
      longint sum = 0;
      for (longint k = first; k <= last; k++)
      if (env.dac.history.exists(k)) sum += word_power(env.dac.history[k][32*chain+:32]);
      return sum > 64'hffff_ffff ? 64'hffff_ffff : sum;
    endfunction

    // CH_POWER against the model and against the output, CH_CANCEL1/2 against the model
    task check_slot(string where, longint strobe, longint first, bit cancel_zero);
      while (vif.cycle < strobe + SlotRead) env.wait_cycles(1);
      for (int c = 0; c < Chains; c++) begin
        bit [31:0] power;
        longint from_output = output_power(c, first, strobe);
        int from_model;
        read(chain_reg(c, ChPower), power);
        from_model = gd_model_guard_count(c, SlotPower);
        if (power != 32'(from_model) || longint'(power) != from_output)
          report_error($sformatf(
                       "%s: chain %0d CH_POWER 0x%08h, model 0x%08h, output cycles %0d to %0d give 0x%08h",
                       where,
                       c,
                       power,
                       from_model,
                       first,
                       strobe,
                       from_output
                       ));
        for (int stage = 0; stage < 2; stage++) begin
          bit [31:0] energy;
          int expected;
          read(chain_reg(c, stage == 0 ? ChCancel1 : ChCancel2), energy);
          expected = gd_model_cancel(c, stage);
          if (cancel_zero) expected = 0;
          if (energy != 32'(expected))
            report_error($sformatf(
                         "%s: chain %0d CH_CANCEL%0d 0x%08h, expected 0x%08h",
                         where,
                         c,
                         stage + 1,
                         energy,
                         expected
                         ));
        end
      end
    endtask

    // no handshake output from the reset cycle to cycle R+2, and from cycle 3 no sample, no
    // switch enable and no interrupt
    task check_reset_window(string where, longint first, longint reset_end);
      for (longint k = first; k <= reset_end + ResetDelay; k++) begin
        if (!handshake.exists(k)) continue;
        if (handshake[k] != 0)
          report_error($sformatf(
                       "%s: handshake outputs %b in cycle %0d of the reset window %0d to %0d",
                       where,
                       handshake[k],
                       k,
                       first,
                       reset_end + ResetDelay
                       ));
        if (k >= first + ResetDelay + 1 && (data_nonzero[k] != 0 || !quiet_outputs[k]))
          report_error($sformatf(
                       "%s: cycle %0d: m_tx_data of chains %b, m_obs_en or irq not at reset value",
                       where,
                       k,
                       data_nonzero[k]
                       ));
      end
    endtask

    // work left running at the reset
    task start_busy(int kind, output longint done_cycle);
      done_cycle = vif.cycle;
      case (kind)
        BusyShape: begin
          write(RegCfrShape, 32'h1);
          done_cycle = vif.cycle;
          env.wait_cycles($urandom_range(1, 250));
        end
        BusyInit: begin
          for (int c = 0; c < Chains; c++) command(c, CmdInit);
          env.wait_cycles($urandom_range(0, 60));
        end
        BusyExport: begin
          longint start;
          env.axi.min_latency   = $urandom_range(20, 40);
          env.axi.max_latency   = env.axi.min_latency + $urandom_range(0, 40);
          env.axi.ready_percent = $urandom_range(20, 60);
          dma_command(32'h0071_0000, 16 * Chains, 32'h3, done_cycle);
          start = vif.cycle;
          while ((count_after(
              aw_cycles, done_cycle
          ) == 0 || env.axi.aw_queue.size() + env.axi.b_queue.size() == 0) &&
              vif.cycle - start < 2000)
          env.wait_cycles(1);
          if (env.axi.aw_queue.size() + env.axi.b_queue.size() == 0)
            report_error("no write burst outstanding at the reset");
        end
        default: env.wait_cycles($urandom_range(0, 1500));
      endcase
    endtask

    // Readings are planned a cycle ahead of the reset, so that the one of its first cycle
    // reaches the port whatever order the driver and this task take at the falling edge.
    task reset_pulse(int length, output longint first);
      env.apb.lock.get();
      @(negedge vif.clk);
      first = vif.cycle + 2;
      for (int c = 0; c < Chains; c++) begin
        temperature[c] = 12'($urandom_range(100, 1000));
        env.temp.offer_at(first + (c == 0 ? 0 : length + c - 1), c, temperature[c]);
      end
      @(negedge vif.clk);
      vif.rst_n = 0;
      repeat (length) @(negedge vif.clk);
      vif.rst_n = 1;
      env.apb.last_sync = $realtime;
      env.apb.lock.put();
    endtask

    // an access set up in cycle R, on the register that the work at the reset would change
    task first_access(int kind, longint reset_end, string where);
      gd_apb_item item = new;
      bit [31:0] expected;
      item.write = 0;
      case (kind)
        BusyShape: begin
          item.addr = RegCommitStatus;
          expected  = 0;
        end
        BusyInit: begin
          item.addr = chain_reg($urandom_range(0, Chains - 1), ChStatus);
          expected  = 32'h0002_4000;
        end
        BusyExport: begin
          item.addr = RegDmaStatus;
          expected  = 0;
        end
        default: begin
          item.addr = RegId;
          expected  = 32'h4744_0001;
        end
      endcase
      item.start_cycle = reset_end;
      env.apb.transfer(item);
      if (item.setup_cycle != reset_end || item.slverr || item.rdata != expected ||
          item.done_cycle < reset_end + ResetDelay + 1 ||
          (item.addr < 16'h1000 && item.done_cycle != reset_end + ResetDelay + 1))
        report_error($sformatf(
                     "%s: first access after the reset: %s, expected data 0x%08h",
                     where,
                     item.describe(),
                     expected
                     ));
    endtask

    // readings in the reset cycle, in R and in R+1 are lost, the one in R+2 is taken
    task check_temperatures(string where, longint first, longint reset_end);
      for (int c = 0; c < Chains && c < 4; c++) begin
        bit [31:0] value;
        bit [31:0] expected = c == 3 ? {20'h00800, temperature[c]} : 32'h0080_0800;
        int model_mask;
        int from_model = gd_model_ch_temp(c, model_mask);
        read(chain_reg(c, ChTemp), value);
        if (value != expected || ((value ^ from_model) & model_mask) != 0)
          report_error($sformatf(
                       "%s: chain %0d CH_TEMP 0x%08h after a reading of 0x%03h in cycle %0d, expected 0x%08h, model 0x%08h under 0x%08h",
                       where,
                       c,
                       value,
                       temperature[c],
                       c == 0 ? first : reset_end + c - 1,
                       expected,
                       from_model,
                       model_mask
                       ));
      end
    endtask

    // every taken strobe after the cycle given, the first one returned
    task next_strobe(longint after, output longint strobe, output longint previous);
      previous = env.radio.last_strobe;
      while (env.radio.last_strobe <= after) @(negedge vif.clk);
      strobe = env.radio.last_strobe;
      if (previous > strobe) previous = -1;
    endtask

    task round(int index, int length, int kind);
      longint first, reset_end, busy_done, strobe, previous, start;
      string where;
      int bursts_left;

      start_busy(kind, busy_done);
      reset_pulse(length, first);
      reset_end = first + length;
      generation = 0;
      where =
          $sformatf("round %0d (reset of %0d in cycle %0d, work %0d)", index, length, first, kind);
      $display("%s", where);
      first_access(kind, reset_end, where);

      check_reset_window(where, first, reset_end);
      check_temperatures(where, first, reset_end);
      read_expect(RegFaultLo, 0, '1, {where, ", FAULT_LO"});
      if (count_after(
              ar_cycles, first
          ) + count_after(
              r_cycles, first
          ) + count_after(
              aw_cycles, first
          ) + count_after(
              w_cycles, first
          ) + count_after(
              b_cycles, first
          ) != 0)
        report_error($sformatf("%s: AXI transfer after the reset", where));

      // first slot, which starts with the sample of cycle R+2 and runs with the CFR bypassed
      next_strobe(reset_end + ResetDelay - 1, strobe, previous);
      check_slot({where, ", first slot"}, strobe, reset_end + ResetDelay + Latency, 1);

      // a slot that ran entirely with the CFR committed again
      cfr_on();
      next_strobe(vif.cycle, strobe, previous);
      next_strobe(strobe, strobe, previous);
      check_slot({where, ", slot with the CFR"}, strobe, previous + 1, 0);

      // counters and statuses once the traffic stops
      start = vif.cycle;
      while (env.axi.aw_queue.size() + env.axi.b_queue.size() + env.axi.read_queue.size() != 0 &&
             vif.cycle - start < 5000)
        env.wait_cycles(1);
      check_counters_quiet(where);
      check_status_all(where);
      read_expect(RegCfrShape, 0, '1, {where, ", CFR_SHAPE"});
      read_expect(RegDmaStatus, 0, '1, {where, ", DMA_STATUS"});
      check_bus_drained(where);
      check_latency(where);

      // work of the same kind runs through after the reset
      case (kind)
        // strobes held, because a strobe soon after the build would swap the set in before the
        // ready shadow is seen and handed to the model
        BusyInit: begin
          env.radio.hold();
          for (int c = 0; c < Chains; c++) begin
            command(c, CmdInit);
            wait_ready(c);
          end
          env.radio.start($urandom_range(10, 700));
        end
        BusyExport: begin
          int count;
          bit [31:0] status;
          longint done_cycle;
          env.axi.min_latency   = 1;
          env.axi.max_latency   = 24;
          env.axi.ready_percent = 70;
          dma_count(count);
          dma_command(32'h0072_0000, 16 * Chains, 32'h3, done_cycle);
          dma_wait(count + 1, status);
          if (status[16])
            report_error($sformatf("%s: metrics export after the reset failed", where));
          check_bus_drained(where);
        end
        default: ;
      endcase
      traffic();
      cfr_on();
    endtask

    task run();
      int kind_offset = $urandom_range(0, BusyKinds - 1);
      int lengths[$] = {1, 2, 3, 1, 2, 3};
      lengths.shuffle();
      set_budget(400000);
      env.temp = new(vif);
      env.temp.idle();
      fork
        env.temp.run();
      join_none
      bring_up_strobes($urandom_range(700, 1500), $urandom_range(10, 700));
      start_watch();
      watch_outputs();
      vary_strobes();
      traffic();
      cfr_on();
      for (int r = 0; r < Rounds; r++) round(r, lengths[r], (r + kind_offset) % BusyKinds);
      finish_checks();
    endtask
  endclass

  // one-cycle to three-cycle resets while temperature steps compute and build
  class gd_test_reset_temp_step extends gd_temp_test;
    localparam bit [31:0] Control = CtrlEnable | CtrlDpdEn | CtrlTempEn;

    function new(gd_env env);
      super.new(env, "reset_temp_step");
    endfunction

    task configure(string where);
      int points[$] = '{1, 3};
      set_grid(0, 4, 8);
      for (int c = 0; c < Chains; c++) set_ctrl(c, Control);
      commit_held();
      init_chains();
      swap({where, ", identity swapped in"});
      for (int c = 0; c < Chains; c++) load_points(c, points);
      for (int c = 0; c < Chains; c++) reading(c, grid_point(1) + 5 + 3 * c);
    endtask

    task round(int index, int length);
      string where = $sformatf("round %0d (reset of %0d)", index, length);
      bit [Chains-1:0] started;
      gd_apb_item item = new;
      longint reset_end;

      configure(where);
      env.wait_cycles($urandom_range(0, 400));
      for (int c = 0; c < Chains; c++) begin
        bit [31:0] tstat;
        tstat_of(c, tstat);
        started[c] = tstat[2];
      end
      env.reset(length);
      reset_end = vif.cycle + 1;
      $display("%s: steps started on chains %b at the reset", where, started);

      // a chain register read set up in cycle R
      item.write = 0;
      item.addr = chain_reg($urandom_range(0, Chains - 1), ChTstat);
      item.start_cycle = reset_end;
      env.apb.transfer(item);
      if (item.setup_cycle != reset_end || item.slverr || item.rdata != 0 ||
          item.done_cycle < reset_end + ResetDelay + 1 ||
          item.done_cycle > reset_end + ResetDelay + 9)
        report_error($sformatf("%s: first access after the reset: %s", where, item.describe()));

      // no temperature, no step and no valid point after the reset
      for (int c = 0; c < Chains; c++) begin
        read_expect(chain_reg(c, ChTemp), 32'h0080_0800, '1, {where, ", CH_TEMP"});
        read_expect(chain_reg(c, ChTstat), 0, '1, {where, ", CH_TSTAT"});
        check_status(c, where);
        check_temp(c, where);
      end
      read_expect(RegTempGrid, 32'h0007_0ec0, '1, {where, ", TEMP_GRID"});
      read_expect(RegDmaStatus, 0, '1, {where, ", DMA_STATUS"});
      read_expect(RegIrqStatus, 0, '1, {where, ", IRQ_STATUS"});
      check_bus_drained(where);
      generation = 0;
    endtask

    task run();
      int lengths[$] = {1, 2, 3};
      lengths.shuffle();
      start_temp(0, 4, 8, Control, 2000000);
      start_watch();
      foreach (lengths[r]) round(r, lengths[r]);

      // steps of the same settings run through after the last reset
      configure("after the resets");
      follow_steps('1, "steps after the resets");
      swap("steps after the resets swapped in");
      check_latency("after the resets");
      check_counters_quiet();
    endtask
  endclass

  function automatic gd_test gd_make_reset_leak_test(string name, gd_env env);
    case (name)
      "reset_leak": begin
        gd_test_reset_leak test = new(env);
        return test;
      end
      "reset_temp_step": begin
        gd_test_reset_temp_step test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
