package gd_guard_tests_pkg;
  import gd_tb_pkg::*;
  import gd_top_tests_pkg::*;
  import gd_safety_tests_pkg::*;

  // status of chain 0 against the model and against the bits given
  class gd_guard_test extends gd_safety_test;
    function new(gd_env env, string name);
      super.new(env, name);
    endfunction

    task expect_bits(bit [31:0] mask, bit [31:0] value, string where, bit with_model = 1);
      bit [31:0] status;
      int model_mask;
      int expected;
      read(chain_reg(0, ChStatus), status);
      expected = gd_model_ch_status(0, model_mask);
      if (with_model && ((status ^ expected) & model_mask) != 0)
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
  endclass

  // A CH_CMD.CLEAR_FAULT completing in cycle w = t - 4 .. t + 6 around a strobe in cycle t whose
  // clip count is over the limit of chain 0 on probation, once with the chain muted already and
  // once muted by that strobe. The chain also carries RB_REFUSED and FAULTED. A write up to
  // t + 1 is served before the check and the strobe mutes the chain again, a later one is
  // ignored until the rollback takes effect. +CLEAR_OFFSET=n runs offset n alone.
  class gd_clear_fault_at_strobe extends gd_guard_test;
    localparam int LastServed = 1;
    int first_offset  = -4;
    int last_offset   = 6;
    int served_seen;
    int ignored_seen;

    function new(gd_env env);
      super.new(env, "clear_fault_at_strobe");
    endfunction

    task clear_at(longint done_cycle);
      gd_apb_item item = new;
      item.write = 1;
      item.addr  = chain_reg(0, ChCmd);
      item.data  = CmdClearFault;
      item.strb  = 4'hf;
      access_at(item, done_cycle);
    endtask

    function bit sent_between(longint first, longint last);
      for (longint k = first; k <= last; k++)
      if (env.dac.history.exists(k) && env.dac.history[k][31:0] != 0) return 1;
      return 0;
    endfunction

    task expect_output(bit expected, longint first, longint last, string where);
      if (sent_between(first, last) != expected)
        report_error($sformatf(
                     "%s: chain 0 output %s in cycles %0d to %0d",
                     where,
                     expected ? "zero" : "sent",
                     first,
                     last
                     ));
    endtask

    // an overranged capture with OVR_LIMIT 1 faults chain 0 off probation
    task fault_chain(string where);
      bit [31:0] status;
      longint start;
      receiver.full_scale[0] = 1;
      observing(1, 16, 1);
      start = vif.cycle;
      do begin
        env.wait_cycles(200);
        read(chain_reg(0, ChStatus), status);
      end while (!status[2] && vif.cycle - start < 100000);
      stop_and_settle();
      receiver.full_scale[0] = 0;
      expect_bits(32'h0004_002e, 32'h0004_0004, {where, ", faulted"});
    endtask

    task trial(bit premuted, int offset);
      string where = $sformatf(
          "%s, w = t %s %0d",
          premuted ? "muted already" : "muted by the strobe",
          offset < 0 ? "-" : "+",
          offset < 0 ? -offset : offset
      );
      bit served = offset <= LastServed;
      longint strobe;

      // a refused rollback leaves RB_REFUSED set, then a swap of a judged bank on probation
      write_expect(chain_reg(0, ChCmd), CmdRollback, 0, "rollback without last-good");
      env.wait_cycles(20);
      expect_bits(32'h0004_0020, 32'h0004_0000, {where, ", refused rollback"});
      fault_chain(where);
      image(0);
      wait_ready(0);
      guard_limits(32'hffff_ffff, premuted ? 0 : 32'hffff, 32'hffff);
      strobe_at(vif.cycle + 20);
      env.wait_cycles(250);
      check_status_all({where, ", swapped in"});
      expect_bits(32'h0004_0d2e, premuted ? 32'h0004_050e : 32'h0004_050c, {where, ", on probation"
                  });

      // the strobe over the limit with the clear around it
      guard_limits(32'hffff_ffff, 0, 32'hffff);
      env.wait_cycles(200);
      strobe = vif.cycle + 40;
      fork
        strobe_at(strobe);
        clear_at(strobe + offset);
      join
      while (vif.cycle < strobe + 30) @(negedge vif.clk);
      expect_bits(32'h0004_002e, served ? 32'h0000_0022 : 32'h0004_0026, where);
      if (premuted && served) begin
        expect_output(0, strobe + offset - 4, strobe + offset + 2, {where, ", before the clear"});
        expect_output(1, strobe + offset + 3, strobe + 4, {where, ", between the clear and the mute"
                      });
      end
      if (!premuted) expect_output(1, strobe - 8, strobe + 4, {where, ", before the mute"});
      expect_output(0, premuted && !served ? strobe - 8 : strobe + 5, strobe + 20, {where, ", muted"
                    });
      if (served) served_seen++;
      else ignored_seen++;

      // the rollback takes effect at the strobe's own boundary, still muted
      while (vif.cycle < strobe + BoundaryAdvance + Latency + 40) @(negedge vif.clk);
      check_status_all({where, ", rolled back"});
      expect_bits(32'h0000_0d2a, 32'h0000_0902, {where, ", rolled back, muted"});

      // limits back, then a clear after the rollback is served
      guard_limits();
      strobe_at(vif.cycle + 50);
      env.wait_cycles(200);
      clear_mutes();
      env.wait_cycles(40);
      expect_bits(32'h0004_002e, 32'h0, {where, ", cleared after the rollback"});
    endtask

    task run();
      set_budget(2000000);
      observed_bring_up(1);
      write(chain_reg(0, ChCtrl), CtrlEnable | CtrlDpdEn | CtrlAdaptEn | CtrlCfrEn);
      for (int c = 1; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn);
      write(RegClipLevel, 32'h0800);
      commit_held();
      init_chains();
      single_strobe(10);
      env.wait_cycles(250);
      judge_chains(1);
      env.source.kind = gd_tx_source::SrcPeaky;
      env.wait_cycles(1000);

      if ($value$plusargs("CLEAR_OFFSET=%d", first_offset)) last_offset = first_offset;
      for (int premuted = 0; premuted < 2; premuted++)
        for (int offset = first_offset; offset <= last_offset; offset++) trial(premuted, offset);
      $display("%0d clears served, %0d ignored", served_seen, ignored_seen);

      env.source.kind = gd_tx_source::SrcPeaky;
      env.wait_cycles(2000);
      check_latency("end");
      finish_checks();
    endtask
  endclass

  // GUARD_MARGIN.FLOOR: the register field, then the stored code of an exact copy and a later E
  // from receiver noise on probation, failing with FLOOR 0 and passing with a FLOOR two
  // exponents above the noise. The noise code is found on observations off probation, which
  // store every E.
  class gd_guard_floor extends gd_guard_test;
    localparam int Noises[7] = '{16, 20, 24, 28, 32, 36, 40};
    localparam int CopyDelay = 6;
    int noise = -1;
    int copy_noise = -1;
    bit [4:0] floor_high;

    function new(gd_env env);
      super.new(env, "guard_floor");
    endfunction

    // Input 0 gets chain 0's output from the DAC history, CopyDelay cycles late, with uniform
    // noise of copy_noise LSB (none when negative). It drives after the receivers of the
    // environment, because the ring of gd_obs_receiver reads zero in every other block of
    // 128 cycles.
    task copy_receiver();
      forever begin
        longint source;
        @(negedge vif.clk);
        #0;
        #0;
        source = vif.cycle - CopyDelay + 1;
        if (vif.m_obs_en_s[0] === 1'b1 && vif.m_obs_sel_s[5:0] == 6'd0 && env.dac.history.exists(
                source
            )) begin
          int i = sample_i(env.dac.history[source][31:0]);
          int q = sample_q(env.dac.history[source][31:0]);
          if (copy_noise > 0) begin
            i += int'($urandom_range(0, 2 * copy_noise)) - copy_noise;
            q += int'($urandom_range(0, 2 * copy_noise)) - copy_noise;
          end
          vif.s_obs_data[31:0] = pack_iq(gd_tx_source::clip16(i), gd_tx_source::clip16(q));
        end
      end
    endtask

    task register_field();
      read_expect(RegGuardMargin, 32'h0000_0060, 32'h0000_ffff, "GUARD_MARGIN reset");
      write(RegGuardMargin, 32'h0000_a5c3);
      read_expect(RegGuardMargin, 32'h0000_05c3, 32'h0000_ffff, "GUARD_MARGIN both fields");
      write(RegGuardMargin, 32'h0000_0700, 4'b0010);
      read_expect(RegGuardMargin, 32'h0000_07c3, 32'h0000_ffff, "GUARD_MARGIN.FLOOR byte");
      write(RegGuardMargin, 32'h0000_0011, 4'b0001);
      read_expect(RegGuardMargin, 32'h0000_0711, 32'h0000_ffff, "GUARD_MARGIN.MARGIN byte");
      write(RegGuardMargin, 32'h0000_0060);
      read_expect(RegGuardMargin, 32'h0000_0060, 32'h0000_ffff, "GUARD_MARGIN restored");
    endtask

    // Observations of chain 0 with the noise given (negative for none) until one completes, or
    // with on_probation until its verdict shows, then the loop's outcome handed to the model.
    // CH_ERR is read at once for a verdict, because a chain that passes is picked again and
    // its next observation stores a new E.
    task observe(int level, bit on_probation, output bit [31:0] error_metric);
      bit [31:0] counts, status;
      longint start;
      write(chain_reg(0, ChObs), 0);
      copy_noise = level;
      observing(1);
      start = vif.cycle;
      do begin
        env.wait_cycles(200);
        read(chain_reg(0, ChObs), counts);
        read(chain_reg(0, ChStatus), status);
      end while ((on_probation ? !(status[11] || status[5]) : counts[15:0] == 0) &&
                 vif.cycle - start < 300000);
      if (on_probation) read(chain_reg(0, ChErr), error_metric);
      if (counts[15:0] == 0)
        report_error($sformatf("no completed observation of chain 0, CH_OBS 0x%08h", counts));

      // a chain picked again keeps the noise to the end of its capture
      stop_and_settle(on_probation && status[5]);
      copy_noise = -1;
      if (!on_probation) read(chain_reg(0, ChErr), error_metric);
      $display("cycle %0d: noise %0d, CH_ERR stored 0x%04h last 0x%04h, CH_STATUS 0x%08h",
               vif.cycle, level, error_metric[15:0], error_metric[31:16], status);
    endtask

    // E of the last capture of input 0 as the DMA exports it, at the best of the 128 lags
    task exported_metric();
      localparam int Beats = 5153;
      localparam bit [31:0] Address = 32'h0200_0000;
      bit [31:0] earlier, later;
      real best = -1.0;
      int best_lag;
      longint base = longint'(Address >> 4);
      longint start;
      for (int k = 0; k < Beats; k++) env.axi.mem.delete(base + k);
      read(RegDmaStatus, earlier);
      write(RegDmaAddr, Address);
      write(RegDmaLen, 16 * Beats);
      write_expect(RegDmaCmd, 32'h0000_0002, 0, "capture export");
      start = vif.cycle;
      do
        read(RegDmaStatus, later);
      while ((later[31:24] == earlier[31:24] || later[8]) && vif.cycle - start < 200000);
      for (int lag = -64; lag < 64; lag++) begin
        real syx_i = 0.0, syx_q = 0.0, syy = 0.0, sxx = 0.0, ratio;
        for (int n = 128; n < 3968; n++) begin
          bit [31:0] x = env.axi.mem[base+n][31:0];
          bit [31:0] y = env.axi.mem[base+4096+(n+lag)/4][32*((n+lag)%4)+:32];
          real xi = real'(sample_i(x)), xq = real'(sample_q(x));
          real yi = real'(sample_i(y)), yq = real'(sample_q(y));
          syx_i += yi * xi + yq * xq;
          syx_q += yq * xi - yi * xq;
          syy += yi * yi + yq * yq;
          sxx += xi * xi + xq * xq;
        end
        ratio = (syx_i * syx_i + syx_q * syx_q) / (syy * sxx + 1.0);
        if (ratio > best) begin
          best = ratio;
          best_lag = lag;
        end
      end
      $display("capture export: E %0.1f LSB at lag %0d from the exported streams",
               (1.0 - best) * 65536.0, best_lag);

    endtask

    // The clean copy leaves only the error of the delay estimate and the interpolation in E, and
    // the noise is the first whose code is more than four times the clean copy's value, so a
    // stored clean code fails it at the reset margin with FLOOR 0.
    task calibrate();
      bit [31:0] error_metric;
      bit [15:0] clean;
      observe(-1, 0, error_metric);
      clean = error_metric[31:16];
      exported_metric();
      foreach (Noises[k]) begin
        observe(Noises[k], 0, error_metric);
        if (error_value(error_metric[31:16]) > 4.0 * error_value(clean)) begin
          noise = Noises[k];
          floor_high = error_metric[31:27] > 5'd29 ? 5'd31 : error_metric[31:27] + 5'd2;
          break;
        end
      end
      if (noise < 0) report_error("no receiver noise gave four times the code of the clean copy");
      $display("receiver noise %0d chosen, FLOOR %0d for the passing verdict", noise, floor_high);
    endtask

    // The set on probation must keep the output a copy of the input, or E measures its
    // distortion, so the image is the identity set.
    task identity_image();
      set.identity();
      image_count++;
      install_image(0, set, 32'h0100_0000 + 32'(image_count % 4000) * 32'h400);
    endtask

    // the code of the clean copy stored, then a swap on probation and an observation with noise
    task verdict(bit [4:0] floor_value);
      bit [31:0] error_metric, updates;
      bit [15:0] stored;
      bit fails;
      string where = $sformatf("FLOOR %0d", floor_value);
      observe(-1, 0, error_metric);
      stored = error_metric[15:0];
      identity_image();
      single_strobe(10);
      env.wait_cycles(250);
      check_status_all({where, ", swapped in"});
      expect_bits(32'h0000_0d28, 32'h0000_0508, {where, ", on probation"});
      read(chain_reg(0, ChUpdates), updates);

      write(RegGuardMargin, {19'd0, floor_value, 8'h60});
      observe(noise, 1, error_metric);
      fails = gd_model_verdict_fails(int'(stored), int'(error_metric[31:16])) != 0;
      if (fails != (floor_value == 0))
        report_error($sformatf(
                     "%s: CH_ERR 0x%08h, the verdict on it is %s, which the set-up meant to avoid",
                     where,
                     error_metric,
                     fails ? "a failure" : "a pass"
                     ));
      if (fails) begin
        expect_bits(32'h0000_0838, 32'h0000_0030, {where, ", failed, in flight to the boundary"},
                    0);
        if (error_metric[15:0] != stored)
          report_error($sformatf(
                       "%s: stored code 0x%04h after a failed verdict, 0x%04h before it",
                       where,
                       error_metric[15:0],
                       stored
                       ));
      end else begin
        expect_bits(32'h0000_0828, 32'h0000_0800, {where, ", passed, judged"});
        if (error_metric[15:0] != error_metric[31:16])
          report_error($sformatf(
                       "%s: stored code 0x%04h after a passed verdict on 0x%04h",
                       where,
                       error_metric[15:0],
                       error_metric[31:16]
                       ));
      end

      single_strobe(10);
      env.wait_cycles(250);
      check_status_all({where, ", at the boundary"});
      read_expect(chain_reg(0, ChUpdates), updates + (fails ? 32'h0001_0000 : 32'h0), '1, {
                  where, ", CH_UPDATES"});
      write(RegGuardMargin, 32'h0000_0060);
    endtask

    task run();
      set_budget(3000000);
      observed_bring_up(1);
      fork
        copy_receiver();
      join_none
      register_field();
      write(chain_reg(0, ChCtrl), CtrlEnable | CtrlDpdEn | CtrlAdaptEn);
      for (int c = 1; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn);
      commit_held();
      init_chains();
      single_strobe(10);
      env.wait_cycles(250);

      calibrate();
      if (noise >= 0) begin
        verdict(0);
        verdict(floor_high);
      end
      check_latency("end");
      finish_checks();
    endtask
  endclass

  // Chain 0 runs in DPD bypass, so it is never on probation and the limits alone decide its
  // mute. GUARD_CLIP_LIMIT written in t, t + 1 and t + 2 around a strobe in
  // cycle t, IRQ_STATUS read set up in t + 5 and t + 6, a strobe over the limit of a chain muted
  // already after a W1C of FAULT, and CH_CMD.CLEAR_FAULT completing from t - 2 to t + 4 while
  // the chain is muted. +LIMIT=power runs the limit writes of GUARD_PWR_LIMIT alone, which
  // mute every chain, and +LIMIT=sat those of GUARD_SAT_LIMIT alone, with a gain of 2 on chain
  // 0. The testbench compares every output and read with the model, and the slot closed by
  // each timed strobe over the clip limit must hold a clip in the model.
  class gd_guard_fault_edges extends gd_guard_test;
    localparam int MuteDelay = 4;
    localparam int FaultDelay = 6;
    localparam int LastServed = 1;
    localparam int PowerLastServed = 2;
    localparam bit [31:0] ClipLevel = 32'h0100;

    function new(gd_env env);
      super.new(env, "guard_fault_edges");
    endfunction

    function bit sent_between(longint first, longint last);
      for (longint k = first; k <= last; k++)
      if (env.dac.history.exists(k) && env.dac.history[k][31:0] != 0) return 1;
      return 0;
    endfunction

    task expect_output(bit sent, longint first, longint last, string where);
      if (sent_between(first, last) != sent)
        report_error($sformatf(
                     "%s: chain 0 output %s in cycles %0d to %0d, expected %s",
                     where,
                     sent ? "zero" : "sent",
                     first,
                     last,
                     sent ? "sent" : "zero"
                     ));
    endtask

    task write_at(bit [15:0] addr, bit [31:0] data, longint done_cycle);
      gd_apb_item item = new;
      item.write = 1;
      item.addr  = addr;
      item.data  = data;
      item.strb  = 4'hf;
      access_at(item, done_cycle);
    endtask

    task fault_read_at(longint setup_cycle, bit expected, string where);
      gd_apb_item item = new;
      item.write = 0;
      item.addr = RegIrqStatus;
      item.start_cycle = setup_cycle;
      env.apb.transfer(item);
      if (item.setup_cycle != setup_cycle)
        report_error($sformatf(
                     "%s: IRQ_STATUS read set up in cycle %0d, wanted %0d",
                     where,
                     item.setup_cycle,
                     setup_cycle
                     ));
      if (item.rdata[0] != expected)
        report_error($sformatf(
                     "%s: IRQ_STATUS 0x%08h read from cycle %0d, FAULT expected %b",
                     where,
                     item.rdata,
                     item.setup_cycle,
                     expected
                     ));
    endtask

    task wait_until(longint cycle);
      while (vif.cycle < cycle) @(negedge vif.clk);
    endtask

    task expect_clipped(string where);
      if (gd_model_guard_count(0, SlotClip) == 0)
        report_error({where, ": the clip count of chain 0 is zero in the slot"});
    endtask

    // The slot that a timed strobe closes must clip, and one of the peaky source as short as
    // the wait after mute_now need not, so it is made as long as in fault_timing.
    task long_slot();
      env.wait_cycles(300);
    endtask

    // every mute cleared, FAULT cleared and the slot counts of the clear limits in place
    task restore();
      guard_limits();
      strobe_at(vif.cycle + 20);
      env.wait_cycles(40);
      clear_mutes();
      env.wait_cycles(40);
    endtask

    // A short slot of the peaky source need not clip, so the strobe is repeated on a longer
    // slot until one does.
    task mute_now(bit [31:0] clip);
      guard_limits(32'hffff_ffff, clip, 32'hffff);
      for (int attempt = 0; attempt < 8 && !gd_model_muted(0); attempt++) begin
        env.wait_cycles(100 + 400 * attempt);
        strobe_at(vif.cycle + 20);
        env.wait_cycles(40);
      end
      if (!gd_model_muted(0)) report_error("chain 0 not muted in the model, no slot clipped");
      write(RegIrqStatus, 32'h1);
      env.wait_cycles(100);
    endtask

    // a limit written in t + offset decides the strobe in t only up to t + last_served
    task limit_trial(string name, bit [15:0] addr, bit [31:0] quiet, bit [31:0] tight, int offset,
                     int which = SlotClip, int last_served = LastServed);
      longint strobe;
      for (int to_tight = 0; to_tight < 2; to_tight++) begin
        string where = $sformatf(
            "%s %s written in t + %0d", name, to_tight ? "tightened" : "relaxed", offset
        );
        bit over = to_tight ? offset <= last_served : offset > last_served;
        write(addr, to_tight ? quiet : tight);
        env.wait_cycles(300);
        strobe = vif.cycle + 40;
        fork
          strobe_at(strobe);
          write_at(addr, to_tight ? tight : quiet, strobe + offset);
        join
        wait_until(strobe + 30);
        if (gd_model_guard_count(0, which) == 0)
          report_error({where, ": the count of chain 0 is zero in the slot"});
        expect_output(1, strobe - 8, strobe + MuteDelay, {where, ", before the mute"});
        expect_output(!over, strobe + MuteDelay + 1, strobe + 30, where);
        check_fault_registers(where);

        // the write applies from the next strobe
        env.wait_cycles(300);
        if (!over) begin
          strobe = vif.cycle + 20;
          strobe_at(strobe);
          wait_until(strobe + 30);
          expect_output(!to_tight, strobe + MuteDelay + 1, strobe + 30, {where, ", next strobe"});
        end
        restore();
      end
    endtask

    task check_fault_registers(string where);
      bit [31:0] data;
      read(RegIrqStatus, data);
      read(RegFaultLo, data);
      check_status_all(where);
    endtask

    // FAULT reads 0 in a read set up in t + 5 and 1 in one set up in t + 6
    task fault_timing(int setup_offset);
      string  where = $sformatf("IRQ_STATUS set up in t + %0d", setup_offset);
      longint strobe;
      guard_limits(32'hffff_ffff, 0, 32'hffff);
      env.wait_cycles(300);
      strobe = vif.cycle + 40;
      fork
        strobe_at(strobe);
        fault_read_at(strobe + setup_offset, setup_offset >= FaultDelay, where);
      join
      wait_until(strobe + 30);
      expect_clipped(where);
      expect_output(0, strobe + MuteDelay + 1, strobe + 30, where);
      restore();
    endtask

    // a strobe over the limit of a chain muted already, with FAULT cleared by W1C
    task muted_already();
      string  where = "strobe over the limit, muted already";
      longint strobe;
      mute_now(0);
      long_slot();
      strobe = vif.cycle + 40;
      strobe_at(strobe);
      wait_until(strobe + 30);
      expect_clipped(where);
      fault_read_at(vif.cycle + 2, 0, where);
      expect_output(0, strobe - 30, strobe + 30, where);
      check_fault_registers(where);
      restore();
    endtask

    // CH_CMD.CLEAR_FAULT in cycle w = t + offset of a chain muted already
    task clear_trial(int offset);
      string where = $sformatf(
          "clear in t %s %0d", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset
      );
      bit served = offset <= LastServed;
      longint strobe, written;
      mute_now(0);
      long_slot();
      strobe  = vif.cycle + 40;
      written = strobe + offset;
      fork
        strobe_at(strobe);
        write_at(chain_reg(0, ChCmd), CmdClearFault, written);
      join
      wait_until(strobe + 40);
      expect_clipped(where);
      expect_output(0, strobe - 30, written + 2, {where, ", before the clear"});
      if (served) begin
        expect_output(1, written + 3, strobe + MuteDelay, {where, ", between the clear and the mute"
                      });
        expect_output(0, strobe + MuteDelay + 1, strobe + 40, {where, ", muted again"});
      end else expect_output(1, written + 3, strobe + 40, {where, ", after the clear"});
      fault_read_at(vif.cycle + 2, served, where);
      check_fault_registers(where);
      restore();
    endtask

    task run();
      string limit = "clip";
      void'($value$plusargs("LIMIT=%s", limit));
      set_budget(1500000);
      bring_up();
      start_monitors();
      gd_model_guard_checks(GuardFaults);
      env.source.kind = gd_tx_source::SrcPeaky;
      write(chain_reg(0, ChCtrl), CtrlEnable | CtrlCfrEn);
      for (int c = 1; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable);
      write(RegClipLevel, ClipLevel);
      commit_held();
      env.wait_cycles(1000);

      if (limit == "power") begin
        for (int offset = 0; offset <= PowerLastServed + 1; offset++)
        limit_trial("GUARD_PWR_LIMIT", RegGuardPwrLimit, 32'hffff_ffff, 0, offset, SlotPower,
                    PowerLastServed);
      end else if (limit == "sat") begin
        set.identity();
        set.coef_i[0] = 32'h0200_0000;
        install_image(0, set, 32'h0100_0000);
        single_strobe(10);
        env.wait_cycles(250);
        env.source.make_ofdm(24, 10000.0);
        write(chain_reg(0, ChCtrl), CtrlEnable | CtrlDpdEn);
        commit_held();
        env.wait_cycles(1000);
        for (int offset = 0; offset <= 2; offset++)
        limit_trial("GUARD_SAT_LIMIT", RegGuardSatLimit, 32'hffff, 0, offset, SlotSat);
      end else begin
        for (int offset = 0; offset <= 2; offset++)
        limit_trial("GUARD_CLIP_LIMIT", RegGuardClipLimit, 32'hffff, 0, offset);
        fault_timing(FaultDelay - 1);
        fault_timing(FaultDelay);
        muted_already();
        for (int offset = -2; offset <= 4; offset++) clear_trial(offset);
      end

      check_latency("end");
      finish_checks();
    endtask
  endclass

  function automatic gd_test gd_make_guard_test(string name, gd_env env);
    case (name)
      "clear_fault_at_strobe": begin
        gd_clear_fault_at_strobe test = new(env);
        return test;
      end
      "guard_floor": begin
        gd_guard_floor test = new(env);
        return test;
      end
      "guard_fault_edges": begin
        gd_guard_fault_edges test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
