package gd_shape_tests_pkg;
  import gd_tb_pkg::*;
  import gd_top_tests_pkg::*;

  localparam int SynthCycles = 272;
  localparam int Carriers = 4;

  class gd_shape_test extends gd_test;
    gd_cfr_settings settings = new;

    function new(gd_env env, string name);
      super.new(env, name);
      env.apb.commit_timeout = 2 * SynthCycles;
    endfunction

    function bit [15:0] car_reg(int carrier, bit [15:0] offset);
      return offset + 16'(CarStride * carrier);
    endfunction

    task write_at(bit [15:0] addr, bit [31:0] data, longint setup, output longint done,
                  output bit slverr);
      gd_apb_item item;
      transfer_at(1, addr, data, setup, item);
      done   = item.done_cycle;
      slverr = item.slverr;
    endtask

    task commit_at(longint setup, output longint done);
      bit slverr;
      generation++;
      write_at(RegCommit, {16'd0, generation}, setup, done, slverr);
      if (slverr) report_error("COMMIT refused");
    endtask

    function longint strobe_ahead(int margin);
      longint s = env.radio.next_strobe;
      while (s - vif.cycle < margin) s += env.radio.period;
      return s;
    endfunction

    // random carriers, the count given enabled, CFR_SHAPE last
    task write_carriers(int count, bit enable_shape);
      bit [3:0] enabled = '0;
      while ($countones(enabled) < count) enabled[$urandom_range(0, Carriers-1)] = 1'b1;
      for (int k = 0; k < Carriers; k++) begin
        bit [31:0] weight = {16'($urandom_range(0, 16'hffff)), 16'($urandom_range(0, 16'hffff))};
        if ($urandom_range(0, 3) == 0)
          weight = $urandom_range(0, 1) ? 32'h8000_8000 : 32'h2000_8000;
        write_expect(car_reg(k, RegCarCtrl), {27'd0, 1'($urandom_range(0, 1)), 3'd0, enabled[k]}, 0,
                     "CAR_CTRL");
        write_expect(car_reg(k, RegCarFreq), 32'($urandom_range(0, 24'hffffff)), 0, "CAR_FREQ");
        write_expect(car_reg(k, RegCarWeight), weight, 0, "CAR_WEIGHT");
      end
      write_expect(RegCfrShape, {31'd0, enable_shape}, 0, "CFR_SHAPE");
    endtask

    task wait_stale_clear(int limit = 2 * SynthCycles);
      bit [31:0] status;
      longint start = vif.cycle;
      do begin
        read(RegCommitStatus, status);
        if (vif.cycle - start > limit) begin
          report_error($sformatf("PULSE_STALE still set %0d cycles on", vif.cycle - start));
          return;
        end
      end while (status[CommitStale]);
    endtask

    // every tap of the shadow complex tables against the model's synthesis
    task check_cpulse(string where);
      bit [31:0] data;
      int mismatches = 0;
      for (int stage = 0; stage < 2; stage++)
        for (int j = 0; j < 33; j++) begin
          bit [31:0] expected = gd_model_cpulse(stage, j);
          read((stage == 0 ? RegCpulse1 : RegCpulse2) + 16'(4 * j), data);
          if (data != expected && mismatches++ < 4)
            report_error(
                $sformatf(
                "%s: CPULSE%0d[%0d] 0x%08h, expected 0x%08h", where, stage + 1, j, data, expected));
        end
    endtask

    // CH_CANCEL1 and CH_CANCEL2 of every chain; the scoreboard compares each read
    int energy_reads;
    task read_cancel();
      bit [31:0] data;
      for (int c = 0; c < Chains; c++) begin
        read(chain_reg(c, ChCancel1), data);
        if (data != 0) energy_reads++;
        read(chain_reg(c, ChCancel2), data);
        if (data != 0) energy_reads++;
      end
    endtask
  endclass

  // one carrier at offset 0 with weight 1.0 and prototype s against the real pulse of stage s
  class gd_test_shape_identity extends gd_shape_test;
    localparam int PatternLength = 400;
    bit [31:0] pattern[Chains][PatternLength];

    function new(gd_env env);
      super.new(env, "shape_identity");
    endfunction

    function void draw_pattern();
      for (int c = 0; c < Chains; c++)
      for (int n = 0; n < PatternLength; n++) begin
        int  magnitude = $urandom_range(0, 9000);
        real angle = 6.283185307 * real'($urandom_range(0, 999)) / 1000.0;
        if ($urandom_range(0, 9) == 0) magnitude = $urandom_range(14000, 32000);
        pattern[c][n] = pack_iq(int'(magnitude * $cos(angle)), int'(magnitude * $sin(angle)));
      end
    endfunction

    // the pattern sent from the cycle given, and the output that follows it
    task send_pattern(longint base, output bit [32*Chains-1:0] seen[PatternLength + 64]);
      for (int n = 0; n < PatternLength; n++)
        for (int c = 0; c < Chains; c++) env.source.inject(base + n, c, pattern[c][n]);
      env.wait_cycles(int'(base - vif.cycle) + PatternLength + Latency + 80);
      for (int n = 0; n < PatternLength + 64; n++) seen[n] = env.dac.history[base+Latency+n-32];
    endtask

    task stage_case(int stage);
      bit [32*Chains-1:0] real_out[PatternLength + 64];
      bit [32*Chains-1:0] shaped_out[PatternLength + 64];
      int pulse[33];
      int differing = 0;
      int cancelled = 0;

      // the other stage's threshold at full scale, so only this stage cancels
      if (!settings.randomize()) report_error("randomize of CFR settings failed");
      settings.thr1 = stage == 0 ? 16'($urandom_range(16'h2000, 16'h3800)) : 16'h7fff;
      settings.thr2 = stage == 1 ? 16'($urandom_range(16'h2000, 16'h3800)) : 16'h7fff;
      settings.clip = 16'h7fff;
      set_cfr(settings);
      pulse = stage == 0 ? settings.pulse1 : settings.pulse2;
      write_expect(RegCfrShape, 0, 0, "CFR_SHAPE off");
      commit_held();
      draw_pattern();
      send_pattern(vif.cycle + 20, real_out);

      // disabled carriers with random settings must add nothing
      for (int k = 1; k < Carriers; k++) begin
        write(car_reg(k, RegCarCtrl), {27'd0, 1'($urandom_range(0, 1)), 4'd0});
        write(car_reg(k, RegCarFreq), $urandom);
        write(car_reg(k, RegCarWeight), $urandom);
      end
      write(car_reg(0, RegCarCtrl), {27'd0, 1'(stage), 4'd1});
      write(car_reg(0, RegCarFreq), 0);
      write(car_reg(0, RegCarWeight), 32'h8000_8000);
      write(RegCfrShape, 1);
      wait_stale_clear();
      for (int j = 0; j < 33; j++)
        read_expect((stage == 0 ? RegCpulse1 : RegCpulse2) + 16'(4 * j), {16'd0, 16'(pulse[j])}, '1,
                    "identity tap");
      check_cpulse("identity");
      commit_held();
      send_pattern(vif.cycle + 20, shaped_out);

      foreach (real_out[n])
        if (real_out[n] !== shaped_out[n] && differing++ < 4)
          report_error($sformatf(
                       "stage %0d: output %0d of the pattern 0x%0h with the real pulse, 0x%0h with one carrier",
                       stage + 1,
                       n - 32,
                       real_out[n],
                       shaped_out[n]
                       ));

      // the pattern must have been cancelled at all, or the comparison proves nothing
      foreach (pattern[c, n]) if (real_out[n+32][32*c+:32] != pattern[c][n]) cancelled++;
      $display(
          "stage %0d: %0d of %0d output cycles differ between the real and the shaped pulse, %0d samples cancelled",
          stage + 1, differing, PatternLength + 64, cancelled);
      if (cancelled == 0)
        report_error($sformatf("stage %0d: no sample of the pattern was changed", stage + 1));
    endtask

    task run();
      set_budget(60000);
      bring_up();
      for (int c = 0; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable | CtrlCfrEn);
      stage_case(0);
      stage_case(1);
      check_counters_quiet();
    endtask
  endclass

  // COMMIT against the strobe and the synthesis, refused writes while pending, restarts
  class gd_test_shape_commit extends gd_shape_test;
    localparam int StaleReads[3] = '{2, SynthCycles, SynthCycles + 2};

    function new(gd_env env);
      super.new(env, "shape_commit");
    endfunction

    task expect_status(string where, bit [15:0] gen, bit pending);
      bit [31:0] status;
      read(RegCommitStatus, status);
      if (status[15:0] != gen || status[16] != pending)
        report_error($sformatf(
                     "%s: COMMIT_STATUS 0x%08h, expected generation %0d and pending %0d",
                     where,
                     status,
                     gen,
                     pending
                     ));
    endtask

    // carriers committed by a COMMIT completing in the strobe cycle, then one cycle before
    task commit_in_strobe_cycle();
      longint s, done;
      write_carriers($urandom_range(1, Carriers), 1);
      wait_stale_clear();
      check_cpulse("before the commit in the strobe cycle");
      s = strobe_ahead(40);
      commit_at(s - 1, done);
      if (done != s) report_error($sformatf("COMMIT completed in %0d, wanted %0d", done, s));
      env.wait_cycles(30);
      expect_status("COMMIT in the strobe cycle", generation - 1, 1);
      wait_pending_clear();
      expect_status("COMMIT in the strobe cycle, next strobe", generation, 0);

      write_carriers($urandom_range(1, Carriers), 1);
      wait_stale_clear();
      s = strobe_ahead(40);
      commit_at(s - 2, done);
      if (done != s - 1)
        report_error($sformatf("COMMIT completed in %0d, wanted %0d", done, s - 1));
      env.wait_cycles(30);
      expect_status("COMMIT one cycle before the strobe", generation, 1);
      wait_pending_clear();
    endtask

    // a weight written, COMMIT set up in the next cycle, a strobe while the synthesis runs
    task commit_during_synthesis();
      longint s, w, done;
      bit slverr;
      write_carriers($urandom_range(1, Carriers), 1);
      wait_stale_clear();
      s = strobe_ahead(200);
      write_at(car_reg($urandom_range(0, Carriers - 1), RegCarWeight), $urandom, s - 101, w,
               slverr);
      if (slverr) report_error("CAR_WEIGHT refused");
      commit_at(w + 1, done);
      if (done != w + SynthCycles + 2)
        report_error($sformatf(
                     "COMMIT set up in cycle %0d after the write completed in %0d: completed in %0d, expected %0d",
                     w + 1,
                     w,
                     done,
                     w + SynthCycles + 2
                     ));
      if (env.radio.last_strobe < s) report_error("no strobe during the synthesis");
      expect_status("COMMIT held over a strobe", generation - 1, 1);
      check_cpulse("after the held COMMIT");
      wait_pending_clear();
      expect_status("held COMMIT applied", generation, 0);
    endtask

    // every shaping setting refused while pending, and no synthesis started by a refusal
    task writes_while_pending();
      bit [15:0] addr[$];
      bit [31:0] status;
      longint done;
      addr.push_back(RegCfrShape);
      for (int k = 0; k < Carriers; k++) begin
        addr.push_back(car_reg(k, RegCarCtrl));
        addr.push_back(car_reg(k, RegCarFreq));
        addr.push_back(car_reg(k, RegCarWeight));
      end
      write_carriers($urandom_range(0, Carriers), 1);
      wait_stale_clear();

      // right after a strobe, so that pending outlasts every write below
      wait_strobe();
      commit_at(-1, done);
      foreach (addr[n]) begin
        bit [31:0] data;
        read(addr[n], data);
        write_expect(addr[n], ~data, 1, "shaping setting while pending");
        read_expect(addr[n], data, '1, "shaping setting after a refused write");
      end
      write_expect(RegPulse1, $urandom, 1, "pulse tap while pending");
      read(RegCommitStatus, status);
      if (status[CommitStale]) report_error("PULSE_STALE set by a refused write");
      wait_pending_clear();
    endtask

    // a second write restarts the synthesis, and clearing EN ends it at once
    task restart();
      longint w1, w2, done;
      bit slverr;
      write_carriers($urandom_range(1, Carriers), 1);
      wait_stale_clear();
      write_at(car_reg(0, RegCarFreq), $urandom, -1, w1, slverr);
      write_at(car_reg(1, RegCarCtrl), 32'h11, w1 + 100, w2, slverr);
      commit_at(w2 + 1, done);
      if (done != w2 + SynthCycles + 2)
        report_error($sformatf(
                     "restarted synthesis: COMMIT completed %0d cycles after the second write, expected %0d",
                     done - w2,
                     SynthCycles + 2
                     ));
      check_cpulse("after a restart");
      wait_pending_clear();

      write_at(car_reg(2, RegCarWeight), $urandom, -1, w1, slverr);
      write_at(RegCfrShape, 0, w1 + 50, w2, slverr);
      commit_at(w2 + 1, done);
      if (done != w2 + 2)
        report_error($sformatf(
                     "COMMIT after EN was cleared during a synthesis completed %0d cycles after its setup",
                     done - w2 - 1
                     ));
      wait_pending_clear();
      write(RegCfrShape, 1);
      wait_stale_clear();
      check_cpulse("after an abandoned synthesis");
    endtask

    // PULSE_STALE read completing in the second cycle after the write, in its last set cycle
    // and two cycles after that, so that setup and completion see the same value
    task stale_edges();
      longint w, done;
      bit slverr;
      bit [31:0] status;
      gd_apb_item item;
      write_at(car_reg($urandom_range(0, Carriers - 1), RegCarFreq), $urandom, -1, w, slverr);
      foreach (StaleReads[n]) begin
        transfer_at(0, RegCommitStatus, 0, w + StaleReads[n] - 1, item);
        done   = item.done_cycle;
        status = item.rdata;
        if (status[CommitStale] != (StaleReads[n] <= SynthCycles))
          report_error($sformatf(
                       "PULSE_STALE %0d in cycle w + %0d after a write in cycle w",
                       status[CommitStale],
                       done - w
                       ));
      end
    endtask

    task run();
      set_budget(200000);
      bring_up_strobes(1100, 200);
      env.source.make_ofdm(24, 5000.0);
      env.source.kind = gd_tx_source::SrcPeaky;
      env.source.peak_per_mille = 8;
      apply_cfr(settings);
      commit_and_wait();
      repeat (2) begin
        commit_in_strobe_cycle();
        commit_during_synthesis();
        writes_while_pending();
        restart();
        stale_edges();
      end
      check_counters_quiet();
    endtask
  endclass

  // random carriers and CFR_SHAPE on and off, committed under traffic with the radio running
  class gd_test_shape_random extends gd_shape_test;
    int rounds = 8;

    function new(gd_env env);
      super.new(env, "shape_random");
    endfunction

    task run();
      set_budget(300000);
      bring_up_strobes(1500, 100);
      env.source.make_ofdm(24, 6000.0);
      env.source.kind = gd_tx_source::SrcPeaky;
      env.source.peak_per_mille = 10;
      for (int round = 0; round < rounds; round++) begin
        // every carrier count with the shape on, and the shape off in every third round
        int count = round % (Carriers + 1);
        bit shape_on = round % 3 != 2;
        apply_cfr(settings);
        write_carriers(count, shape_on);
        commit();

        // clearing EN abandons the synthesis and leaves the shadow table undefined
        if (shape_on && round % 2 == 1) check_cpulse("while the commit waits");
        wait_pending_clear();
        env.source.noise  = $urandom_range(50, 2000);
        env.source.bursts = $urandom_range(0, 1);

        // reads on both sides of the cycles in which the slot sums change
        wait_strobe();
        env.wait_cycles($urandom_range(30, 40));
        repeat (3) read_cancel();
        wait_strobe();
        env.wait_cycles($urandom_range(70, 80));
        repeat (3) read_cancel();
        if (round == 2) check_latency("shape off");
      end
      check_latency("shape on");
      if (energy_reads == 0) report_error("every CH_CANCEL read was 0");
      check_counters_quiet();
    endtask
  endclass

  // one peak per chain at offsets around B and the blackout edges of a commit boundary that
  // brings new complex pulses or switches the shape
  class gd_test_shape_boundary extends gd_shape_test;
    localparam int Offsets[15] = '{-40, -33, -32, -31, -30, -2, -1, 0, 1, 2, 30, 31, 32, 33, 40};

    function new(gd_env env);
      super.new(env, "shape_boundary");
    endfunction

    task run();
      set_budget(400000);
      bring_up_strobes(420, 100);
      env.source.kind = gd_tx_source::SrcRandom;
      env.source.amplitude = 1200;
      for (int c = 0; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable | CtrlCfrEn);
      for (int stage = 0; stage < 2; stage++) begin
        foreach (Offsets[n]) begin
          longint boundary;
          wait_pending_clear();
          if (!settings.randomize()) report_error("randomize of CFR settings failed");
          settings.thr1 = stage == 0 ? 16'($urandom_range(16'h1000, 16'h3000)) : 16'h7fff;
          settings.thr2 = stage == 1 ? 16'($urandom_range(16'h1000, 16'h3000)) : 16'h7fff;
          set_cfr(settings);
          write_carriers($urandom_range(1, Carriers), 1'($urandom_range(0, 3) != 0));
          wait_stale_clear();
          if (env.radio.next_strobe - vif.cycle < 60) wait_strobe();
          commit();
          boundary = env.radio.next_strobe + BoundaryAdvance;
          for (int c = 0; c < Chains; c++) begin
            int  magnitude = $urandom_range(14000, 30000);
            real angle = 6.283185307 * real'($urandom_range(0, 999)) / 1000.0;
            env.source.inject(boundary + Offsets[n], c, pack_iq(
                              int'(magnitude * $cos(angle)), int'(magnitude * $sin(angle))));
          end
        end
      end
      wait_pending_clear();
      env.wait_cycles(400);
      check_counters_quiet();
    endtask
  endclass

  function automatic gd_test gd_make_shape_test(string name, gd_env env);
    case (name)
      "shape_identity": begin
        gd_test_shape_identity test = new(env);
        return test;
      end
      "shape_commit": begin
        gd_test_shape_commit test = new(env);
        return test;
      end
      "shape_boundary": begin
        gd_test_shape_boundary test = new(env);
        return test;
      end
      "shape_random": begin
        gd_test_shape_random test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
