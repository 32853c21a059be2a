package gd_top_tests_pkg;
  import gd_tb_pkg::*;

  class gd_cfr_settings;
    rand bit [15:0] thr1;
    rand bit [15:0] thr2;
    rand bit [15:0] clip;
    rand bit [1:0] win1;
    rand bit [1:0] win2;
    rand int gain1;
    rand int gain2;
    rand int width1;
    rand int width2;
    rand bit [Chains-1:0] cfr_on;
    int pulse1[33];
    int pulse2[33];

    constraint thresholds_c {
      thr1 inside {[16'h1800 : 16'h6000]};
      thr2 inside {[16'h1800 : 16'h7000]};
      clip inside {[16'h2000 : 16'h7fff]};
      win1 inside {[0 : 2]};
      win2 inside {[0 : 2]};
    }
    constraint pulses_c {
      gain1 inside {[200 : 1000]};
      gain2 inside {[200 : 1000]};
      width1 inside {[2 : 12]};
      width2 inside {[2 : 12]};
    }

    static function int pulse_tap(int k, int gain, int width);
      real x = 3.14159265 * real'(k) / real'(width);
      real sinc = k == 0 ? 1.0 : $sin(x) / x;
      real window = 0.5 + 0.5 * $cos(3.14159265 * real'(k) / 33.0);
      int  noise = int'($urandom_range(0, 64)) - 32;
      return gd_tx_source::clip16(int'(32767.0 * real'(gain) / 1000.0 * sinc * window) + noise);
    endfunction

    function void post_randomize();
      for (int k = 0; k < 33; k++) begin
        pulse1[k] = pulse_tap(k, gain1, width1);
        pulse2[k] = pulse_tap(k, gain2, width2);
      end
    endfunction
  endclass

  class gd_coef_set;
    rand int spread;
    rand bit strong_neighbors;
    rand bit saturating;
    int coef_i[40];
    int coef_q[40];

    constraint spread_c {spread inside {[3 : 9]};}

    function int random_coef(int shift);
      int magnitude = int'($urandom_range(0, 32'h0100_0000 >> shift));
      return $urandom_range(0, 1) ? magnitude : -magnitude;
    endfunction

    function void post_randomize();
      for (int k = 0; k < 40; k++) begin
        coef_i[k] = random_coef(spread);
        coef_q[k] = random_coef(spread);
      end
      coef_i[0] = 32'h0100_0000 + random_coef(4);
      if (strong_neighbors)
        for (int k = 34; k < 40; k++) begin
          coef_i[k] = random_coef(1);
          coef_q[k] = random_coef(1);
        end
      if (saturating)
        for (int k = 0; k < 7; k++) begin
          coef_i[k] = random_coef(0) * 2;
          coef_q[k] = random_coef(0) * 2;
        end
    endfunction

    function void identity();
      foreach (coef_i[k]) begin
        coef_i[k] = 0;
        coef_q[k] = 0;
      end
      coef_i[0] = 32'h0100_0000;
    endfunction
  endclass

  class gd_env_offsets;
    rand int offset_a;
    rand int offset_b;
    rand bit [2:0] shift;

    constraint range_c {
      offset_a inside {[-16 : 15]};
      offset_b inside {[-16 : 15]};
      offset_a dist {
        [-16 : -9] :/ 1,
        [-8 : -1] :/ 3,
        0 :/ 1,
        [1 : 8] :/ 3,
        [9 : 15] :/ 1
      };
      offset_b dist {
        [-16 : -9] :/ 1,
        [-8 : -1] :/ 3,
        0 :/ 1,
        [1 : 8] :/ 3,
        [9 : 15] :/ 1
      };
    }

    function bit [31:0] value();
      return {11'd0, 5'(offset_b), 3'd0, 5'(offset_a), 5'd0, shift};
    endfunction
  endclass

  class gd_test;
    gd_env env;
    virtual gd_tb_if vif;
    string name;
    bit [15:0] generation;
    bit following;
    semaphore follow_lock = new(1);

    function new(gd_env env, string name);
      this.env  = env;
      this.vif  = env.vif;
      this.name = name;
    endfunction

    virtual task run();
    endtask

    // register access
    task write(bit [15:0] addr, bit [31:0] data, input bit [3:0] strb = 4'hf);
      bit slverr;
      env.write(addr, data, slverr, strb);
    endtask

    task write_expect(bit [15:0] addr, bit [31:0] data, bit refused, string what,
                      input bit [3:0] strb = 4'hf);
      bit slverr;
      env.write(addr, data, slverr, strb);
      if (slverr !== refused)
        report_error($sformatf(
                     "%s: write 0x%04h data 0x%08h strb %b: PSLVERR %b, expected %b",
                     what,
                     addr,
                     data,
                     strb,
                     slverr,
                     refused
                     ));
    endtask

    task read(bit [15:0] addr, output bit [31:0] data);
      bit slverr;
      env.read(addr, data, slverr);
    endtask

    // one transfer set up in the cycle given, or at once for a negative cycle
    task transfer_at(bit write, bit [15:0] addr, bit [31:0] data, longint setup,
                     output gd_apb_item item);
      item = new;
      item.write = write;
      item.addr = addr;
      item.data = data;
      item.strb = 4'hf;
      item.start_cycle = setup;
      env.apb.transfer(item);
    endtask

    task read_expect(bit [15:0] addr, bit [31:0] expected, bit [31:0] mask, string what);
      bit [31:0] data;
      bit slverr;
      env.read(addr, data, slverr);
      if (slverr || ((data ^ expected) & mask) != 0)
        report_error($sformatf(
                     "%s: read 0x%04h: 0x%08h PSLVERR %b, expected 0x%08h under 0x%08h",
                     what,
                     addr,
                     data,
                     slverr,
                     expected,
                     mask
                     ));
    endtask

    task bring_up(int reset_cycles = 4);
      env.reset(reset_cycles);
      env.wait_cycles(4);
    endtask

    // bring-up with the radio strobing at the period given, the first strobe after first_delay
    task bring_up_strobes(int period, int first_delay, int reset_cycles = 4);
      env.radio.period = period;
      bring_up(reset_cycles);
      env.radio.start(first_delay);
    endtask

    // commits and strobes
    task commit();
      generation++;
      write_expect(RegCommit, {16'd0, generation}, 0, "commit");
    endtask

    task wait_pending_clear(int limit = 1000000);
      bit [31:0] status;
      longint start = vif.cycle;
      do begin
        read(RegCommitStatus, status);
        if (vif.cycle - start > limit) begin
          report_error("commit still pending at the end of the wait");
          return;
        end
      end while (status[16]);
    endtask

    task commit_and_wait();
      commit();
      wait_pending_clear();
    endtask

    // one strobe after the delay given, with the radio held afterwards
    task single_strobe(int delay = 4);
      longint previous = env.radio.last_strobe;
      env.radio.start(delay);
      while (env.radio.last_strobe == previous) @(negedge vif.clk);
      env.radio.hold();
    endtask

    task wait_strobe();
      longint previous = env.radio.last_strobe;
      while (env.radio.last_strobe == previous) @(negedge vif.clk);
    endtask

    // commit with the radio held: write, strobe, wait for pending to clear
    task commit_held();
      commit();
      single_strobe(4);
      wait_pending_clear();
    endtask

    // banks
    task command(int chain, bit [31:0] cmd);
      bit slverr;
      int tries = 0;
      do begin
        env.write(chain_reg(chain, ChCmd), cmd, slverr);
        if (slverr) env.wait_cycles(200);
        tries++;
      end while (slverr && tries < 50);
      if (slverr) report_error($sformatf("chain %0d: CH_CMD 0x%0h refused every time", chain, cmd));
    endtask

    task wait_ready(int chain, int limit = 400000);
      bit [31:0] status;
      longint start = vif.cycle;
      do begin
        read(chain_reg(chain, ChStatus), status);
        if (vif.cycle - start > limit) begin
          report_error(
              $sformatf(
              "chain %0d: shadow not ready after %0d cycles, CH_STATUS 0x%08h", chain, limit, status
              ));
          return;
        end
      end while (status[7:6] != 2'd2);
      if (gd_model_build_ready(chain) != 0)
        report_error($sformatf("chain %0d: shadow ready without a build request", chain));
    endtask

    task load_image_dma(int chain, gd_coef_set set, bit [31:0] addr);
      bit [31:0] status, previous;
      longint start;
      env.axi.write_image(addr, set.coef_i, set.coef_q);
      read(RegDmaStatus, previous);
      write(RegDmaAddr, addr);
      write(RegDmaLen, 320);
      write_expect(RegDmaCmd, {18'd0, 6'(chain), 6'd0, 2'd1}, 0, "image load");
      start = vif.cycle;
      do begin
        read(RegDmaStatus, status);
        if (vif.cycle - start > 100000) begin
          report_error($sformatf("chain %0d: image load not done, DMA_STATUS 0x%08h", chain, status
                       ));
          return;
        end
      end while (status[31:24] == previous[31:24] || status[8]);
    endtask

    task model_image(int chain, gd_coef_set set);
      for (int k = 0; k < 40; k++) gd_model_coef(k, set.coef_i[k], set.coef_q[k]);
      void'(gd_model_image(chain));
    endtask

    task check_status(int chain, string where);
      bit [31:0] status;
      int mask;
      int expected;
      read(chain_reg(chain, ChStatus), status);
      expected = gd_model_ch_status(chain, mask);
      if (((status ^ expected) & mask) != 0)
        report_error($sformatf(
                     "%s: chain %0d CH_STATUS 0x%08h, expected 0x%08h under 0x%08h (bits 0x%08h differ)",
                     where,
                     chain,
                     status,
                     expected,
                     mask,
                     (status ^ expected) & mask
                     ));
    endtask

    task check_counter(int chain, string where, bit [15:0] offset, int counter, string register,
                       bit hex = 0);
      bit [31:0] value;
      int expected;
      string shown;
      read(chain_reg(chain, offset), value);
      expected = gd_model_counter(chain, counter);
      if (hex) shown = $sformatf("0x%08h, expected 0x%08h", value, expected);
      else shown = $sformatf("%0d, expected %0d", value, expected);
      if (value != expected)
        report_error($sformatf("%s: chain %0d %s %s", where, chain, register, shown));
    endtask

    task check_counters(int chain, string where);
      check_counter(chain, where, ChClip, CountClip, "CH_CLIP");
      check_counter(chain, where, ChSat, CountSat, "CH_SAT");
      check_counter(chain, where, ChOvf, CountOverflow, "CH_OVF");
      check_counter(chain, where, ChUpdates, CountUpdates, "CH_UPDATES", 1);
    endtask

    // traffic stopped, then the counters of every chain against the model
    task check_counters_quiet(string where = "end");
      quiet();
      for (int c = 0; c < Chains; c++) check_counters(c, where);
    endtask

    task check_status_all(string where);
      for (int c = 0; c < Chains; c++) check_status(c, where);
    endtask

    // CH_CMD.INIT on every chain, then every shadow ready
    task init_chains();
      for (int c = 0; c < Chains; c++) command(c, CmdInit);
      for (int c = 0; c < Chains; c++) wait_ready(c);
    endtask

    // one coefficient set through the DMA, into the model as well, up to a ready shadow
    task install_image(int chain, gd_coef_set set, bit [31:0] addr);
      load_image_dma(chain, set, addr);
      model_image(chain, set);
      wait_ready(chain);
    endtask

    // random CFR settings, each chain's CFR enable from the settings
    task apply_cfr(gd_cfr_settings settings);
      if (!settings.randomize()) report_error("randomize of CFR settings failed");
      set_cfr(settings);
      for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl), settings.cfr_on[c] ? CtrlEnable | CtrlCfrEn : CtrlEnable);
    endtask

    // OFDM traffic with the observation path on the design's own output
    task observed_traffic();
      env.obs.mode = 1;
      env.source.make_ofdm(24, 5000.0);
      env.source.kind = gd_tx_source::SrcOfdm;
    endtask

    // silence, then one marker per chain, far enough apart that a neighbor's marker
    // reaches the chain's output before the chain's own window opens
    task check_latency(string where, bit [Chains-1:0] live = '1);
      localparam int Spacing = 150;
      gd_tx_source::kind_e kind = env.source.kind;
      bit bursts = env.source.bursts;
      longint base;
      env.source.kind   = gd_tx_source::SrcZero;
      env.source.bursts = 0;
      env.wait_cycles(250);
      base = vif.cycle + 8;
      for (int c = 0; c < Chains; c++)
        env.source.inject(base + Spacing * c, c, pack_iq(900 + c, -700));
      env.wait_cycles(Spacing * Chains + Latency + 40);
      for (int c = 0; c < Chains; c++) begin
        longint sent = base + Spacing * c;
        longint seen = -1;
        if (!live[c]) continue;
        for (longint k = sent; k < sent + Spacing; k++)
        if (env.dac.history.exists(k) && env.dac.history[k][32*c+:32] != 0) begin
          seen = k;
          break;
        end
        if (seen - sent != Latency)
          report_error($sformatf(
                       "%s: chain %0d latency %0d, expected %0d",
                       where,
                       c,
                       seen < 0 ? -1 : seen - sent,
                       Latency
                       ));
      end
      env.source.kind   = kind;
      env.source.bursts = bursts;
    endtask

    task quiet(int cycles = 300);
      env.source.kind   = gd_tx_source::SrcZero;
      env.source.bursts = 0;
      env.wait_cycles(cycles);
    endtask

    task set_cfr(gd_cfr_settings settings);
      write(RegCfrThr1, settings.thr1);
      write(RegCfrThr2, settings.thr2);
      write(RegCfrWin, {28'd0, settings.win2, settings.win1});
      write(RegClipLevel, settings.clip);
      for (int k = 0; k < 33; k++) begin
        write(RegPulse1 + 16'(4 * k), settings.pulse1[k]);
        write(RegPulse2 + 16'(4 * k), settings.pulse2[k]);
      end
    endtask

    // one observation of every chain of the mask, with the update withheld for low drive
    task judge_chains(bit [Chains-1:0] chains, int limit = 300000);
      bit [31:0] status;
      bit [Chains-1:0] judged;
      longint start;
      gd_model_obs_running(1);
      write(RegSolveMinDrive, 32'hffff_ffff);
      write(RegObsSettle, 64);
      write(RegObsCdelay, 4);
      write(RegObsCtrl, 32'h0004_1001);
      start  = vif.cycle;
      judged = '0;
      do begin
        env.wait_cycles(500);
        for (int c = 0; c < Chains; c++)
        if (chains[c] && !judged[c]) begin
          read(chain_reg(c, ChStatus), status);
          judged[c] = status[11];
        end
      end while (judged != chains && vif.cycle - start < limit);
      write(RegObsCtrl, 32'h0004_1000);
      if (judged != chains) begin
        bit [31:0] observations, error_metric;
        for (int c = 0; c < Chains; c++)
        if (chains[c] && !judged[c]) begin
          read(chain_reg(c, ChStatus), status);
          read(chain_reg(c, ChObs), observations);
          read(chain_reg(c, ChErr), error_metric);
          report_error($sformatf(
                       "chain %0d: no judged observation in %0d cycles, CH_STATUS 0x%08h, CH_OBS 0x%08h, CH_ERR 0x%08h",
                       c,
                       vif.cycle - start,
                       status,
                       observations,
                       error_metric
                       ));
        end
      end
      for (int c = 0; c < Chains; c++) begin
        if (!chains[c]) continue;
        start = vif.cycle;
        do begin
          env.wait_cycles(200);
          read(chain_reg(c, ChStatus), status);
        end while (status[4] && vif.cycle - start < 300000);
        if (status[4])
          report_error($sformatf("chain %0d still in flight after the scheduler was stopped", c));
        if (status[11]) gd_model_set_judged(c);
      end
      gd_model_obs_running(0);
    endtask

    task guard_limits(bit [31:0] power = 32'hffff_ffff, bit [31:0] clip = 32'hffff,
                      bit [31:0] saturation = 32'hffff);
      write(RegGuardPwrLimit, power);
      write(RegGuardClipLimit, clip);
      write(RegGuardSatLimit, saturation);
    endtask

    // CLEAR_FAULT on every chain the model has muted, and the fault interrupt cleared
    task clear_mutes();
      for (int c = 0; c < Chains; c++) if (gd_model_muted(c)) command(c, CmdClearFault);
      write(RegIrqStatus, 32'h1);
    endtask

    // A swap or rollback of the loop seen in CH_UPDATES is handed to the model, which builds
    // no update of its own. A chain whose shadow the model holds ready swaps in the model at
    // its boundary and is left alone.
    task follow_chain(int chain);
      bit [31:0] updates, modeled_status;
      int modeled, mask, swaps_ahead, rollbacks_ahead;
      read(chain_reg(chain, ChUpdates), updates);
      modeled_status = gd_model_ch_status(chain, mask);
      if (modeled_status[7:6] == 2'd2) return;
      modeled = gd_model_counter(chain, CountUpdates);
      swaps_ahead = int'(updates[15:0]) - (modeled & 32'hffff);
      rollbacks_ahead = int'(updates[31:16]) - ((modeled >> 16) & 32'hffff);
      if (swaps_ahead == 1 && rollbacks_ahead == 0) begin
        if (gd_model_update_ready(chain) < 0)
          report_error($sformatf("chain %0d: update swapped in without a capture seen", chain));
        gd_model_boundary_now(chain);
      end else if (swaps_ahead == 0 && rollbacks_ahead == 1) begin
        $display("cycle %0d: chain %0d rolled back by the loop", vif.cycle, chain);
        if (gd_model_guard_rollback(chain) != 1)
          report_error($sformatf("chain %0d: loop rollback refused by the model", chain));
        gd_model_boundary_now(chain);
      end else if (swaps_ahead != 0 || rollbacks_ahead != 0) begin
        report_error($sformatf(
                     "chain %0d: %0d swaps and %0d rollbacks since the last poll, CH_UPDATES 0x%08h",
                     chain,
                     swaps_ahead,
                     rollbacks_ahead,
                     updates
                     ));
      end
    endtask

    task follow_all();
      follow_lock.get();
      for (int c = 0; c < Chains; c++) follow_chain(c);
      follow_lock.put();
    endtask

    task start_following();
      gd_model_obs_running(1);
      following = 1;
      fork
        while (following) begin
          env.wait_cycles(500);
          if (following) follow_all();
        end
      join_none
    endtask

    task stop_following();
      following = 0;
      follow_all();
    endtask

    function void set_budget(longint cycles);
      longint override;
      if ($value$plusargs("CYCLES=%d", override)) cycles = override;
      vif.budget = cycles;
    endfunction

    task finish();
      env.wait_cycles(Latency + 20);
      env.scoreboard.report();
      if (error_count == 0) begin
        $display("%s: %0d cycles", name, vif.cycle);
        $display("PASS");
        $finish;
      end else begin
        $fatal(1, "%s: %0d errors", name, error_count);
      end
    endtask
  endclass

  // reset values, access types and every refusal of the register file
  class gd_test_reg_access extends gd_test;
    function new(gd_env env);
      super.new(env, "reg_access");
    endfunction

    task read_all();
      bit [31:0] data;
      bit [15:0] global_regs[] = '{
          RegId,
          RegConfig,
          RegCommit,
          RegCommitStatus,
          RegCfrThr1,
          RegCfrThr2,
          RegCfrWin,
          RegClipLevel,
          RegObsCtrl,
          RegObsSettle,
          RegObsCdelay,
          RegSolveCtrl,
          RegSolveMinDrive,
          RegSolveCoefBound,
          RegGuardMargin,
          RegGuardPwrLimit,
          RegGuardSatLimit,
          RegGuardClipLimit,
          RegDmaAddr,
          RegDmaLen,
          RegDmaCmd,
          RegIrqEnable,
          RegTempGrid,
          RegTempHyst
      };
      foreach (global_regs[k]) read(global_regs[k], data);
      for (int k = 0; k < 33; k++) begin
        read(RegPulse1 + 16'(4 * k), data);
        read(RegPulse2 + 16'(4 * k), data);
      end
      for (int c = 0; c < Chains; c++) begin
        read(chain_reg(c, ChCtrl), data);
        read(chain_reg(c, ChEnv), data);
        read(chain_reg(c, ChCmd), data);
      end
    endtask

    task reset_values();
      read_all();
      read_expect(RegId, 32'h4744_0001, '1, "ID");
      read_expect(RegConfig, {22'd0, 2'(Obs), 8'(Chains)}, 32'h3ff, "CONFIG");
      read_expect(RegCommitStatus, 0, '1, "COMMIT_STATUS reset");
      read_expect(RegDmaStatus, 0, '1, "DMA_STATUS reset");
      read_expect(RegIrqStatus, 0, '1, "IRQ_STATUS reset");
      read_expect(RegIrqRaw, 0, '1, "IRQ_RAW reset");
      read_expect(RegFaultLo, 0, '1, "FAULT_LO reset");
      read_expect(RegFaultHi, 0, '1, "FAULT_HI reset");
      read_expect(RegCfrWin, 5, '1, "CFR_WIN reset");
      read_expect(RegObsCtrl, 32'h0004_1000, '1, "OBS_CTRL reset");
      read_expect(RegSolveCtrl, 32'h0218_1001, '1, "SOLVE_CTRL reset");
      read_expect(RegTempGrid, 32'h0007_0ec0, '1, "TEMP_GRID reset");
      read_expect(RegTempHyst, 32'h10, '1, "TEMP_HYST reset");
      for (int c = 0; c < Chains; c++) begin
        check_status(c, "reset");
        read_expect(chain_reg(c, ChCtrl), 1, '1, "CH_CTRL reset");
        read_expect(chain_reg(c, ChEnv), 32'h001f_0100, '1, "CH_ENV reset");
        read_expect(chain_reg(c, ChErr), 0, '1, "CH_ERR reset");
        read_expect(chain_reg(c, ChClip), 0, '1, "CH_CLIP reset");
        read_expect(chain_reg(c, ChSat), 0, '1, "CH_SAT reset");
        read_expect(chain_reg(c, ChOvf), 0, '1, "CH_OVF reset");
        read_expect(chain_reg(c, ChPower), 0, '1, "CH_POWER reset");
        read_expect(chain_reg(c, ChUpdates), 0, '1, "CH_UPDATES reset");
        read_expect(chain_reg(c, ChObs), 0, '1, "CH_OBS reset");
        read_expect(chain_reg(c, ChTemp), 32'h0080_0800, '1, "CH_TEMP reset");
        read_expect(chain_reg(c, ChTstat), 0, '1, "CH_TSTAT reset");
      end
    endtask

    task random_writes();
      bit [15:0] plain[] = '{
          RegObsSettle,
          RegObsCdelay,
          RegSolveCtrl,
          RegSolveMinDrive,
          RegSolveCoefBound,
          RegGuardMargin,
          RegDmaAddr,
          RegDmaLen,
          RegIrqEnable,
          RegCfrThr1,
          RegCfrThr2,
          RegCfrWin,
          RegClipLevel,
          RegTempGrid,
          RegTempHyst
      };
      bit [31:0] data;
      gd_apb_item item = new;
      repeat (4) begin
        foreach (plain[k]) begin
          write(plain[k], $urandom, 4'($urandom_range(0, 15)));
          read(plain[k], data);
        end
        for (int c = 0; c < Chains; c++) begin
          write(chain_reg(c, ChCtrl), $urandom, 4'($urandom_range(0, 15)));
          read(chain_reg(c, ChCtrl), data);
        end
        repeat (12) begin
          bit [15:0] addr = (($urandom_range(
              0, 1
          ) ? RegPulse1 : RegPulse2) + 16'(4 * $urandom_range(
              0, 32
          )));
          write(addr, $urandom, 4'($urandom_range(0, 15)));
          read(addr, data);
        end
      end

      // bits 1:0 of the address are ignored
      repeat (8) begin
        void'(item.randomize() with {
          addr inside {[16'h010 : 16'h01c]};
          write == 1;
        });
        write(item.addr | 16'($urandom_range(1, 3)), item.data, item.strb);
        read(item.addr | 16'($urandom_range(1, 3)), data);
      end
    endtask

    task restore_defaults();
      write(RegCfrThr1, 32'h7fff);
      write(RegCfrThr2, 32'h7fff);
      write(RegCfrWin, 32'h5);
      write(RegClipLevel, 32'h7fff);
      write(RegObsCtrl, 32'h0004_1000);
      write(RegObsSettle, 1024);
      write(RegObsCdelay, 0);
      write(RegSolveCtrl, 32'h0218_1001);
      write(RegGuardMargin, 32'h60);
      write(RegGuardPwrLimit, 32'hffff_ffff);
      write(RegGuardSatLimit, 32'hffff);
      write(RegGuardClipLimit, 32'hffff);
      write(RegIrqEnable, 0);
      write(RegTempGrid, 32'h0007_0ec0);
      write(RegTempHyst, 32'h10);
      for (int k = 0; k < 33; k++) begin
        write(RegPulse1 + 16'(4 * k), 0);
        write(RegPulse2 + 16'(4 * k), 0);
      end
      for (int c = 0; c < Chains; c++) write(chain_reg(c, ChCtrl), 1);
    endtask

    task refusals();
      bit [31:0] data;
      bit [15:0] unmapped[$] = '{
          16'h02c,
          16'h03c,
          16'h05c,
          16'h07c,
          16'h088,
          16'h100,
          16'h3fc,
          16'h484,
          16'h4fc,
          16'h584,
          16'h600,
          16'hffc,
          16'hfffc
      };
      bit [15:0] read_only[$] = '{
          RegId,
          RegConfig,
          RegCommitStatus,
          RegDmaStatus,
          RegIrqRaw,
          RegFaultLo,
          RegFaultHi
      };
      for (int c = 0; c < Chains; c++) begin
        for (int offset = 16'h34; offset < 16'h40; offset += 4)
        unmapped.push_back(chain_reg(c, 16'(offset)));
        read_only.push_back(chain_reg(c, ChStatus));
        read_only.push_back(chain_reg(c, ChTemp));
        read_only.push_back(chain_reg(c, ChTstat));
        read_only.push_back(chain_reg(c, ChErr));
        read_only.push_back(chain_reg(c, ChPower));
      end
      for (int c = Chains; c < 64; c += (Chains < 64 ? 7 : 1)) unmapped.push_back(chain_reg(c, 0));
      repeat (16) begin
        int offset = $urandom_range(16'h588, 16'hffc) & ~3;
        unmapped.push_back(16'(offset));
      end

      foreach (unmapped[k]) begin
        read(unmapped[k], data);
        write_expect(unmapped[k], $urandom, 1, "unmapped");
      end
      foreach (read_only[k]) write_expect(read_only[k], $urandom, 1, "read-only");
      read_expect(RegId, 32'h4744_0001, '1, "ID after write");

      // windows and step size
      write_expect(RegCfrWin, 32'h3, 1, "CFR_WIN stage 1 value 3");
      write_expect(RegCfrWin, 32'hc, 1, "CFR_WIN stage 2 value 3");
      write_expect(RegCfrWin, 32'hf, 1, "CFR_WIN both 3");
      write_expect(RegCfrWin, 32'ha, 0, "CFR_WIN 5 and 5");
      write_expect(RegCfrWin, 32'h0, 0, "CFR_WIN 1 and 1");
      write_expect(RegCfrWin, 32'h5, 0, "CFR_WIN 3 and 3");
      write_expect(RegSolveCtrl, 32'h011c_1000, 1, "SOLVE_CTRL MU 0");
      write_expect(RegSolveCtrl, 32'h0000_0000, 1, "SOLVE_CTRL MU 0 lane 0", 4'b0001);
      write_expect(RegSolveCtrl, 32'h0000_0700, 0, "SOLVE_CTRL lane 1 keeps MU", 4'b0010);
      write_expect(RegSolveCtrl, 32'h011c_1003, 0, "SOLVE_CTRL MU 3");
      read_expect(RegSolveCtrl, 32'h011c_1003, 32'h071f_1f03, "SOLVE_CTRL after refusals");
      write_expect(RegDmaCmd, 32'h0000_0100, 1, "DMA_CMD KIND 0");
      write_expect(RegDmaCmd, 32'h0000_0106, 1, "DMA_CMD KIND 6");
      write_expect(RegDmaCmd, 32'h0000_0107, 1, "DMA_CMD KIND 7");
      write_expect(RegTempGrid, 32'h0009_0000, 1, "TEMP_GRID step 9");
      write_expect(RegTempGrid, 32'h000f_0fff, 1, "TEMP_GRID step 15");
      write_expect(RegTempGrid, 32'h0008_0800, 0, "TEMP_GRID step 8");
      read_expect(RegTempGrid, 32'h0008_0800, '1, "TEMP_GRID after refusals");
      write_expect(RegTempGrid, 32'h0000_0000, 0, "TEMP_GRID lane 2 keeps the step", 4'b0011);
      read_expect(RegTempGrid, 32'h0008_0000, '1, "TEMP_GRID after a lane write");
      write(RegTempGrid, 32'h0007_0ec0);
    endtask

    task env_rules();
      gd_env_offsets offsets = new;
      env.radio.period = 700;
      env.radio.start(50);
      repeat (5) begin
        bit [Chains-1:0] dpd_active = Chains'($urandom) & Chains'($urandom);
        for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl), dpd_active[c] ? CtrlEnable | CtrlDpdEn : CtrlEnable);
        commit_and_wait();
        for (int c = 0; c < Chains; c++)
        if ($urandom_range(0, 4) == 0)
          write(chain_reg(c, ChCtrl), dpd_active[c] ? CtrlEnable : CtrlEnable | CtrlDpdEn);
        repeat (12 * Chains) begin
          int c = $urandom_range(0, Chains - 1);
          bit [3:0] strb = $urandom_range(0, 5) == 0 ? 4'($urandom_range(0, 15)) : 4'hf;
          bit [31:0] data;
          if (!offsets.randomize()) report_error("randomize of CH_ENV offsets failed");
          write(chain_reg(c, ChEnv), offsets.value(), strb);
          read(chain_reg(c, ChEnv), data);
        end
        commit_and_wait();
      end
      for (int c = 0; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable);
      commit_and_wait();
    endtask

    task pending_rules();
      bit [31:0] data;
      env.radio.hold();
      write(RegCfrThr1, 32'h4000);
      commit();
      write_expect(RegCommit, 32'h1234, 1, "second COMMIT while pending");
      write_expect(RegCfrThr1, 32'h1111, 1, "CFR_THR1 while pending");
      write_expect(RegCfrThr2, 32'h1111, 1, "CFR_THR2 while pending");
      write_expect(RegCfrWin, 32'h0, 1, "CFR_WIN while pending");
      write_expect(RegClipLevel, 32'h1111, 1, "CLIP_LEVEL while pending");
      write_expect(RegTempGrid, 32'h0004_0000, 1, "TEMP_GRID while pending");
      write_expect(RegTempHyst, 32'h20, 1, "TEMP_HYST while pending");
      for (int k = 0; k < 33; k += 4) begin
        write_expect(RegPulse1 + 16'(4 * k), 32'h1111, 1, "PULSE1 while pending");
        write_expect(RegPulse2 + 16'(4 * k), 32'h1111, 1, "PULSE2 while pending");
      end
      for (int c = 0; c < Chains; c++) begin
        write_expect(chain_reg(c, ChCtrl), 32'h3, 1, "CH_CTRL while pending");
        write_expect(chain_reg(c, ChEnv), 32'h0002_0101, 1, "CH_ENV while pending");
        write_expect(chain_reg(c, ChClip), 0, 0, "CH_CLIP clear while pending");
        write_expect(chain_reg(c, ChCmd), CmdForce, 0, "CH_CMD while pending");
      end
      write_expect(RegObsSettle, 32'd500, 0, "OBS_SETTLE while pending");
      read_expect(RegObsSettle, 32'd500, 32'hffff, "OBS_SETTLE read while pending");
      read_expect(RegCommitStatus, 32'h0001_0000 | {16'd0, generation - 16'd1}, 32'h1_ffff,
                  "pending before the strobe");
      read_expect(RegCfrThr1, 32'h4000, 32'hffff, "CFR_THR1 unchanged");
      single_strobe(4);
      wait_pending_clear();
      read_expect(RegCommitStatus, {16'd0, generation}, 32'h1_ffff, "applied");
      read_expect(RegCommit, {16'd0, generation}, 32'hffff, "COMMIT read back");

      // interrupt on the end of pending
      read_expect(RegIrqStatus, 32'h10, 32'h10, "IRQ_STATUS.COMMIT");
      write(RegIrqEnable, 32'h10);
      env.wait_cycles(3);
      if (vif.irq_s !== 1'b1) report_error("irq low with IRQ_STATUS.COMMIT enabled");
      write(RegIrqStatus, 32'h10);
      read_expect(RegIrqStatus, 32'h0, 32'h10, "IRQ_STATUS.COMMIT cleared");
      env.wait_cycles(3);
      if (vif.irq_s !== 1'b0) report_error("irq high after IRQ_STATUS.COMMIT was cleared");
      write(RegIrqEnable, 0);
      read(RegIrqStatus, data);
      write(RegIrqStatus, data);
    endtask

    task dma_queue_full();
      bit [31:0] status;
      bit slverr;
      int accepted = 0;
      bit refused_seen = 0;
      longint start;
      env.axi.stall = 1;
      write(RegDmaAddr, 32'h0002_0000);
      write(RegDmaLen, 16 * Chains);
      for (int attempt = 0; attempt < 10 && !refused_seen; attempt++) begin
        env.wait_cycles(20);
        read(RegDmaStatus, status);
        env.write(RegDmaCmd, 32'h3, slverr);
        if (slverr) begin
          refused_seen = 1;
          if (status[2:0] != 3'd4)
            report_error($sformatf("DMA_CMD refused with queue level %0d", status[2:0]));
        end else begin
          accepted++;
          if (status[2:0] >= 3'd4)
            report_error($sformatf("DMA_CMD accepted with queue level %0d", status[2:0]));
        end
      end
      if (!refused_seen) report_error("DMA_CMD never refused with the bus stalled");
      if (accepted < 4) report_error($sformatf("only %0d DMA commands accepted", accepted));
      env.axi.stall = 0;
      start = vif.cycle;
      do begin
        read(RegDmaStatus, status);
        if (vif.cycle - start > 50000) begin
          report_error($sformatf("DMA queue did not drain, DMA_STATUS 0x%08h", status));
          break;
        end
      end while (status[31:24] != 8'(accepted) || status[8] || status[2:0] != 0);
      if (status[16]) report_error("DMA_STATUS.ERROR after metrics exports");
      read_expect(RegIrqStatus, 32'h2, 32'h6, "IRQ_STATUS DMA_DONE without DMA_ERROR");
      for (int c = 0; c < Chains; c++) begin
        longint line = longint'((32'h0002_0000 >> 4) + c);
        if (!env.axi.mem.exists(line))
          report_error($sformatf("metrics export wrote no beat for chain %0d", c));
        else if (env.axi.mem[line][95:64] != 0)
          report_error($sformatf(
                       "metrics export chain %0d CH_UPDATES 0x%08h", c, env.axi.mem[line][95:64]));
      end
    endtask

    task run();
      set_budget(600000);
      env.radio.hold();
      bring_up();
      reset_values();
      random_writes();
      restore_defaults();
      refusals();
      read_all();
      env_rules();
      pending_rules();
      dma_queue_full();
      read_all();
    endtask
  endclass

  // commit placement against the strobe, pending window and pulse-table refusals
  class gd_test_commit_timing extends gd_test;
    gd_cfr_settings settings = new;

    function new(gd_env env);
      super.new(env, "commit_timing");
    endfunction

    task new_settings();
      apply_cfr(settings);
    endtask

    // COMMIT written so that it completes in the cycle given
    task commit_at(longint done_cycle);
      gd_apb_item item = new;
      generation++;
      item.write = 1;
      item.addr = RegCommit;
      item.data = {16'd0, generation};
      item.strb = 4'hf;
      item.start_cycle = done_cycle - 1;
      env.apb.transfer(item);
      if (item.slverr) report_error("COMMIT refused");
      if (item.done_cycle != done_cycle)
        report_error($sformatf(
                     "COMMIT completed in cycle %0d, wanted %0d", item.done_cycle, done_cycle));
    endtask

    // next strobe at least margin cycles ahead
    function longint strobe_ahead(int margin);
      longint s = env.radio.next_strobe;
      while (s - vif.cycle < margin) s += env.radio.period;
      return s;
    endfunction

    task read_status_at(longint done_cycle, output bit [31:0] status);
      gd_apb_item item = new;
      item.write = 0;
      item.addr = RegCommitStatus;
      item.start_cycle = done_cycle - 1;
      env.apb.transfer(item);
      status = item.rdata;
    endtask

    // new settings, and a strobe far enough ahead to place their COMMIT against
    task settings_before_strobe(output longint s);
      new_settings();
      s = strobe_ahead(40);
    endtask

    task commit_in_strobe_cycle();
      longint s;
      bit [31:0] status;
      settings_before_strobe(s);
      commit_at(s);
      read_status_at(s + 60, status);
      if (status[15:0] != generation - 1 || !status[16])
        report_error($sformatf(
                     "COMMIT in the strobe cycle: COMMIT_STATUS 0x%08h 60 cycles later", status));
      s += env.radio.period;
      read_status_at(s + 10, status);
      if (status[15:0] != generation || !status[16])
        report_error(
            $sformatf(
            "COMMIT in the strobe cycle: COMMIT_STATUS 0x%08h after the next strobe", status));
      pending_edge(s);
    endtask

    task commit_before_strobe();
      longint s;
      bit [31:0] status;
      settings_before_strobe(s);
      commit_at(s - 1);
      read_status_at(s + 10, status);
      if (status[15:0] != generation)
        report_error($sformatf("COMMIT one cycle before the strobe: COMMIT_STATUS 0x%08h", status));
      pending_edge(s);
    endtask

    // reads on both sides of the end of pending, on even and odd cycles
    task pending_edge(longint applied);
      bit [31:0] status;
      for (int offset = 126; offset <= 146; offset += 3) begin
        longint done_cycle = applied + offset;
        if (done_cycle <= vif.cycle + 1) continue;
        read_status_at(done_cycle, status);
        if (offset <= CommitHold - 1 && !status[16])
          report_error($sformatf("pending clear %0d cycles after the strobe", offset));
        if (offset >= CommitHold + 1 && status[16])
          report_error($sformatf("pending still set %0d cycles after the strobe", offset));
      end
      read_expect(RegIrqStatus, 32'h10, 32'h10, "IRQ_STATUS.COMMIT after pending");
      write(RegIrqStatus, 32'h10);
    endtask

    // pulse-table writes from the COMMIT until after pending, one parity per call
    task pulse_writes_while_pending(int parity);
      longint s, applied;
      gd_apb_item item;
      int refused_late = 0;
      new_settings();
      s = strobe_ahead(200);
      commit_at(s - 150);
      applied = s;
      item = new;
      item.start_cycle = s - 150 + 1 + parity;
      do begin
        int k = $urandom_range(0, 32);
        item.write = 1;
        item.addr  = ($urandom_range(0, 1) ? RegPulse1 : RegPulse2) + 16'(4 * k);
        item.data  = $urandom;
        item.strb  = 4'hf;
        env.apb.transfer(item);
        if (item.done_cycle <= applied + CommitHold - 1 && !item.slverr)
          report_error(
              $sformatf(
              "pulse write accepted while pending, cycle %0d, strobe %0d", item.done_cycle, applied
              ));
        if (item.done_cycle >= applied + CommitHold + 1 && item.slverr) refused_late++;
        item.start_cycle = item.done_cycle + 1;
      end while (item.done_cycle < applied + CommitHold + 12);
      if (refused_late > 0)
        report_error($sformatf("%0d pulse writes refused after pending ended", refused_late));
      write(RegIrqStatus, 32'h10);
    endtask

    task run();
      set_budget(400000);
      bring_up_strobes(1100, 200);
      env.source.make_ofdm(24, 5000.0);
      env.source.kind = gd_tx_source::SrcPeaky;
      new_settings();
      commit_and_wait();
      repeat (2) begin
        commit_in_strobe_cycle();
        commit_before_strobe();
        pulse_writes_while_pending(0);
        pulse_writes_while_pending(1);
      end
      commit_and_wait();
      env.wait_cycles(2000);
      check_counters_quiet();
    endtask
  endclass

  // bypass datapath, input to output unchanged after 96 cycles
  class gd_test_bypass extends gd_test;
    int reset_cycles = 4;

    function new(gd_env env, string name = "bypass_datapath");
      super.new(env, name);
    endfunction

    task run();
      set_budget(200000);
      bring_up_strobes(2500, 100, reset_cycles);
      check_latency("after reset");
      env.source.kind = gd_tx_source::SrcRandom;
      env.source.amplitude = 32767;
      env.source.bursts = 1;
      env.wait_cycles(3000);
      env.source.kind = gd_tx_source::SrcFullScale;
      env.wait_cycles(1500);
      commit_and_wait();
      check_latency("after a commit");
      env.source.make_ofdm(32, 8000.0);
      env.source.kind   = gd_tx_source::SrcOfdm;
      env.source.bursts = 0;
      env.wait_cycles(2500);
      env.source.kind   = gd_tx_source::SrcPeaky;
      env.source.bursts = 1;
      env.wait_cycles(2500);
      check_latency("end");
      check_counters_quiet();
    endtask
  endclass

  // random CFR settings on peaky traffic, several commits under traffic
  class gd_test_cfr_random extends gd_test;
    int rounds = 5;
    int round_cycles = 3000;

    function new(gd_env env, string name = "cfr_random");
      super.new(env, name);
    endfunction

    task run();
      gd_cfr_settings settings = new;
      set_budget(600000);
      bring_up_strobes(2000, 100);
      env.source.make_ofdm(24, 6000.0);
      env.source.kind = gd_tx_source::SrcPeaky;
      env.source.peak_per_mille = 8;
      repeat (rounds) begin
        apply_cfr(settings);
        commit_and_wait();
        env.source.noise  = $urandom_range(50, 2000);
        env.source.bursts = $urandom_range(0, 1);
        env.wait_cycles(round_cycles);
      end
      check_latency("end");
      check_counters_quiet();
    endtask
  endclass

  // one peak per chain at each offset from B-40 to B+40 of a commit boundary, per stage
  class gd_test_cfr_boundary extends gd_test;
    function new(gd_env env);
      super.new(env, "cfr_boundary");
    endfunction

    task run();
      gd_cfr_settings settings = new;
      set_budget(1500000);
      bring_up_strobes(420, 100);
      env.source.kind = gd_tx_source::SrcRandom;
      env.source.amplitude = 1200;
      for (int c = 0; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable | CtrlCfrEn);
      for (int stage = 0; stage < 2; stage++) begin
        for (int offset = -40; offset <= 40; offset++) begin
          longint boundary;
          wait_pending_clear();
          if (!settings.randomize()) report_error("randomize of CFR settings failed");
          if (stage == 0) begin
            settings.thr1 = 16'($urandom_range(16'h1000, 16'h3000));
            settings.thr2 = 16'h7fff;
          end else begin
            settings.thr1 = 16'h7fff;
            settings.thr2 = 16'($urandom_range(16'h1000, 16'h3000));
          end
          set_cfr(settings);
          if (env.radio.next_strobe - vif.cycle < 60) wait_strobe();
          commit();
          boundary = env.radio.next_strobe + BoundaryAdvance;
          for (int c = 0; c < Chains; c++) begin
            int  magnitude = $urandom_range(14000, 30000);
            real angle = 6.283185307 * real'($urandom_range(0, 999)) / 1000.0;
            env.source.inject(boundary + offset, c, pack_iq(
                              int'(magnitude * $cos(angle)), int'(magnitude * $sin(angle))));
          end
        end
      end
      wait_pending_clear();
      env.wait_cycles(400);
      check_counters_quiet();
    endtask
  endclass

  // identity LUT after CH_CMD.INIT, swapped in at the first boundary after the build
  class gd_test_dpd_init extends gd_test;
    function new(gd_env env);
      super.new(env, "dpd_init");
    endfunction

    task init_all(string where);
      init_chains();
      check_status_all({where, ", shadow ready"});
      single_strobe(20);
      env.wait_cycles(200);
      check_status_all({where, ", after the swap"});
    endtask

    task run();
      set_budget(1500000);
      bring_up();
      env.source.make_ofdm(24, 5000.0);
      env.source.kind = gd_tx_source::SrcPeaky;
      env.source.peak_per_mille = 2;
      for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl),
              c % 2 ? CtrlEnable | CtrlDpdEn | CtrlCfrEn : CtrlEnable | CtrlDpdEn);
      write(RegCfrThr1, 32'h5000);
      write(RegCfrThr2, 32'h5800);
      write(RegPulse1, 32'h3000);
      write(RegPulse2, 32'h3000);
      commit_held();
      check_status_all("before init");
      check_latency("before init");
      init_all("first init");
      env.wait_cycles(3000);
      check_latency("after the first swap");
      init_all("second init");
      env.source.kind = gd_tx_source::SrcFullScale;
      env.wait_cycles(1500);
      env.source.kind = gd_tx_source::SrcPeaky;
      env.wait_cycles(1500);
      check_latency("after the second swap");
      check_counters_quiet();
    endtask
  endclass

  // coefficient images through the DMA, with bus errors that must change nothing
  class gd_test_dpd_dma extends gd_test;
    function new(gd_env env);
      super.new(env, "dpd_dma");
    endfunction

    function bit [31:0] image_address();
      bit [31:0] page = 32'($urandom_range(1, 200)) << 12;
      if ($urandom_range(0, 2) == 0) return page + 4096 - 16 * $urandom_range(1, 19);
      return page + 16 * $urandom_range(0, 200);
    endfunction

    task load_round(string where, bit saturating = 0);
      gd_coef_set set = new;
      bit [31:0] status;
      for (int c = 0; c < Chains; c++) begin
        if (!set.randomize()) report_error("randomize of a coefficient set failed");
        if (saturating && c == 0) begin
          set.saturating = 1;
          set.post_randomize();
        end
        load_image_dma(c, set, image_address());
        read(RegDmaStatus, status);
        if (status[16]) report_error($sformatf("%s: DMA_STATUS.ERROR on a clean image", where));
        model_image(c, set);
        wait_ready(c);
      end
      single_strobe(10);
      env.wait_cycles(200);
      check_status_all(where);
    endtask

    task bad_image(bit [1:0] resp);
      gd_coef_set set = new;
      bit [31:0] addr = image_address();
      bit [31:0] status;
      int chain = $urandom_range(0, Chains - 1);
      void'(set.randomize());
      env.axi.read_error[longint'((addr>>4)+$urandom_range(0, 19))] = resp;
      write(RegIrqStatus, 32'h6);
      load_image_dma(chain, set, addr);
      read(RegDmaStatus, status);
      if (!status[16])
        report_error($sformatf("image with response %0d: DMA_STATUS.ERROR clear", resp));
      read_expect(RegIrqStatus, 32'h4, 32'h4, "IRQ_STATUS.DMA_ERROR");
      env.wait_cycles(3000);
      check_status_all("after an image with a bus error");
      single_strobe(10);
      env.wait_cycles(1000);
      env.axi.read_error.delete();
    endtask

    task run();
      gd_env_offsets offsets = new;
      set_budget(2500000);
      bring_up();
      env.axi.ready_percent = 60;
      env.source.make_ofdm(24, 4000.0);
      env.source.kind = gd_tx_source::SrcPeaky;
      env.source.peak_per_mille = 2;

      // envelope shift and neighbors while DPD is off
      for (int c = 0; c < Chains; c++) begin
        bit slverr;
        do begin
          void'(offsets.randomize() with {
            offset_a inside {[-8 : 8]};
            offset_b inside {[-8 : 8]};
            shift inside {[0 : 3]};
          });
          env.write(chain_reg(c, ChEnv), offsets.value(), slverr);
        end while (slverr);
      end
      commit_held();
      for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl), $urandom_range(0, 1
              ) ? CtrlEnable | CtrlDpdEn | CtrlCfrEn : CtrlEnable | CtrlDpdEn);
      write(RegCfrThr1, 32'h6000);
      write(RegPulse1, 32'h4000);
      commit_held();

      load_round("first images");
      env.wait_cycles(2500);
      check_latency("after the first images");
      bad_image(2'b10);
      bad_image(2'b11);
      load_round("second images", 1);
      env.source.kind = gd_tx_source::SrcFullScale;
      env.wait_cycles(1000);
      env.source.kind = gd_tx_source::SrcPeaky;
      env.wait_cycles(2000);
      read_expect(RegDmaStatus, 32'h0, 32'h1_0000, "DMA_STATUS.ERROR after a clean image");
      check_counters_quiet();
    endtask
  endclass

  // swaps and rollbacks under traffic, role table through CH_STATUS
  class gd_test_bank_rollback extends gd_test;
    gd_coef_set set = new;
    int mask;

    function new(gd_env env);
      super.new(env, "bank_rollback");
    endfunction

    task image(int chain);
      if (!set.randomize()) report_error("randomize of a coefficient set failed");
      load_image_dma(chain, set, 32'h0010_0000 + 32'(chain) * 32'h400);
      model_image(chain, set);
    endtask

    task boundary(string where);
      single_strobe(10);
      env.wait_cycles(250);
      check_status_all(where);
      check_latency(where);
    endtask

    task judge_chain0();
      judge_chains(1);
    endtask

    task run();
      bit [31:0] status;
      set_budget(3000000);
      bring_up();
      observed_traffic();
      for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl),
              c == 0 ? CtrlEnable | CtrlDpdEn | CtrlAdaptEn : CtrlEnable | CtrlDpdEn);
      commit_held();

      init_chains();
      boundary("identity swapped in");

      // refused rollbacks while last-good is invalid
      for (int c = 0; c < Chains; c++) command(c, CmdRollback);
      env.wait_cycles(20);
      check_status_all("rollback without last-good");
      for (int c = 0; c < Chains; c++) command(c, CmdClearFault);
      env.wait_cycles(20);
      check_status_all("after CLEAR_FAULT");

      judge_chain0();
      check_status_all("after the observation");

      // judged active: the swap keeps it as last-good
      for (int c = 0; c < Chains; c++) begin
        image(c);
        wait_ready(c);
      end
      boundary("swap of a judged bank");

      command(0, CmdRollback);
      env.wait_cycles(20);
      check_status(0, "rollback accepted");
      boundary("rollback");

      command(0, CmdRollback);
      env.wait_cycles(20);
      check_status(0, "second rollback refused");
      command(0, CmdClearFault);

      // a ready shadow and a rollback at one boundary
      image(0);
      wait_ready(0);
      boundary("judged after rollback, swapped");
      image(0);
      wait_ready(0);
      command(0, CmdRollback);
      env.wait_cycles(20);
      check_status(0, "rollback drops the ready shadow");
      boundary("rollback instead of swap");

      // rollback while the builder writes the shadow
      image(0);
      wait_ready(0);
      boundary("swap before the aborted build");
      command(0, CmdInit);
      env.wait_cycles(30);
      read(chain_reg(0, ChStatus), status);
      if (status[7:6] != 2'd1)
        $display("chain 0: shadow state %0d at the rollback, not building", status[7:6]);
      command(0, CmdRollback);
      env.wait_cycles(20);
      if (gd_model_ch_status(0, mask) & 32'h20) env.wait_cycles(5000);
      else wait_ready(0);
      check_status(0, "build aborted by a rollback");
      boundary("rollback after the aborted build");

      // unjudged swaps on the other chains
      for (int c = 1; c < Chains; c++) begin
        image(c);
        wait_ready(c);
      end
      boundary("unjudged swaps");
      check_counters_quiet();
    endtask
  endclass

  // chain enable toggled by commits, with strong neighbor terms
  class gd_test_chain_disable extends gd_test;
    function new(gd_env env);
      super.new(env, "chain_disable");
    endfunction

    task run();
      gd_coef_set set = new;
      set_budget(1500000);
      bring_up();
      env.source.make_ofdm(24, 6000.0);
      env.source.kind = gd_tx_source::SrcPeaky;
      for (int c = 0; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn);
      commit_held();
      for (int c = 0; c < Chains; c++) begin
        if (!set.randomize() with {strong_neighbors == 1;})
          report_error("randomize of a coefficient set failed");
        install_image(c, set, 32'h0020_0000 + 32'(c) * 32'h200);
      end
      single_strobe(10);
      env.radio.period = 1500;
      env.radio.start(100);
      repeat (8) begin
        bit [Chains-1:0] enabled = Chains'($urandom);
        for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl), enabled[c] ? CtrlEnable | CtrlDpdEn : CtrlDpdEn);
        commit_and_wait();
        env.wait_cycles(1500);
      end
      for (int c = 0; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn);
      commit_and_wait();
      env.radio.hold();
      check_latency("all enabled again");
      check_counters_quiet();
    endtask
  endclass

  // resets in mid-traffic, each followed by an access in the first cycle after reset
  class gd_test_reset_traffic extends gd_test;
    function new(gd_env env);
      super.new(env, "reset_traffic");
    endfunction

    task first_access();
      gd_apb_item item = new;
      item.write = 0;
      item.addr = RegId;
      item.start_cycle = vif.cycle + 1;
      env.apb.transfer(item);
      // PREADY stays low until the registers have left reset, then the access completes as usual
      if (item.slverr || item.rdata != 32'h4744_0001 ||
          item.done_cycle != item.setup_cycle + 1 + ResetDelay)
        report_error($sformatf("first access after reset: %s", item.describe()));
      read_expect(RegCfrThr1, 32'h7fff, 32'hffff, "write offered in reset left no trace");
      write_expect(RegCfrThr1, 32'h2345, 0, "shadow write after reset");
      read_expect(RegCfrThr1, 32'h2345, 32'hffff, "shadow read after reset");
      read_expect(RegCommitStatus, 0, '1, "COMMIT_STATUS after reset");
      read_expect(RegDmaStatus, 0, '1, "DMA_STATUS after reset");
      check_status_all("after reset");
    endtask

    task configure();
      gd_cfr_settings settings = new;
      void'(settings.randomize());
      set_cfr(settings);
      for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl), CtrlEnable | CtrlCfrEn | CtrlDpdEn);
      commit_held();
      init_chains();
      single_strobe(10);
      env.radio.start(500);
    endtask

    task run();
      set_budget(1500000);
      env.radio.period = 1300;
      bring_up();
      env.source.make_ofdm(24, 6000.0);
      env.source.kind   = gd_tx_source::SrcPeaky;
      env.source.bursts = 1;
      configure();
      for (int round = 0; round < 4; round++) begin
        env.wait_cycles($urandom_range(500, 2500));
        if (round == 1) begin
          write(RegCfrThr1, 32'h3000);
          commit();
          env.wait_cycles($urandom_range(0, 200));
        end
        if (round == 2) begin
          write(RegDmaAddr, 32'h0003_0000);
          write(RegDmaLen, 320);
          env.axi.min_latency = 40;
          env.axi.max_latency = 80;
          write(RegDmaCmd, 32'h0000_0001);
          env.wait_cycles($urandom_range(5, 60));
        end
        case (round)
          0: env.reset_offered($urandom_range(1, 12), 1, RegCfrThr1, 32'h1234, 1);
          1: env.reset_offered($urandom_range(1, 12), 2, RegCfrThr1, 32'h1234, 1);
          2: env.reset_offered($urandom_range(1, 12), 2, RegCfrThr1, 32'h1234, 1);
          default: env.reset_offered(1, 2, RegCfrThr1, 32'h1234, 0);
        endcase
        env.axi.min_latency = 1;
        env.axi.max_latency = 24;
        generation = 0;
        first_access();
        env.radio.hold();
        check_latency($sformatf("after reset %0d", round));
        configure();
      end
      env.wait_cycles(2000);
      check_counters_quiet();
    endtask
  endclass

  // captures with short settle times, where no abort condition is present
  class gd_test_obs_capture extends gd_test;
    function new(gd_env env);
      super.new(env, "obs_capture");
    endfunction

    task observe(int settle);
      bit [31:0] status;
      bit [31:0] observations;
      longint start;
      write(RegObsSettle, settle);
      write(chain_reg(0, ChObs), 0);
      write(RegObsCtrl, 32'h0004_1001);
      start = vif.cycle;
      do begin
        env.wait_cycles(500);
        read(chain_reg(0, ChObs), observations);
      end while (observations[15:0] == 0 && vif.cycle - start < 60000);
      write(RegObsCtrl, 32'h0004_1000);
      if (observations[15:0] == 0 || observations[31:16] != 0)
        report_error($sformatf(
                     "settle %0d: CH_OBS 0x%08h after %0d cycles, expected a completed observation and no abort",
                     settle,
                     observations,
                     vif.cycle - start
                     ));
      start = vif.cycle;
      do begin
        env.wait_cycles(200);
        read(chain_reg(0, ChStatus), status);
      end while (status[4] && vif.cycle - start < 100000);
    endtask

    task run();
      set_budget(800000);
      bring_up();
      observed_traffic();
      write(chain_reg(0, ChCtrl), CtrlEnable | CtrlDpdEn | CtrlAdaptEn);
      for (int c = 1; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn);
      commit_held();
      command(0, CmdInit);
      wait_ready(0);
      single_strobe(10);
      env.wait_cycles(200);
      gd_model_obs_running(1);
      write(RegSolveMinDrive, 32'hffff_ffff);
      observe(64);
      observe($urandom_range(16, 400));
      gd_model_obs_running(0);
      check_counters_quiet();
    endtask
  endclass

  // guard mutes in mid-traffic by clip, saturation and power limits, with neighbor terms
  class gd_test_guard_mute extends gd_test;
    gd_coef_set set = new;

    function new(gd_env env);
      super.new(env, "guard_mute");
    endfunction

    // a set with a gain leaves out the other terms, which could cancel it at the peaks
    task image(int chain, int gain = 0);
      if (!set.randomize() with {strong_neighbors == 1;})
        report_error("randomize of a coefficient set failed");
      if (gain != 0) begin
        set.identity();
        set.coef_i[0] = gain;
      end
      install_image(chain, set, 32'h0040_0000 + 32'(chain) * 32'h400);
    endtask

    task check_fault_registers(string where);
      bit [31:0] data;
      read(RegIrqStatus, data);
      read(RegFaultLo, data);
      check_status_all(where);
    endtask

    // the largest slot count of the chains other than the target, from the model
    function int others_max(int target, int which);
      int largest = 0;
      for (int c = 0; c < Chains; c++)
      if (c != target && gd_model_guard_count(c, which) > largest)
        largest = gd_model_guard_count(c, which);
      return largest;
    endfunction

    // mute the target with the limit given, then clear it with the traffic stopped
    task mute_and_clear(int target, string what, bit [31:0] power, bit [31:0] clip,
                        bit [31:0] saturation);
      guard_limits(power, clip, saturation);
      wait_strobe();
      env.wait_cycles(40);
      wait_strobe();
      env.wait_cycles(300);
      if (!gd_model_muted(target))
        report_error($sformatf("%s: chain %0d not muted in the model", what, target));
      for (int c = 0; c < Chains; c++)
        if (c != target && gd_model_muted(c))
          report_error($sformatf("%s: chain %0d muted in the model as well", what, c));
      check_fault_registers({what, ", muted"});
      env.wait_cycles(1000);
      guard_limits();
      quiet();
      clear_mutes();
      env.wait_cycles(20);
      check_fault_registers({what, ", cleared"});
      env.source.kind = gd_tx_source::SrcPeaky;
      env.wait_cycles(2500);
    endtask

    // a set with a gain on the target alone, the other chains in DPD bypass, under traffic
    task solo_gain(int target, real rms, int gain);
      env.radio.hold();
      env.source.make_ofdm(24, rms);
      image(target, gain);
      single_strobe(10);
      for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl), c == target ? CtrlEnable | CtrlDpdEn : CtrlEnable);
      commit_held();
      env.radio.start(200);
      env.wait_cycles(4000);
    endtask

    task run();
      int target_count, other_count;
      set_budget(2000000);
      bring_up();
      gd_model_guard_checks(GuardFaults);
      env.source.make_ofdm(24, 6000.0);
      env.source.kind = gd_tx_source::SrcPeaky;
      for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl),
              c == 1 ? CtrlEnable | CtrlDpdEn | CtrlCfrEn : CtrlEnable | CtrlDpdEn);
      write(RegClipLevel, 32'h2000);
      commit_held();
      for (int c = 0; c < Chains; c++) image(c);
      single_strobe(10);
      env.radio.period = 1500;
      env.radio.start(200);
      env.wait_cycles(4000);

      // clip count: only chain 1 clips, chains 0 and 2 take it as a neighbor
      mute_and_clear(1, "clip limit", 32'hffff_ffff, 3, 32'hffff);

      // saturation count of a set with gain 2 on chain 3, the others in DPD bypass
      solo_gain(3, 10000.0, 32'h0200_0000);
      target_count = gd_model_guard_count(3, SlotSat);
      other_count  = others_max(3, SlotSat);
      if (target_count < 2 * other_count + 20)
        report_error($sformatf(
                     "saturation counts %0d on chain 3 and %0d elsewhere do not separate",
                     target_count,
                     other_count
                     ));
      mute_and_clear(3, "saturation limit", 32'hffff_ffff, 32'hffff,
                     (target_count + other_count) / 2);

      // output power of a set with gain 1.5 on chain 0, the others in DPD bypass
      solo_gain(0, 6000.0, 32'h0180_0000);
      target_count = gd_model_guard_count(0, SlotPower);
      other_count  = others_max(0, SlotPower);
      if (target_count < other_count + other_count / 2)
        report_error($sformatf(
                     "slot powers %0d on chain 0 and %0d elsewhere do not separate",
                     target_count,
                     other_count
                     ));
      mute_and_clear(0, "power limit", (target_count + other_count) / 2, 32'hffff, 32'hffff);

      env.radio.hold();
      check_latency("end");
      check_counters_quiet();
    endtask
  endclass

  // a mute on probation rolls the chain back, and CLEAR_FAULT waits for the rollback
  class gd_test_guard_probation extends gd_test;
    gd_coef_set set = new;

    function new(gd_env env);
      super.new(env, "guard_probation");
    endfunction

    task run();
      longint strobe_cycle;
      set_budget(3000000);
      bring_up();
      gd_model_guard_checks(GuardFaults);
      observed_traffic();
      write(chain_reg(0, ChCtrl), CtrlEnable | CtrlDpdEn | CtrlAdaptEn | CtrlCfrEn);
      for (int c = 1; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn);
      write(RegClipLevel, 32'h1800);
      commit_held();
      init_chains();
      single_strobe(10);
      env.wait_cycles(250);

      // a judged active bank, then a swap: on probation
      judge_chains(1);
      if (!set.randomize() with {strong_neighbors == 1;})
        report_error("randomize of a coefficient set failed");
      install_image(0, set, 32'h0050_0000);
      single_strobe(10);
      env.wait_cycles(250);
      check_status_all("swap after a judged bank");
      env.source.kind = gd_tx_source::SrcPeaky;
      env.wait_cycles(3000);

      // mute by the clip limit; the rollback follows at the boundary of that strobe
      guard_limits(32'hffff_ffff, 3, 32'hffff);
      strobe_cycle = vif.cycle + 11;
      single_strobe(10);
      guard_limits();
      command(0, CmdClearFault);
      if (!gd_model_muted(0)) report_error("chain 0 not muted in the model after the strobe");

      // a second rollback is refused, and a clear before the boundary leaves its bit set
      while (vif.cycle < strobe_cycle + 20) env.wait_cycles(1);
      command(0, CmdRollback);
      command(0, CmdClearFault);
      env.wait_cycles(20);
      read_expect(chain_reg(0, ChStatus), 32'h04_0022, 32'h8c_002a,
                  "sticky bits, MUTED and RB_PENDING kept by the ignored clear, probation ended");
      if (vif.cycle > strobe_cycle + 100)
        report_error(
            $sformatf(
            "CLEAR_FAULT %0d cycles after the strobe, after the boundary", vif.cycle - strobe_cycle
            ));
      env.wait_cycles(400);
      check_status_all("mute on probation, rolled back");
      read_expect(RegFaultLo, 32'h1, 32'h1, "FAULT_LO after CLEAR_FAULT before the rollback");
      env.wait_cycles(2000);

      // CLEAR_FAULT after the rollback unmutes, with the traffic stopped
      quiet();
      clear_mutes();
      env.wait_cycles(20);
      check_status_all("cleared after the rollback");
      env.source.kind = gd_tx_source::SrcPeaky;
      env.wait_cycles(3000);
      check_latency("end");
      check_counters_quiet();
    endtask
  endclass

  // software rollbacks completing at every offset around the boundary read of a swap
  class gd_test_rollback_boundary extends gd_test;
    localparam int FirstOffset = 100;
    localparam int Spacing = 8;
    localparam int Rounds = 8;
    int outcome_at[int];

    function new(gd_env env);
      super.new(env, "rollback_boundary");
    endfunction

    task prepare_last_good();
      bit [Chains-1:0] need = '0;
      int mask;
      for (int c = 0; c < Chains; c++) begin
        bit [31:0] status = gd_model_ch_status(c, mask);
        need[c] = !status[10];
        if (need[c]) command(c, CmdInit);
      end
      if (need == 0) return;
      for (int c = 0; c < Chains; c++) if (need[c]) wait_ready(c);
      single_strobe(10);
      env.wait_cycles(250);
      check_status_all("last-good made valid");
    endtask

    task trial(int round);
      longint strobe_cycle;
      longint done_at[Chains];
      bit [31:0] status;
      int model_status;
      int mask;
      bit pending_after = 0;
      prepare_last_good();
      init_chains();
      for (int c = 0; c < Chains; c++) gd_model_defer_rollback(c, 1);
      quiet(200);

      strobe_cycle = vif.cycle + 1 + 60;
      env.radio.start(60);
      for (int c = 0; c < Chains; c++) begin
        gd_apb_item item = new;
        item.write = 1;
        item.addr = chain_reg(c, ChCmd);
        item.data = CmdRollback;
        item.strb = 4'hf;
        item.start_cycle = strobe_cycle + FirstOffset + Spacing * c + round - 1;
        env.apb.transfer(item);
        done_at[c] = item.done_cycle;
      end
      env.radio.hold();
      while (vif.cycle < strobe_cycle + 400) env.wait_cycles(1);

      // the design's outcome, then the model settled on it
      for (int c = 0; c < Chains; c++) begin
        int offset = int'(done_at[c] - strobe_cycle);
        int outcome;
        read(chain_reg(c, ChStatus), status);
        model_status = gd_model_ch_status(c, mask);
        if (status[13:12] != model_status[13:12] && !status[19] && !status[5])
          outcome = RollbackBefore;
        else if (status[13:12] == model_status[13:12] && status[19] && !status[5])
          outcome = RollbackStale;
        else if (status[13:12] == model_status[13:12] && !status[19] && status[5])
          outcome = RollbackAfter;
        else begin
          report_error($sformatf(
                       "chain %0d: rollback completing %0d cycles after the strobe: CH_STATUS 0x%08h is neither a rollback, a stale drop nor a pending rollback after the swap",
                       c,
                       offset,
                       status
                       ));
          outcome = RollbackStale;
        end
        $display(
            "rollback %0d cycles after the strobe on chain %0d: %s", offset, c,
            outcome == RollbackBefore ? "before the swap" : outcome == RollbackStale ? "stale" : "after the swap");
        if (outcome_at.exists(offset) && outcome_at[offset] != outcome)
          report_error($sformatf("two outcomes for a rollback %0d cycles after the strobe", offset
                       ));
        outcome_at[offset] = outcome;
        if (gd_model_resolve_rollback(c, outcome) != 0)
          report_error(
              $sformatf(
              "chain %0d: the model can not take outcome %0d at offset %0d", c, outcome, offset));
        gd_model_defer_rollback(c, 0);
        check_status(c, $sformatf("rollback %0d cycles after the strobe", offset));
        if (outcome == RollbackAfter) pending_after = 1;
        if (outcome == RollbackStale) command(c, CmdClearFault);
      end
      if (pending_after) begin
        single_strobe(10);
        env.wait_cycles(250);
      end
      check_status_all("end of the round");
      env.source.kind = gd_tx_source::SrcPeaky;
      env.wait_cycles(1500);
    endtask

    // before the swap, then stale, then after it, each in one run of offsets
    task check_order();
      int last_before = -1000, first_stale = 1000, last_stale = -1000, first_after = 1000;
      foreach (outcome_at[offset]) begin
        if (outcome_at[offset] == RollbackBefore && offset > last_before) last_before = offset;
        if (outcome_at[offset] == RollbackStale && offset < first_stale) first_stale = offset;
        if (outcome_at[offset] == RollbackStale && offset > last_stale) last_stale = offset;
        if (outcome_at[offset] == RollbackAfter && offset < first_after) first_after = offset;
      end
      $display("rollback outcomes: last before %0d, first after %0d cycles after the strobe",
               last_before, first_after);
      if (first_stale <= last_stale)
        $display(
            "rollback outcomes: stale from %0d to %0d cycles after the strobe",
            first_stale,
            last_stale
        );
      if (last_before >= first_stale || last_before >= first_after || last_stale >= first_after)
        report_error("rollback outcomes are not ordered before, stale, after in the offset");
      if (first_after == 1000 || last_before == -1000)
        report_error("the offsets did not reach both sides of the boundary read");

      // a write completing in the cycle of the boundary read carries the old generation
      if (first_stale == 1000) report_error("no rollback was dropped as stale at any offset");
      if (first_after < BoundaryAdvance + 80 || first_after > BoundaryAdvance + Latency)
        report_error($sformatf(
                     "first rollback after the swap at %0d cycles after the strobe, outside the actuator read of B",
                     first_after
                     ));
    endtask

    task run();
      set_budget(3000000);
      bring_up();
      observed_traffic();
      for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn | CtrlAdaptEn);
      commit_held();
      init_chains();
      single_strobe(10);
      env.wait_cycles(250);
      judge_chains('1);
      for (int c = 0; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn);
      commit_held();
      for (int round = 0; round < Rounds; round++) trial(round);
      check_order();
      check_counters_quiet();
    endtask
  endclass

  // random CFR settings and coefficient sets with guard limits drawn from the slot counts
  class gd_test_guard_random extends gd_test;
    int rounds = 6;

    function new(gd_env env);
      super.new(env, "guard_random");
    endfunction

    // a limit between the smallest and the largest count of the chains
    function bit [31:0] draw_limit(int which);
      longint low = 64'hffff_ffff, high = 0;
      for (int c = 0; c < Chains; c++) begin
        longint count = longint'(unsigned'(gd_model_guard_count(c, which)));
        if (count < low) low = count;
        if (count > high) high = count;
      end
      if (high == low) return high == 0 ? 0 : 32'(high - 1);
      return 32'(low + longint'($urandom_range(0, 999)) * (high - low) / 1000);
    endfunction

    task run();
      gd_cfr_settings settings = new;
      gd_coef_set set = new;
      bit [31:0] data;
      int mutes = 0;
      set_budget(1500000);
      bring_up();
      gd_model_guard_checks(GuardFaults | GuardPower);
      env.source.make_ofdm(24, 6000.0);
      env.source.kind = gd_tx_source::SrcPeaky;
      env.source.peak_per_mille = 8;
      env.source.gap_before = 160;
      env.source.gap_after = 80;
      for (int c = 0; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn);
      commit_held();
      for (int c = 0; c < Chains; c++) begin
        void'(set.randomize());
        if ($urandom_range(0, 2) == 0) begin
          set.saturating = 1;
          set.post_randomize();
        end
        install_image(c, set, 32'h0060_0000 + 32'(c) * 32'h400);
      end
      single_strobe(10);
      env.radio.period = 2000;
      env.radio.start(300);
      repeat (rounds) begin
        int which = $urandom_range(0, 2);
        if (!settings.randomize()) report_error("randomize of CFR settings failed");
        set_cfr(settings);
        for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl),
              (settings.cfr_on[c] ? CtrlCfrEn : 0) | CtrlEnable | ($urandom_range(0, 3
              ) != 0 ? CtrlDpdEn : 0));
        commit_and_wait();
        env.source.noise = $urandom_range(50, 2000);
        wait_strobe();
        wait_strobe();
        env.wait_cycles(200);
        case (which)
          SlotPower: guard_limits(draw_limit(SlotPower), 32'hffff, 32'hffff);
          SlotClip:  guard_limits(32'hffff_ffff, draw_limit(SlotClip), 32'hffff);
          default:   guard_limits(32'hffff_ffff, 32'hffff, draw_limit(SlotSat));
        endcase
        wait_strobe();
        wait_strobe();
        env.wait_cycles(300);
        for (int c = 0; c < Chains; c++) begin
          read(chain_reg(c, ChPower), data);
          check_status(c, "after the limits");
        end
        read(RegIrqStatus, data);
        read(RegFaultLo, data);
        $display("guard limit on slot count %0d: muted chains 0x%0h", which, data);
        mutes += $countones(data);
        guard_limits();
        wait_strobe();
        env.wait_cycles(20);
        clear_mutes();
        env.wait_cycles(1000);
      end
      if (mutes == 0) report_error("no drawn limit tripped a mute");
      env.radio.hold();
      env.source.gap_before = 0;
      env.source.gap_after  = 0;
      check_latency("end");
      check_counters_quiet();
    endtask
  endclass

  function automatic gd_test gd_make_test(string name, gd_env env);
    gd_test_bypass bypass;
    gd_test_cfr_random cfr_random;
    case (name)
      "reg_access": begin
        gd_test_reg_access test = new(env);
        return test;
      end
      "commit_timing": begin
        gd_test_commit_timing test = new(env);
        return test;
      end
      "bypass_datapath": begin
        bypass = new(env);
        return bypass;
      end
      "random_start": begin
        bypass = new(env, "random_start");
        bypass.reset_cycles = 1;
        return bypass;
      end
      "cfr_random": begin
        cfr_random = new(env);
        return cfr_random;
      end
      "full_array": begin
        cfr_random = new(env, "full_array");
        cfr_random.rounds = 2;
        cfr_random.round_cycles = 1500;
        return cfr_random;
      end
      "cfr_boundary": begin
        gd_test_cfr_boundary test = new(env);
        return test;
      end
      "dpd_init": begin
        gd_test_dpd_init test = new(env);
        return test;
      end
      "dpd_dma": begin
        gd_test_dpd_dma test = new(env);
        return test;
      end
      "bank_rollback": begin
        gd_test_bank_rollback test = new(env);
        return test;
      end
      "chain_disable": begin
        gd_test_chain_disable test = new(env);
        return test;
      end
      "obs_capture": begin
        gd_test_obs_capture test = new(env);
        return test;
      end
      "reset_traffic": begin
        gd_test_reset_traffic test = new(env);
        return test;
      end
      "guard_mute": begin
        gd_test_guard_mute test = new(env);
        return test;
      end
      "guard_probation": begin
        gd_test_guard_probation test = new(env);
        return test;
      end
      "rollback_boundary": begin
        gd_test_rollback_boundary test = new(env);
        return test;
      end
      "guard_random": begin
        gd_test_guard_random test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
