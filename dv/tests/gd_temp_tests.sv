package gd_temp_tests_pkg;
  import gd_tb_pkg::*;
  import gd_top_tests_pkg::*;
  import gd_stress_tests_pkg::*;

  localparam int Points = 8;
  localparam int ExportBeats = 161;
  localparam int KindTableLoad = 4;
  localparam int KindTableExport = 5;
  localparam bit [31:0] TableBase = 32'h0040_0000;
  localparam bit [31:0] ExportBase = 32'h0080_0000;
  localparam bit [31:0] BoundReset = 32'h0800_0000;

  class gd_temp_test extends gd_stress_test;
    int grid_base = -320;
    int grid_step = 7;
    int hyst = 16;
    bit [31:0] next_table = TableBase;
    gd_coef_set set = new;

    function new(gd_env env, string name);
      super.new(env, name);
      if (env.temp == null) env.temp = new(env.vif);
    endfunction

    task bring_up(int reset_cycles = 4);
      env.temp.idle();
      fork
        env.temp.run();
      join_none
      super.bring_up(reset_cycles);
    endtask

    function int grid_point(int k);
      return grid_base + (k << grid_step);
    endfunction

    function bit [31:0] table_address();
      bit [31:0] addr = next_table;
      next_table += 32'h200;
      return addr;
    endfunction

    // a set near identity, far inside the coefficient bound
    function void random_set();
      if (!set.randomize() with {spread inside {[5 : 9]};})
        report_error("randomize of a coefficient set failed");
    endfunction

    task start_temp(int base, int step, int hysteresis, bit [31:0] ctrl, int budget = 3000000);
      set_budget(budget);
      bring_up();
      observed_traffic();
      set_grid(base, step, hysteresis);
      for (int c = 0; c < Chains; c++) write(chain_reg(c, ChCtrl), ctrl);
      commit_held();
    endtask

    task set_grid(int base, int step, int hysteresis);
      grid_base = base;
      grid_step = step;
      hyst = hysteresis;
      write_expect(RegTempGrid, {12'd0, 4'(step), 4'd0, 12'(base)}, 0, "TEMP_GRID");
      write_expect(RegTempHyst, 32'(hysteresis), 0, "TEMP_HYST");
    endtask

    task set_ctrl(int chain, bit [31:0] ctrl);
      write(chain_reg(chain, ChCtrl), ctrl);
    endtask

    // one reading, then a wait until every rule uses it
    task reading(int chain, int value, int settle = 8);
      longint sent = env.temp.sent;
      env.temp.offer(chain, 12'(value));
      while (env.temp.sent == sent) @(negedge vif.clk);
      env.wait_cycles(settle);
    endtask

    task tstat_of(int chain, output bit [31:0] tstat);
      read(chain_reg(chain, ChTstat), tstat);
    endtask

    task check_temp(int chain, string where);
      bit [31:0] value;
      int mask, expected;
      read(chain_reg(chain, ChTemp), value);
      expected = gd_model_ch_temp(chain, mask);
      if (((value ^ expected) & mask) != 0)
        report_error($sformatf(
                     "%s: chain %0d CH_TEMP 0x%08h, expected 0x%08h under 0x%08h",
                     where,
                     chain,
                     value,
                     expected,
                     mask
                     ));
      read(chain_reg(chain, ChTstat), value);
      expected = gd_model_ch_tstat(chain, mask);
      if (((value ^ expected) & mask) != 0)
        report_error($sformatf(
                     "%s: chain %0d CH_TSTAT 0x%08h, expected 0x%08h under 0x%08h",
                     where,
                     chain,
                     value,
                     expected,
                     mask
                     ));
    endtask

    task check_temp_all(string where);
      for (int c = 0; c < Chains; c++) check_temp(c, where);
    endtask

    task expect_result(int chain, int result, string where);
      bit [31:0] tstat;
      tstat_of(chain, tstat);
      if (int'(tstat[7:5]) != result)
        report_error($sformatf(
                     "%s: chain %0d STEP_RESULT %0d, expected %0d (CH_TSTAT 0x%08h)",
                     where,
                     chain,
                     tstat[7:5],
                     result,
                     tstat
                     ));
      gd_model_step_result(chain, result);
    endtask

    // the steps that the design starts on the chains given, handed to the model, each up to a
    // ready shadow or a failed bound check; a chain of the mask that does not step is an error
    task follow_steps(bit [Chains-1:0] chains, string where, int limit = 60000);
      bit [31:0] tstat;
      bit [Chains-1:0] done = '0;
      longint start = vif.cycle;
      while (done != chains && vif.cycle - start < limit) begin
        for (int c = 0; c < Chains; c++) begin
          int mask, modeled, seen, outcome;
          if (!chains[c] || done[c]) continue;
          tstat_of(c, tstat);
          modeled = gd_model_ch_tstat(c, mask);
          if (tstat[2] && !modeled[2]) step_outcome(c, seen);
          else if (tstat[3] && tstat[7:5] == 3'(StepBound) && !modeled[3]) seen = 2;
          else continue;
          outcome = gd_model_step_start(c);
          $display("%s: chain %0d %s in cycle %0d", where, c,
                   seen == 1 ? "started a step" : "failed the bound check", vif.cycle);
          if (outcome != seen)
            report_error($sformatf(
                         "%s: chain %0d %s, the model %s (CH_TSTAT 0x%08h)",
                         where,
                         c,
                         seen == 1 ? "started a step" : "failed a step's bound check",
                         outcome == 1 ? "builds it" : outcome == 2 ? "fails its bound check" :
                             outcome == -1 ? "has no step due" : "has its shadow taken",
                         tstat
                         ));
          if (outcome == 1 && seen == 1) begin
            if (gd_model_build_ready(c) != 0)
              report_error($sformatf("%s: chain %0d ready without a build in the model", where, c));
            $display("%s: chain %0d shadow ready in cycle %0d", where, c, vif.cycle);
          end
          done[c] = 1;
        end
        if (done != chains) env.wait_cycles(16);
      end
      for (int c = 0; c < Chains; c++)
        if (chains[c] && !done[c]) begin
          tstat_of(c, tstat);
          report_error($sformatf(
                       "%s: chain %0d did not step in %0d cycles, CH_TSTAT 0x%08h, model due %0d",
                       where,
                       c,
                       limit,
                       tstat,
                       gd_model_step_due(
                           c
                       )
                       ));
        end
    endtask

    // a started step ends in a ready shadow (1) or a failed bound check (2); the design shows it
    // started while it reads and computes, before either
    task step_outcome(int chain, output int seen, input int limit = 20000);
      bit [31:0] tstat, status;
      longint start = vif.cycle;
      seen = 0;
      do begin
        tstat_of(chain, tstat);
        if (tstat[3] && tstat[7:5] == 3'(StepBound) && !tstat[2]) seen = 2;
        read(chain_reg(chain, ChStatus), status);
        if (status[7:6] == 2'd2) seen = 1;
      end while (seen == 0 && vif.cycle - start < limit);
      if (seen == 0)
        report_error($sformatf(
                     "chain %0d: step neither ready nor failed in %0d cycles, CH_TSTAT 0x%08h, CH_STATUS 0x%08h",
                     chain,
                     limit,
                     tstat,
                     status
                     ));
    endtask

    // no step of the chains given is queued or started over the cycles given
    // a chain that is due but blocked (a load in transfer, its own job) may show DUE
    task expect_no_step(bit [Chains-1:0] chains, int cycles, string where, bit blocked = 0);
      bit [31:0] tstat;
      longint start = vif.cycle;
      bit [Chains-1:0] reported = '0;
      for (int c = 0; c < Chains; c++)
        if (chains[c] && !blocked && gd_model_step_due(c))
          report_error($sformatf("%s: chain %0d is due in the model", where, c));
      do begin
        for (int c = 0; c < Chains; c++)
        if (chains[c] && !reported[c]) begin
          tstat_of(c, tstat);
          if (tstat[2:1] != 0 || (!blocked && tstat[0])) begin
            report_error($sformatf(
                         "%s: chain %0d due, queued or started, CH_TSTAT 0x%08h", where, c, tstat));
            reported[c] = 1;
          end
        end
        env.wait_cycles(100);
      end while (vif.cycle - start < cycles);
    endtask

    // a chain that the model finds due after the boundary starts a step at once, so its status
    // is left to the next follow_steps
    task swap(string where, int settle = 250);
      single_strobe(10);
      env.wait_cycles(settle);
      for (int c = 0; c < Chains; c++) begin
        if (gd_model_step_due(c)) continue;
        check_status(c, where);
        check_temp(c, where);
      end
    endtask

    // the start of a step seen in CH_TSTAT, handed to the model without waiting for its build
    task step_started(int chain, string where);
      bit seen;
      int outcome;
      wait_tstat_bit(chain, 2, seen);
      if (!seen) begin
        report_error($sformatf("%s: chain %0d did not start a step", where, chain));
        return;
      end
      outcome = gd_model_step_start(chain);
      if (outcome != 1)
        report_error($sformatf(
                     "%s: chain %0d started a step, the model gives %0d", where, chain, outcome));
    endtask

    task expect_result_either(int chain, int first, int second, string where);
      bit [31:0] tstat;
      tstat_of(chain, tstat);
      if (int'(tstat[7:5]) != first && int'(tstat[7:5]) != second)
        report_error($sformatf(
                     "%s: chain %0d STEP_RESULT %0d, expected %0d or %0d",
                     where,
                     chain,
                     tstat[7:5],
                     first,
                     second
                     ));
      gd_model_step_result(chain, int'(tstat[7:5]));
    endtask

    task table_load(int chain, int point, bit [31:0] addr, int error_beat = -1,
                    bit [1:0] resp = 2'b10, bit wait_done = 1);
      int count;
      longint done;
      env.axi.write_image(addr, set.coef_i, set.coef_q);
      if (error_beat >= 0) env.axi.read_error[longint'(addr>>4)+error_beat] = resp;
      dma_count(count);
      gd_model_table_pending(chain, point, 1);
      dma_command(addr, 320, {13'd0, 3'(point), 2'd0, 6'(chain), 5'd0, 3'(KindTableLoad)}, done);
      if (wait_done) table_load_end(chain, point, count + 1, error_beat >= 0);
    endtask

    task table_load_end(int chain, int point, int count, bit error);
      bit [31:0] status;
      dma_wait(count % 256, status);
      if (status[16] !== error)
        report_error($sformatf(
                     "table load of chain %0d point %0d: DMA_STATUS.ERROR %b, expected %b",
                     chain,
                     point,
                     status[16],
                     error
                     ));
      env.axi.read_error.delete();
      if (error) begin
        gd_model_table_pending(chain, point, 0);
        return;
      end
      for (int k = 0; k < 40; k++) gd_model_coef(k, set.coef_i[k], set.coef_q[k]);
      gd_model_table_load(chain, point);
    endtask

    task load_points(int chain, int points[$]);
      foreach (points[k]) begin
        random_set();
        table_load(chain, points[k], table_address());
      end
    endtask

    // 161 beats: 8 points of 20 beats, then POINT_VALID and the chain
    task table_export(int chain, string where, bit [31:0] addr = ExportBase);
      bit [31:0] status;
      int count, mask, valid;
      longint base = longint'(addr >> 4);
      longint done;
      bit [127:0] trailer;
      int bad = 0;
      for (int beat = 0; beat < ExportBeats; beat++) env.axi.mem.delete(base + beat);
      dma_count(count);
      dma_command(addr, 0, {18'd0, 6'(chain), 5'd0, 3'(KindTableExport)}, done);
      dma_wait((count + 1) % 256, status);
      if (status[16])
        report_error($sformatf("%s: table export of chain %0d ended in error", where, chain));
      valid   = gd_model_point_valid(chain, mask);
      trailer = env.axi.mem.exists(base + 160) ? env.axi.mem[base+160] : 'x;
      if (trailer[127:14] !== '0 || trailer[13:8] !== 6'(chain) ||
          ((trailer[7:0] ^ 8'(valid)) & 8'(mask)) != 0)
        report_error($sformatf(
                     "%s: export trailer of chain %0d 0x%032h, POINT_VALID expected 0x%02h under 0x%02h",
                     where,
                     chain,
                     trailer,
                     valid[7:0],
                     mask[7:0]
                     ));
      for (int k = 0; k < Points; k++) begin
        if (!valid[k] || !mask[k]) continue;
        for (int m = 0; m < 20; m++) begin
          bit [127:0] beat = env.axi.mem.exists(base + 20 * k + m) ? env.axi.mem[base+20*k+m] : 'x;
          bit [127:0] expected = {
            gd_model_table_word(chain, k, 2 * m + 1, 1),
            gd_model_table_word(chain, k, 2 * m + 1, 0),
            gd_model_table_word(chain, k, 2 * m, 1),
            gd_model_table_word(chain, k, 2 * m, 0)
          };
          if (beat !== expected) begin
            if (bad < 4)
              report_error($sformatf(
                           "%s: chain %0d point %0d export beat %0d 0x%032h, expected 0x%032h",
                           where,
                           chain,
                           k,
                           m,
                           beat,
                           expected
                           ));
            bad++;
          end
        end
      end
      if (bad > 4) report_error($sformatf("%s: %0d export beats differ", where, bad));
    endtask

    task save(int chain, int point, bit refused, string where);
      write_expect(chain_reg(chain, ChCmd), CmdSave | 32'(point) << 8, refused, where);
    endtask

    // the output comparison is left off while the design may swap a build that the model has not
    // been told of, then both are brought to the same roles by one more boundary
    task resync(bit [Chains-1:0] chains, string where);
      for (int c = 0; c < Chains; c++) if (chains[c]) wait_ready(c);
      single_strobe(10);
      env.wait_cycles(Latency + 250);
      env.scoreboard.check_outputs = 1;
      check_status_all(where);
    endtask

    task builder_busy(bit [Chains-1:0] chains);
      for (int c = 0; c < Chains; c++) if (chains[c]) command(c, CmdInit);
    endtask

    task wait_tstat_bit(int chain, int bit_index, output bit seen, input int limit = 20000);
      bit [31:0] tstat;
      longint start = vif.cycle;
      do tstat_of(chain, tstat); while (!tstat[bit_index] && vif.cycle - start < limit);
      seen = tstat[bit_index];
    endtask

    task irq_hold_expect(bit expected, string where);
      read_expect(RegIrqStatus, expected ? 32'h100 : 32'h0, 32'h100, where);
      if (expected) write(RegIrqStatus, 32'h100);
    endtask
  endclass

  // an absolute step after an init, readings ignored, edges of the valid points, hysteresis
  class gd_temp_absolute extends gd_temp_test;
    function new(gd_env env);
      super.new(env, "temp_absolute");
    endfunction

    task run();
      longint k0;
      int points0[$] = '{1, 3};
      int points1[$] = '{2};
      int points2[$] = '{1, 5};
      int points3[$] = '{6, 7};
      set_budget(3000000);
      bring_up();

      // readings in reset, at a chain beyond the build and of the value 0x800 are dropped
      k0 = vif.cycle;
      for (int k = 0; k < 6; k++) env.temp.offer_at(k0 + 2 + k, k % Chains, 12'(100 + k));
      env.reset(6);
      env.wait_cycles(4);
      for (int c = Chains; c < 64; c += 13) reading(c, 40);
      reading(63, 40);
      reading(0, 12'h800);
      env.wait_cycles(20);
      check_temp_all("readings dropped");

      observed_traffic();
      set_grid(0, 4, 8);
      for (int c = 0; c < Chains; c++) set_ctrl(c, CtrlEnable | CtrlDpdEn | CtrlTempEn);
      commit_held();
      init_chains();
      swap("identity swapped in");

      load_points(0, points0);
      load_points(1, points1);
      load_points(2, points2);
      load_points(3, points3);
      expect_no_step('1, 3000, "valid points and no temperature");
      check_temp_all("table loaded");

      // between two points, a single point, on a grid point, below every valid point
      reading(0, grid_point(1) + 5);
      reading(1, -300);
      reading(2, grid_point(1));
      reading(3, grid_point(6) - 20);
      follow_steps('1, "absolute steps");
      check_temp_all("absolute steps ready");
      swap("absolute steps swapped in");

      // hysteresis, then a step of a set that carries a temperature
      reading(0, grid_point(1) + 5 + hyst - 1);
      expect_no_step(1, 3000, "inside the hysteresis");
      reading(0, grid_point(1) + 5 - hyst);
      follow_steps(1, "step at the hysteresis");
      swap("step at the hysteresis swapped in");
      reading(0, 12'h800);
      expect_no_step(1, 1000, "0x800 after a temperature");

      // an invalid point between valid ones, above every valid point
      reading(2, grid_point(3));
      reading(3, grid_point(7) + 40);
      follow_steps(4'hc, "invalid point between, above the last");
      swap("steps of chains 2 and 3 swapped in");

      // a hysteresis of 0 is taken as 1
      write_expect(RegTempHyst, 32'h0, 0, "TEMP_HYST 0");
      commit_held();
      hyst = 1;
      reading(1, -299);
      follow_steps(2, "step one LSB away with TEMP_HYST 0");
      swap("step one LSB away swapped in");
      check_counters_quiet();
    endtask
  endclass

  // delta steps from image sets with and without a temperature
  class gd_temp_delta extends gd_temp_test;
    function new(gd_env env);
      super.new(env, "temp_delta");
    endfunction

    task run();
      int points0[$] = '{3, 4};
      int points1[$] = '{2, 5};
      start_temp(-320, 7, 16, CtrlEnable | CtrlDpdEn);
      load_points(0, points0);
      load_points(1, points1);
      reading(0, 200);

      // chain 0's image carries T, chain 1's carries none
      for (int c = 0; c < 2; c++) begin
        random_set();
        install_image(c, set, 32'h0010_0000 + 32'(c) * 32'h400);
      end
      swap("images swapped in");

      for (int c = 0; c < 2; c++) set_ctrl(c, CtrlEnable | CtrlDpdEn | CtrlTempEn);
      commit_held();
      expect_no_step(3, 3000, "T equal to T_SET, no temperature");

      reading(1, 100);
      follow_steps(2, "absolute step on a valid set without a temperature");
      swap("absolute step swapped in");

      reading(0, 200 + hyst - 1);
      expect_no_step(1, 2000, "inside the hysteresis of the image's T");
      reading(0, 200 - hyst);
      follow_steps(1, "delta step from the image");
      swap("delta step swapped in");
      reading(0, grid_point(4) + 50);
      follow_steps(1, "delta step from a step's set");
      swap("second delta step swapped in");
      reading(1, grid_point(5) + 3);
      follow_steps(2, "delta step beyond the last point");
      swap("delta step of chain 1 swapped in");
      check_counters_quiet();
    endtask
  endclass

  // holds after a software rollback, after a mute on probation and after a bound failure
  class gd_temp_hold extends gd_temp_test;
    function new(gd_env env);
      super.new(env, "temp_hold");
    endfunction

    task run();
      int points[$] = '{3, 4};
      start_temp(-320, 7, 16, CtrlEnable | CtrlDpdEn);
      set_ctrl(0, CtrlEnable | CtrlDpdEn | CtrlAdaptEn);
      commit_held();
      init_chains();
      swap("identity swapped in");
      judge_chains(1);
      load_points(0, points);
      reading(0, 100);
      set_ctrl(0, CtrlEnable | CtrlDpdEn | CtrlTempEn);
      commit_held();
      follow_steps(1, "first step");
      swap("first step on probation");

      // software rollback of the step's set
      irq_hold_expect(0, "no hold yet");
      command(0, CmdRollback);
      env.wait_cycles(20);
      check_status(0, "rollback accepted");
      swap("step rolled back");
      irq_hold_expect(1, "hold after the rollback");
      expect_no_step(1, 2000, "held");
      reading(0, 100 + hyst - 1);
      expect_no_step(1, 2000, "held inside the hysteresis");
      check_temp(0, "held inside the hysteresis");
      reading(0, 100 - hyst);
      follow_steps(1, "hold ended by temperature");
      check_temp(0, "hold ended by temperature");
      swap("step after the hold");

      // mute on probation: the rollback removes the step's set again
      guard_limits(32'h0);
      single_strobe(10);
      guard_limits();
      env.wait_cycles(300);
      check_status(0, "mute on probation");
      check_temp(0, "mute on probation");
      irq_hold_expect(1, "hold after the mute");
      clear_mutes();
      env.wait_cycles(50);
      expect_no_step(1, 2000, "held after the mute");
      command(0, CmdTempClear);
      env.wait_cycles(20);
      follow_steps(1, "hold ended by TEMP_CLEAR");
      swap("step after TEMP_CLEAR");

      // bound failure: nothing built, the chain held at the step's temperature
      write(RegSolveCoefBound, 32'h0080_0000);
      env.wait_cycles(2000);
      reading(0, 100 - 2 * hyst);
      follow_steps(1, "bound failure");
      check_status(0, "bound failure");
      check_temp(0, "bound failure");
      irq_hold_expect(1, "hold after the bound failure");
      write(RegSolveCoefBound, BoundReset);
      reading(0, 100 - 3 * hyst);
      follow_steps(1, "hold after the bound failure ended by temperature");
      swap("step after the bound failure");
      check_counters_quiet();
    endtask
  endclass

  // table loads with bus errors, exports, SAVE and its refusals
  class gd_temp_table extends gd_temp_test;
    function new(gd_env env);
      super.new(env, "temp_table");
    endfunction

    task run();
      int points0[$] = '{0, 7};
      int points2[$] = '{3};
      start_temp(-320, 7, 16, CtrlEnable | CtrlDpdEn);
      env.axi.ready_percent = 60;
      save(1, 2, 1, "SAVE with the active bank invalid");
      for (int c = 0; c < 2; c++) set_ctrl(c, CtrlEnable | CtrlDpdEn | CtrlAdaptEn);
      commit_held();
      init_chains();
      swap("identity swapped in");
      save(1, 2, 1, "SAVE of an unjudged active bank");
      judge_chains(3);

      load_points(0, points0);
      load_points(2, points2);
      check_temp_all("points loaded");

      // an error response on a middle beat leaves the point as it was
      random_set();
      table_load(0, 0, table_address(), 10, 2'b10);
      random_set();
      table_load(3, 4, table_address(), 11, 2'b11);
      env.wait_cycles(20);
      check_temp_all("table loads with errors");
      write_expect(RegDmaCmd, 32'h6, 1, "DMA_CMD kind 6");
      write_expect(RegDmaCmd, 32'h7, 1, "DMA_CMD kind 7");

      // SAVE accepted, then refused while it runs
      save(0, 2, 0, "SAVE of a judged active bank");
      save(1, 5, 1, "SAVE while another SAVE runs");
      env.wait_cycles(4000);
      save(1, 5, 0, "SAVE after the first ended");
      env.wait_cycles(4000);
      write_expect(chain_reg(0, ChCmd), CmdSave | CmdTempClear | 32'h600, 0, "SAVE and TEMP_CLEAR");
      env.wait_cycles(4000);
      check_temp_all("after SAVE");
      for (int c = 0; c < Chains; c++) table_export(c, "export");
      table_export(0, "export across a 4 KiB boundary", ExportBase + 32'h1000 - 32'h40);
      check_counters_quiet();
    endtask
  endclass

  // ADAPT_EN set by a commit while a step waits and while one builds
  class gd_temp_adapt extends gd_temp_test;
    function new(gd_env env);
      super.new(env, "temp_adapt");
    endfunction

    task run();
      bit seen;
      int points[$] = '{2, 5};
      int picks;
      start_temp(-320, 7, 16, CtrlEnable | CtrlDpdEn | CtrlTempEn);
      start_watch();
      init_chains();
      swap("identity swapped in");
      load_points(0, points);

      // waiting behind the inits of the other chains
      set_ctrl(0, CtrlEnable | CtrlDpdEn | CtrlTempEn | CtrlAdaptEn);
      commit();
      builder_busy(4'he);
      reading(0, 60, 0);
      wait_tstat_bit(0, 1, seen);
      if (!seen) $display("chain 0: step not seen queued behind the inits");
      env.scoreboard.check_outputs = 0;
      single_strobe(4);
      wait_pending_clear();
      resync(4'he, "ADAPT_EN committed with a step waiting");
      expect_result(0, StepDropped, "ADAPT_EN committed with a step waiting");
      expect_no_step(1, 2000, "adapting chain");

      // building when the commit applies: no pick of chain 0 until the step's swap
      // the grid commit clears the points, so the step starts only once they are loaded again
      set_grid(-320, 6, 16);
      set_ctrl(0, CtrlEnable | CtrlDpdEn | CtrlTempEn);
      commit_held();
      set_ctrl(0, CtrlEnable | CtrlDpdEn | CtrlTempEn | CtrlAdaptEn);
      random_set();
      table_load(0, 5, table_address());
      step_started(0, "step before ADAPT_EN");
      commit();
      single_strobe(4);
      wait_pending_clear();
      check_temp(0, "ADAPT_EN committed with a step building");
      wait_ready(0);
      observation_start();
      env.wait_cycles(20000);
      picks = 0;
      for (int k = 0; k < obs_chain[0].size(); k++) if (obs_chain[0][k] == 0) picks++;
      if (picks != 0)
        report_error($sformatf("chain 0 picked %0d times with its step ready", picks));
      single_strobe(10);
      env.wait_cycles(20000);
      picks = 0;
      for (int k = 0; k < obs_chain[0].size(); k++) if (obs_chain[0][k] == 0) picks++;
      if (picks == 0) report_error("chain 0 not picked after its step was swapped in");
      observation_stop();
      check_status_all("loop after the step");
      check_temp_all("loop after the step");
      check_counters_quiet();
    endtask
  endclass

  // requests that meet a step, a point or a reading
  class gd_temp_meet extends gd_temp_test;
    function new(gd_env env);
      super.new(env, "temp_meet");
    endfunction

    task fresh(string where, bit judge = 0);
      int points[$] = '{2, 5};
      int valid, mask;
      env.reset(4);
      env.wait_cycles(4);
      env.axi.ready_percent = 70;
      set_grid(-320, 7, 16);
      for (int c = 0; c < Chains; c++)
        set_ctrl(c, CtrlEnable | CtrlDpdEn | (judge && c == 0 ? CtrlAdaptEn : CtrlTempEn));
      commit_held();
      init_chains();
      swap({where, ": identity"});
      if (judge) begin
        judge_chains(1);
        set_ctrl(0, CtrlEnable | CtrlDpdEn | CtrlTempEn);
        commit_held();
      end
      load_points(0, points);
      $display("%s: cycle %0d", where, vif.cycle);
    endtask

    // a step of chain 0 waiting behind the inits of the other chains
    task step_waiting(int temp, string where);
      bit seen;
      builder_busy(4'he);
      reading(0, temp, 0);
      wait_tstat_bit(0, 1, seen);
      if (!seen) $display("%s: step not seen queued", where);
    endtask

    task row_rollback_waiting();
      fresh("rollback with a step waiting", 1);
      install_image(0, set, 32'h0010_0000);
      swap("image swapped in");
      step_waiting(100, "rollback with a step waiting");
      command(0, CmdRollback);
      for (int c = 1; c < Chains; c++) wait_ready(c);
      env.wait_cycles(2000);
      expect_result_either(0, StepStale, StepDropped, "rollback with a step waiting");
      check_temp(0, "rollback with a step waiting, no hold");
      swap("rollback with a step waiting, boundary");
      follow_steps(1, "step after the rollback");
      swap("step after the rollback swapped in");
    endtask

    // the step is still computing when the rollback lands, so it ends when its set is written
    task row_rollback_started();
      bit [31:0] tstat;
      longint start;
      fresh("rollback with a step started", 1);
      install_image(0, set, 32'h0010_0000);
      swap("image swapped in");
      reading(0, 100, 0);
      step_started(0, "rollback with a step started");
      start = vif.cycle;
      command(0, CmdRollback);
      $display("rollback with a step started: rollback %0d cycles after STEP_STARTED was seen",
               vif.cycle - start);
      do tstat_of(0, tstat); while (tstat[2] && vif.cycle - start <= StepComputeLongest);
      $display("rollback with a step started: STEP_STARTED fell %0d cycles after it was seen",
               vif.cycle - start);
      if (tstat[2])
        report_error($sformatf(
                     "rollback with a step started: STEP_STARTED still set after %0d cycles",
                     StepComputeLongest
                     ));
      expect_result(0, StepAborted, "rollback with a step started");
      check_status(0, "rollback with a step started");
      check_temp(0, "rollback with a step started: no hold");
      env.wait_cycles(2000);
      tstat_of(0, tstat);
      $display("rollback with a step started: CH_TSTAT 0x%08h 2,000 cycles later", tstat);
      swap("rollback with a step started, boundary");
      follow_steps(1, "step after the rollback");
      swap("step after the rollback swapped in");
    endtask

    task row_init_waiting();
      fresh("init with a step waiting");
      step_waiting(100, "init with a step waiting");
      command(0, CmdInit);
      for (int c = 0; c < Chains; c++) wait_ready(c);
      env.wait_cycles(200);
      expect_result(0, StepDropped, "init with a step waiting");
      swap("init with a step waiting, boundary");
      follow_steps(1, "step after the init");
      swap("step after the init swapped in");
    endtask

    task row_init_started();
      fresh("init with a step started");
      reading(0, 100, 0);
      step_started(0, "init with a step started");
      command(0, CmdInit);
      env.wait_cycles(20000);
      wait_ready(0);
      swap("init replaces the step's result");
      follow_steps(1, "step after the init");
      swap("step after the init swapped in");
    endtask

    task row_image_waiting();
      fresh("image load with a step waiting");
      step_waiting(100, "image load with a step waiting");
      random_set();
      load_image_dma(0, set, 32'h0010_0000);
      model_image(0, set);
      for (int c = 0; c < Chains; c++) wait_ready(c);
      env.wait_cycles(200);
      expect_result(0, StepDropped, "image load with a step waiting");
      swap("image load with a step waiting, boundary");
      expect_no_step(1, 2000, "image set carries T");
    endtask

    task row_image_started();
      fresh("image load with a step started");
      reading(0, 100, 0);
      step_started(0, "image load with a step started");
      random_set();
      load_image_dma(0, set, 32'h0010_0000);
      model_image(0, set);
      env.wait_cycles(20000);
      wait_ready(0);
      swap("image replaces the step's result");
      expect_no_step(1, 2000, "image set carries T");
    endtask

    task row_save_point_read();
      fresh("SAVE of a point a waiting step reads", 1);
      step_waiting(100, "SAVE of a point a waiting step reads");
      save(0, 2, 0, "SAVE of a point a waiting step reads");
      follow_steps(1, "step reads the saved point");
      for (int c = 1; c < Chains; c++) wait_ready(c);
      swap("step with the saved point swapped in");
      env.wait_cycles(4000);
      table_export(0, "saved point");
    endtask

    task row_load_in_transfer();
      bit [31:0] addr = table_address();
      bit [31:0] status;
      int count;
      fresh("table load in transfer");
      env.axi.stall = 1;
      random_set();
      dma_count(count);
      table_load(0, 3, addr, -1, 2'b00, 0);
      reading(0, 100, 0);
      expect_no_step(1, 3000, "table load in transfer", 1);
      env.axi.stall = 0;
      table_load_end(0, 3, count + 1, 0);
      follow_steps(1, "step after the table load");
      swap("step after the table load swapped in");

      // image load in transfer: no step until the image is swapped in
      env.axi.stall = 1;
      random_set();
      env.axi.write_image(32'h0010_0000, set.coef_i, set.coef_q);
      dma_count(count);
      write(RegDmaAddr, 32'h0010_0000);
      write_expect(RegDmaCmd, 32'h0000_0001, 0, "image load");
      reading(0, 100 + 3 * hyst, 0);
      expect_no_step(1, 3000, "image load in transfer", 1);
      env.axi.stall = 0;
      dma_wait(count + 1, status);
      model_image(0, set);
      wait_ready(0);
      expect_no_step(1, 2000, "image ready", 1);
      swap("image swapped in");
      expect_no_step(1, 2000, "image set carries T");

      // a table load that ends with an error lets the waiting step go
      env.axi.stall = 1;
      random_set();
      dma_count(count);
      table_load(0, 6, table_address(), 7, 2'b10, 0);
      reading(0, 100 + 6 * hyst, 0);
      expect_no_step(1, 3000, "table load with an error in transfer", 1);
      env.axi.stall = 0;
      table_load_end(0, 6, count + 1, 1);
      follow_steps(1, "step after a table load with an error");
      swap("step after a table load with an error swapped in");
    endtask

    task row_point_read();
      bit [31:0] tstat;
      int count;
      fresh("table load of a point a step reads");
      step_waiting(100, "table load of a point a waiting step reads");
      random_set();
      table_load(0, 2, table_address());
      tstat_of(0, tstat);
      if (tstat[2]) $display("the step started before the table load ended");
      follow_steps(1, "step reads the new point");
      for (int c = 1; c < Chains; c++) wait_ready(c);
      swap("step with the new point swapped in");

      // started first: the load is held on the bus past the step's reads
      reading(0, 100 + 2 * hyst, 0);
      step_started(0, "step reads the old point");
      env.axi.stall = 1;
      random_set();
      dma_count(count);
      table_load(0, 2, table_address(), -1, 2'b00, 0);
      env.wait_cycles(1000);
      env.axi.stall = 0;
      table_load_end(0, 2, count + 1, 0);
      wait_ready(0);
      swap("step with the old point swapped in");
      table_export(0, "point after the load");
    endtask

    task row_save_building();
      fresh("SAVE while a step builds", 1);
      reading(0, 100, 0);
      step_started(0, "SAVE while a step builds");
      save(0, 6, 0, "SAVE while a step builds");
      wait_ready(0);
      env.wait_cycles(4000);
      swap("step after the SAVE swapped in");
      table_export(0, "SAVE takes the active set");
    endtask

    task row_mute();
      fresh("mute with a step started", 1);
      reading(0, 100, 0);
      follow_steps(1, "first step");
      swap("first step on probation");
      reading(0, 100 + 2 * hyst, 0);
      step_started(0, "mute on probation with a step started");
      guard_limits(32'h0);
      single_strobe(10);
      guard_limits();
      env.wait_cycles(300);
      check_status(0, "mute on probation with a step started");
      check_temp(0, "started step aborted, result 5, hold from the first step");
      clear_mutes();

      // not on probation: a started step goes on
      fresh("mute with a step started, not on probation");
      reading(0, 100, 0);
      step_started(0, "mute with a step started");
      guard_limits(32'h0);
      single_strobe(10);
      guard_limits();
      env.wait_cycles(300);
      check_status(0, "mute, not on probation");
      wait_ready(0);
      check_temp(0, "mute, not on probation, the step goes on");
      swap("step of a muted chain swapped in");
      clear_mutes();

      fresh("mute with a step waiting");
      step_waiting(100, "mute with a step waiting");
      env.scoreboard.check_outputs = 0;
      guard_limits(32'h0);
      single_strobe(10);
      guard_limits();
      resync(4'he, "mute with a step waiting");
      expect_result(0, StepDropped, "mute with a step waiting");
      clear_mutes();
    endtask

    task row_invalidate();
      fresh("invalidation with a step building");
      set_ctrl(0, CtrlEnable | CtrlTempEn);
      commit_held();
      write_expect(chain_reg(0, ChEnv), 32'h001f_0101, 0, "CH_ENV shift 1");
      reading(0, 100, 0);
      step_started(0, "invalidation with a step building");
      commit();
      single_strobe(4);
      wait_pending_clear();
      env.wait_cycles(3000);
      check_status(0, "invalidation with a step building");
      check_temp(0, "invalidation: stale result, points cleared");

      fresh("invalidation with a step waiting");
      set_ctrl(0, CtrlEnable | CtrlTempEn);
      commit_held();
      write_expect(chain_reg(0, ChEnv), 32'h001f_0102, 0, "CH_ENV shift 2");
      step_waiting(100, "invalidation with a step waiting");
      env.scoreboard.check_outputs = 0;
      commit();
      single_strobe(4);
      wait_pending_clear();
      resync(4'he, "invalidation with a step waiting");
      expect_result(0, StepStale, "invalidation with a step waiting");
      check_temp(0, "invalidation with a step waiting");
    endtask

    task row_grid_building();
      fresh("grid commit with a step building");
      reading(0, 100, 0);
      step_started(0, "grid commit with a step building");
      write_expect(RegTempGrid, 32'h0007_0ec8, 0, "TEMP_GRID base moved");
      commit();
      single_strobe(4);
      wait_pending_clear();
      wait_ready(0);
      check_temp(0, "grid commit: points cleared, started step built");
      swap("step read before the grid commit swapped in");
    endtask

    task row_grid_waiting();
      fresh("grid commit with a step waiting");
      step_waiting(100, "grid commit with a step waiting");
      write_expect(RegTempGrid, 32'h0006_0ec0, 0, "TEMP_GRID step moved");
      env.scoreboard.check_outputs = 0;
      commit();
      single_strobe(4);
      wait_pending_clear();
      resync(4'he, "grid commit with a step waiting");
      expect_result(0, StepDropped, "grid commit with a step waiting");
      check_temp(0, "grid commit with a step waiting");
    endtask

    // readings in every cycle around the step's start, on two temperatures that give the same set
    task row_reading_at_start();
      bit [31:0] value;
      bit seen;
      int first = grid_point(5) + 40;
      int second = first + 2 * hyst;
      fresh("reading at the step's start");
      for (int k = 0; k < 400; k++) env.temp.offer(0, 12'(k % 2 ? second : first));
      wait_tstat_bit(0, 2, seen);
      while (env.temp.busy()) @(negedge vif.clk);
      reading(0, second, 8);
      follow_steps(1, "reading at the step's start");
      single_strobe(10);
      env.wait_cycles(250);
      read(chain_reg(0, ChTemp), value);
      if (int'($signed(value[23:12])) == first) begin
        gd_model_settle_set_temp(0, first);
        follow_steps(1, "due again after the swap");
        swap("second step swapped in");
      end else if (int'($signed(value[23:12])) == second) begin
        expect_no_step(1, 2000, "the step took the last reading");
      end else begin
        report_error($sformatf("reading at the step's start: T_SET 0x%03h", value[23:12]));
      end
    endtask

    // a grid commit whose clear lands before, inside and after a table load's point write
    task row_clear_in_write();
      int offsets[$] = '{0, 4, 8, 16, 24, 32, 48, 64, 96, 160, 400};
      bit invalid_seen = 0;
      fresh("clear inside a point write");
      foreach (offsets[n]) begin
        bit [31:0] temp;
        int count;
        int beats;
        random_set();
        write_expect(RegTempGrid, n % 2 ? 32'h0007_0ec0 : 32'h0007_0ec8, 0, "TEMP_GRID");
        commit();
        beats = r_cycles.size();
        dma_count(count);
        table_load(1, 4, table_address(), -1, 2'b00, 0);
        while (r_cycles.size() < beats + 20) @(negedge vif.clk);
        env.radio.start(offsets[n]);
        wait_strobe();
        env.radio.hold();
        wait_pending_clear();
        table_load_end(1, 4, count + 1, 0);
        env.wait_cycles(50);
        read(chain_reg(1, ChTemp), temp);
        $display("clear %0d cycles after the last beat: point 4 valid %0b", offsets[n], temp[28]);
        if (invalid_seen && temp[28])
          report_error($sformatf(
                       "point valid with its clear %0d cycles after the last beat, invalid earlier",
                       offsets[n]
                       ));
        invalid_seen |= !temp[28];
      end
      if (!invalid_seen) report_error("no clear left the point invalid");
    endtask

    // +ROWS=name,name runs those rows only
    function bit wanted(string rows, string name);
      string word = "";
      if (rows == "") return 1;
      for (int k = 0; k <= rows.len(); k++) begin
        if (k == rows.len() || rows[k] == ",") begin
          if (word == name) return 1;
          word = "";
        end else begin
          word = {word, string'(rows[k])};
        end
      end
      return 0;
    endfunction

    task run();
      string rows = "";
      void'($value$plusargs("ROWS=%s", rows));
      set_budget(20000000);
      bring_up();
      observed_traffic();
      start_watch();
      if (wanted(rows, "rollback_started")) row_rollback_started();
      if (wanted(rows, "rollback_waiting")) row_rollback_waiting();
      if (wanted(rows, "init_waiting")) row_init_waiting();
      if (wanted(rows, "init_started")) row_init_started();
      if (wanted(rows, "image_waiting")) row_image_waiting();
      if (wanted(rows, "image_started")) row_image_started();
      if (wanted(rows, "save_point_read")) row_save_point_read();
      if (wanted(rows, "load_in_transfer")) row_load_in_transfer();
      if (wanted(rows, "point_read")) row_point_read();
      if (wanted(rows, "save_building")) row_save_building();
      if (wanted(rows, "mute")) row_mute();
      if (wanted(rows, "invalidate")) row_invalidate();
      if (wanted(rows, "grid_building")) row_grid_building();
      if (wanted(rows, "grid_waiting")) row_grid_waiting();
      if (wanted(rows, "reading_at_start")) row_reading_at_start();
      if (wanted(rows, "clear_in_write")) row_clear_in_write();
      check_counters_quiet();
    endtask
  endclass

  // absolute steps at the edge of the coefficient bound, one point per chain
  class gd_temp_bound extends gd_temp_test;
    function new(gd_env env);
      super.new(env, "temp_bound");
    endfunction

    task run();
      start_temp(-320, 7, 16, CtrlEnable | CtrlDpdEn | CtrlTempEn);
      init_chains();
      swap("identity swapped in");
      write(RegSolveCoefBound, 32'h0080_0000);
      for (int c = 0; c < Chains; c++) begin
        set.identity();
        set.coef_i[0] = 32'h0080_0000;
        case (c % 4)
          0: set.coef_i[0] = 32'h0100_0000;
          1: set.coef_i[0] = 32'h0080_0001;
          2: set.coef_q[5] = -32'sh0080_0000;
          default: set.coef_q[5] = -32'sh0080_0001;
        endcase
        table_load(c, 3, table_address());
      end
      for (int c = 0; c < Chains; c++) reading(c, 100);
      follow_steps('1, "steps at the bound");
      for (int c = 0; c < Chains; c++)
        expect_result(c, c % 4 == 2 ? StepBuilt : StepBound, "bound edge");
      check_temp_all("steps at the bound");
      irq_hold_expect(1, "holds at the bound");
      swap("step within the bound swapped in");
      check_counters_quiet();
    endtask
  endclass

  // adapting chains with readings moving: the loop goes on and no step is queued
  class gd_temp_revisit extends gd_temp_test;
    function new(gd_env env);
      super.new(env, "temp_revisit");
    endfunction

    task run();
      int points[$] = '{1, 3, 6};
      bit [31:0] tstat, observations;
      int counted[Chains];
      int swaps_before[Chains];
      start_temp(-320, 7, 16, CtrlEnable | CtrlDpdEn | CtrlAdaptEn | CtrlTempEn, 4000000);
      init_chains();
      swap("identity swapped in");
      for (int c = 0; c < Chains; c++) begin
        load_points(c, points);
        read(chain_reg(c, ChObs), observations);
        counted[c] = int'(observations[15:0]);
      end
      // updates go through, and the model follows their swaps from CH_UPDATES
      for (int c = 0; c < Chains; c++)
        swaps_before[c] = gd_model_counter(c, CountUpdates) & 32'hffff;
      gd_model_temp_checks(1);
      observation_start();
      write(RegSolveMinDrive, 32'h0010_0000);
      write(RegSolveCoefBound, 32'h7fff_ffff);
      env.scoreboard.check_outputs = 0;
      start_following();
      env.radio.period = 30000;
      env.radio.start(100);
      repeat (120) begin
        for (int c = 0; c < Chains; c++) env.temp.offer(c, 12'($urandom_range(0, 1400) - 400));
        env.wait_cycles(2000);
        for (int c = 0; c < Chains; c++) begin
          tstat_of(c, tstat);
          if (tstat[2:0] != 0 || tstat[7:5] != 0)
            report_error($sformatf("adapting chain %0d: CH_TSTAT 0x%08h", c, tstat));
        end
      end

      // the strobes go on until every update has been swapped in
      write(RegObsCtrl, 32'h0004_1000);
      for (int c = 0; c < Chains; c++) begin
        bit [31:0] status;
        longint start = vif.cycle;
        do begin
          env.wait_cycles(200);
          status_of(c, status);
        end while (status[4] && vif.cycle - start < 300000);
        if (status[4]) report_error($sformatf("chain %0d still in flight", c));
      end
      env.radio.hold();
      env.wait_cycles(400);
      stop_following();
      for (int c = 0; c < Chains; c++) begin
        bit [31:0] status;
        status_of(c, status);
        if (status[11]) gd_model_set_judged(c);
      end
      gd_model_obs_running(0);
      for (int c = 0; c < Chains; c++) begin
        read(chain_reg(c, ChObs), observations);
        if (int'(observations[15:0]) - counted[c] < 1)
          report_error($sformatf(
                       "chain %0d: %0d observations with readings moving",
                       c,
                       int'(observations[15:0]) - counted[c]
                       ));
        if ((gd_model_counter(c, CountUpdates) & 32'hffff) <= swaps_before[c])
          report_error($sformatf("chain %0d: no update swapped in with readings moving", c));
      end
      quiet();
      check_temp_all("end");
      check_status_all("end");

      // the sets of the updates are not modeled, so CH_SAT is left out
      for (int c = 0; c < Chains; c++) begin
        check_counter(c, "end", ChClip, CountClip, "CH_CLIP");
        check_counter(c, "end", ChOvf, CountOverflow, "CH_OVF");
        check_counter(c, "end", ChUpdates, CountUpdates, "CH_UPDATES", 1);
      end
    endtask
  endclass

  // Adaptive updates of chain 0 with TEMP_EN set carry the reading of their capture start: the
  // reading moves after the capture, then inside it after its start, then before the pick. The
  // scoreboard compares every CH_TEMP and CH_TSTAT read. The update's coefficients are not
  // modeled, so the output is compared only up to the first update.
  class gd_temp_update extends gd_temp_test;
    localparam int Settle = 64;
    localparam int Delay = 4;

    function new(gd_env env);
      super.new(env, "temp_update");
    endfunction

    // the capture of chain 0 that the scheduler takes next, with the reading moved to
    // inside_value once the capture has run for the cycles given (none when below zero)
    task observe(int inside_at, int inside_value, output longint rise, output longint fall);
      int rises = obs_rise[0].size();
      int falls = obs_fall[0].size();
      longint start = vif.cycle;
      gd_model_obs_running(1);
      write(RegObsCtrl, 32'h0004_1001);
      while (obs_rise[0].size() == rises && vif.cycle - start < 100000) env.wait_cycles(1);
      rise = obs_rise[0][rises];
      if (obs_chain[0][rises] != 0)
        report_error($sformatf("capture of chain %0d, expected chain 0", obs_chain[0][rises]));
      if (inside_at >= 0) begin
        while (vif.cycle < rise + Settle + inside_at) @(negedge vif.clk);
        reading(0, inside_value, 0);
      end
      while (obs_fall[0].size() == falls && vif.cycle - start < 100000) env.wait_cycles(1);
      write(RegObsCtrl, 32'h0004_1000);
      fall = obs_fall[0][falls];
      $display("capture of chain 0: switch from cycle %0d to %0d", rise, fall);
      if (fall - rise > Settle + Delay + CaptureLength + 200)
        report_error($sformatf(
                     "capture of chain 0 took %0d cycles from the switch, the start is not known",
                     fall - rise
                     ));
    endtask

    // the update in the shadow, handed to the model
    task update_ready(string where);
      bit [31:0] status;
      longint start = vif.cycle;
      do begin
        env.wait_cycles(100);
        status_of(0, status);
      end while (status[7:6] != 2'd2 && status[4] && vif.cycle - start < 300000);
      if (status[11]) gd_model_set_judged(0);
      if (status[7:6] != 2'd2 || status[22:20] != 3'd1) begin
        report_error($sformatf("%s: no update ready in the shadow, CH_STATUS 0x%08h", where, status
                     ));
        return;
      end
      if (gd_model_update_ready(0) != 0)
        report_error($sformatf("%s: the model does not know the update's temperature", where));
    endtask

    task swap_update(int set_temperature, int temperature, string where);
      bit [31:0] value;
      env.scoreboard.check_outputs = 0;
      boundary(where);
      gd_model_obs_running(0);
      check_temp(0, where);
      read(chain_reg(0, ChTemp), value);
      if (value[23:12] != 12'(set_temperature) || value[11:0] != 12'(temperature))
        report_error($sformatf(
                     "%s: CH_TEMP 0x%08h, expected T_SET 0x%03h and T 0x%03h",
                     where,
                     value,
                     12'(set_temperature),
                     12'(temperature)
                     ));
    endtask

    task run();
      longint rise, fall;
      set_budget(2500000);
      bring_up();
      gd_model_temp_checks(1);
      start_watch();
      env.obs.mode = 1;
      env.source.make_ofdm(24, 5000.0);
      env.source.kind = gd_tx_source::SrcPeaky;
      set_grid(-320, 7, 16);
      set_ctrl(0, CtrlEnable | CtrlDpdEn | CtrlAdaptEn | CtrlTempEn);
      for (int c = 1; c < Chains; c++) set_ctrl(c, CtrlEnable | CtrlDpdEn);
      commit_held();
      identity_all("identity swapped in");
      write(RegObsSettle, Settle);
      write(RegObsCdelay, Delay);
      // The stand-in receiver copies the actuator output, so E is the small error of the delay
      // estimate and the interpolation. FLOOR 12 (2^-20) lets every verdict pass, which is not
      // under test here.
      write(RegGuardMargin, 32'h0000_0cff);

      // A second update on the stand-in receiver failed the reset bound, which is not under
      // test here.
      write(RegSolveCoefBound, 32'h7fff_ffff);
      reading(0, 160);
      check_temp_all("identity, first reading");

      // moved after the capture, before the update is built
      observe(-1, 0, rise, fall);
      reading(0, 200);
      update_ready("moved after the capture");
      swap_update(160, 200, "moved after the capture");

      // moved inside the capture, after its start
      observe(200, 240, rise, fall);
      update_ready("moved inside the capture");
      swap_update(200, 240, "moved inside the capture");

      // moved before the pick
      reading(0, -80);
      observe(-1, 0, rise, fall);
      update_ready("moved before the pick");
      swap_update(-80, -80, "moved before the pick");

      // a step is never due while the chain adapts
      quiet();
      check_temp_all("end");
      check_status_all("end");
    endtask
  endclass

  // Readings of an adapting chain placed from three cycles before to two cycles after the start
  // of its capture, with readings of another chain around the start. The start is the first cycle
  // after OBS_SETTLE cycles of the switch enable, because the gate stays high and the buffer is
  // free, and the exported observation samples confirm it against the output history. With two
  // inputs the cases run again on a chain of input 1.
  class gd_temp_capture_start extends gd_temp_test;
    localparam int Settle = 64;
    localparam int Delay = 4;
    localparam int CaptureBeats = CaptureLength + 8;
    localparam bit [31:0] CaptureBase = 32'h0100_0000;
    localparam int ShadowRole = 1;
    int subject = 0;
    int other = Chains / 2;
    int cases;
    int no_readings[$];

    function new(gd_env env);
      super.new(env, "temp_capture_start");
    endfunction

    function int input_of(int chain);
      return Obs > 1 && chain >= Chains / 2 ? 1 : 0;
    endfunction

    // capture start measured from the exported observation samples
    task measured_start(longint start, output longint measured);
      bit [31:0] status;
      int count;
      int found = 0;
      longint done;
      longint base = longint'(CaptureBase >> 4) + CaptureLength;
      measured = -1;
      for (int k = 0; k < CaptureBeats; k++) env.axi.mem.delete(longint'(CaptureBase >> 4) + k);
      dma_count(count);
      dma_command(CaptureBase, 16 * CaptureBeats, {23'd0, 1'(input_of(subject)), 6'd0, 2'd2}, done);
      dma_wait((count + 1) % 256, status);
      if (status[16]) report_error($sformatf("capture export: DMA_STATUS 0x%08h", status));
      for (longint m = start - 40; m <= start + 40; m++) begin
        bit match = 1;
        for (int s = 0; s < 32 && match; s++) begin
          bit [127:0] beat = env.axi.mem.exists(base + s / 4) ? env.axi.mem[base+s/4] : 'x;
          if (!env.dac.history.exists(
                  m + s
              ) || beat[32*(s%4)+:32] !== env.obs.scaled(
                  env.dac.history[m+s][32*subject+:32]
              ))
            match = 0;
        end
        if (match) begin
          measured = m + env.obs.delay - Delay;
          found++;
        end
      end
      if (found != 1) begin
        report_error($sformatf(
                     "capture export: observation found at %0d places of the output history", found
                     ));
        measured = -1;
      end
    endtask

    task update_ready(int expected, string where);
      bit [31:0] status;
      int modeled;
      longint start = vif.cycle;
      do begin
        env.wait_cycles(100);
        status_of(subject, status);
      end while (status[7:6] != 2'd2 && status[4] && vif.cycle - start < 300000);
      if (status[11]) gd_model_set_judged(subject);
      if (status[7:6] != 2'd2 || status[22:20] != 3'd1) begin
        report_error($sformatf("%s: no update ready in the shadow, CH_STATUS 0x%08h", where, status
                     ));
        return;
      end

      // The model knows the start only to within the span from the end of settle to a full
      // capture before the switch opens, so it names the update's temperature only when no
      // reading of the chain lands in that span.
      if (gd_model_update_ready(subject) != 0) return;
      modeled = gd_model_set_temp(subject, ShadowRole);
      if (modeled != expected)
        report_error(
            $sformatf(
            "%s: the model gives the update %0d, the rule gives %0d", where, modeled, expected));
    endtask

    // One capture of the subject chain with readings placed at offsets from its start: its own
    // readings, its readings of no temperature, readings of the chain number Chains above it and
    // readings of the other chain. The last two kinds are ignored by the subject, and the offsets
    // of one case must differ because one reading is offered per cycle.
    task start_case(int own_offsets[$], int none_offsets[$], int alias_offsets[$],
                    int other_offsets[$]);
      bit [31:0] value;
      longint rise, fall, start, measured;
      int port = input_of(subject);
      int rises = obs_rise[port].size();
      int falls = obs_fall[port].size();
      longint picked;
      int earlier = 100 + 40 * cases;
      int last = earlier;
      int other_last = -1;
      int expected, modeled;
      string where = $sformatf("chain %0d", subject);
      if (own_offsets.size() == 0) where = {where, " reading well before"};
      foreach (own_offsets[k])
        where = {where, k > 0 ? "," : "", $sformatf(" reading at %0d", own_offsets[k])};
      foreach (none_offsets[k]) where = {where, $sformatf(", 0x800 at %0d", none_offsets[k])};
      foreach (alias_offsets[k])
        where = {where, $sformatf(", chain %0d at %0d", subject + Chains, alias_offsets[k])};
      foreach (other_offsets[k])
        where = {where, $sformatf(", chain %0d at %0d", other, other_offsets[k])};
      cases++;
      reading(subject, earlier);

      // pick, then the readings placed against the start
      gd_model_obs_running(1);
      picked = vif.cycle;
      write(RegObsCtrl, 32'h0004_1001);
      while (obs_rise[port].size() == rises && vif.cycle - picked < 100000) @(negedge vif.clk);
      if (obs_rise[port].size() == rises) begin
        report_error($sformatf("%s: chain %0d not picked", where, subject));
        return;
      end
      rise  = obs_rise[port][rises];
      start = rise + Settle;
      if (obs_chain[port][rises] != subject)
        report_error($sformatf(
                     "%s: capture of chain %0d on input %0d, expected chain %0d",
                     where,
                     obs_chain[port][rises],
                     port,
                     subject
                     ));
      if (vif.cycle + 2 >= start - 2)
        report_error($sformatf(
                     "%s: switch seen in cycle %0d, too late for the readings", where, vif.cycle));

      // a reading is used from two cycles after it arrives
      expected = earlier;
      foreach (own_offsets[k]) begin
        last = earlier + 8 * (k + 1);
        env.temp.offer_at(start + own_offsets[k], subject, 12'(last));
        if (own_offsets[k] <= -2) expected = last;
      end
      foreach (none_offsets[k]) env.temp.offer_at(start + none_offsets[k], subject, 12'h800);
      foreach (alias_offsets[k])
        env.temp.offer_at(start + alias_offsets[k], subject + Chains, 12'(earlier + 4 + k));
      foreach (other_offsets[k]) begin
        other_last = 600 + 40 * cases + k;
        env.temp.offer_at(start + other_offsets[k], other, 12'(other_last));
      end

      while (obs_fall[port].size() == falls && vif.cycle - picked < 200000) @(negedge vif.clk);
      write(RegObsCtrl, 32'h0004_1000);
      if (obs_fall[port].size() == falls) begin
        report_error($sformatf("%s: the switch never opened", where));
        return;
      end
      fall = obs_fall[port][falls];
      $display("%s: switch of input %0d from cycle %0d to %0d, start %0d", where, port, rise, fall,
               start);
      if (env.temp.busy()) report_error($sformatf("%s: readings left unsent", where));
      if (fall - rise > Settle + Delay + CaptureLength + 200)
        report_error($sformatf(
                     "%s: capture took %0d cycles from the switch, the start is not known",
                     where,
                     fall - rise
                     ));

      measured_start(start, measured);
      if (measured >= 0 && measured != start)
        report_error(
            $sformatf(
            "%s: capture started in cycle %0d, first settled cycle %0d", where, measured, start));

      modeled = gd_model_window_temp(subject, Settle);
      if (modeled != expected)
        report_error(
            $sformatf(
            "%s: the model holds %0d at the start, the rule gives %0d", where, modeled, expected));

      update_ready(expected, where);
      env.scoreboard.check_outputs = 0;
      boundary(where);
      gd_model_obs_running(0);
      gd_model_settle_set_temp(subject, expected);
      check_temp(subject, where);
      check_temp(other, where);
      read(chain_reg(subject, ChTemp), value);
      if (value[23:12] != 12'(expected) || value[11:0] != 12'(last))
        report_error($sformatf(
                     "%s: chain %0d CH_TEMP 0x%08h, expected T_SET 0x%03h and T 0x%03h",
                     where,
                     subject,
                     value,
                     12'(expected),
                     12'(last)
                     ));
      if (other_last >= 0) begin
        read(chain_reg(other, ChTemp), value);
        if (value[11:0] != 12'(other_last))
          report_error($sformatf(
                       "%s: chain %0d CH_TEMP 0x%08h, expected T 0x%03h",
                       where,
                       other,
                       value,
                       12'(other_last)
                       ));
      end
    endtask

    task all_cases();
      start_case('{-2}, no_readings, no_readings, '{-1});
      start_case('{-1}, no_readings, no_readings, '{0});
      start_case('{0}, no_readings, no_readings, '{-1});
      start_case('{1}, no_readings, no_readings, '{-1, 0});
      start_case('{2}, no_readings, no_readings, '{-1, 0, 1});
      start_case(no_readings, no_readings, no_readings, '{-2, -1, 0, 1, 2});

      // back-to-back readings, and ignored ones after a reading that is already in use
      start_case('{-2, -1}, no_readings, no_readings, '{0});
      start_case('{-3}, '{-1}, no_readings, '{0});
      start_case('{-3}, '{0}, '{-1}, '{-2});
      start_case(no_readings, '{-2}, '{-1}, '{0});
    endtask

    task run();
      set_budget(Obs > 1 ? 3000000 : 1500000);
      bring_up();
      gd_model_temp_checks(1);
      start_watch();
      env.obs.mode = 1;
      env.dac.keep = 60000;
      env.source.make_ofdm(24, 5000.0);
      env.source.kind = gd_tx_source::SrcPeaky;
      set_grid(-320, 7, 16);
      set_ctrl(subject, CtrlEnable | CtrlDpdEn | CtrlAdaptEn | CtrlTempEn);
      for (int c = 0; c < Chains; c++)
        if (c != subject) set_ctrl(c, CtrlEnable | CtrlDpdEn | CtrlTempEn);
      commit_held();
      identity_all("identity swapped in");
      write(RegObsSettle, Settle);
      write(RegObsCdelay, Delay);

      // every verdict passes and no update fails the bound
      write(RegGuardMargin, 32'h0000_0cff);
      write(RegSolveCoefBound, 32'h7fff_ffff);
      reading(other, 500);
      all_cases();

      // input 1, with the roles of the two chains swapped
      if (Obs > 1) begin
        subject = Chains / 2;
        other   = 0;
        set_ctrl(other, CtrlEnable | CtrlDpdEn | CtrlTempEn);
        set_ctrl(subject, CtrlEnable | CtrlDpdEn | CtrlAdaptEn | CtrlTempEn);
        commit_held();
        all_cases();
      end

      quiet();
      check_temp_all("end");
      check_status_all("end");
    endtask
  endclass

  function automatic gd_test gd_make_temp_test(string name, gd_env env);
    case (name)
      "temp_capture_start": begin
        gd_temp_capture_start test = new(env);
        return test;
      end
      "temp_update": begin
        gd_temp_update test = new(env);
        return test;
      end
      "temp_absolute": begin
        gd_temp_absolute test = new(env);
        return test;
      end
      "temp_delta": begin
        gd_temp_delta test = new(env);
        return test;
      end
      "temp_hold": begin
        gd_temp_hold test = new(env);
        return test;
      end
      "temp_table": begin
        gd_temp_table test = new(env);
        return test;
      end
      "temp_adapt": begin
        gd_temp_adapt test = new(env);
        return test;
      end
      "temp_meet": begin
        gd_temp_meet test = new(env);
        return test;
      end
      "temp_bound": begin
        gd_temp_bound test = new(env);
        return test;
      end
      "temp_revisit": begin
        gd_temp_revisit test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction
endpackage
