`timescale 1ns / 1ps
`include "gd_defs.vh"

package loop_temp_pkg;
  import gd_tb_pkg::*;
  import gd_top_tests_pkg::*;
  import gd_plant_pkg::*;
  import loop_pkg::*;
  import loop_case_pkg::*;

  // temperature steps on the plant, one case per run, chosen with +CASE=name
  class loop_temp_test extends loop_case_test;
    localparam bit [15:0] ChTempReg = 16'h2c;
    localparam bit [15:0] ChTstatReg = 16'h30;
    localparam bit [31:0] CtrlTemp = 32'h10;
    localparam bit [31:0] CmdSavePoint = 32'h10;
    localparam bit [11:0] NoTemperature = 12'h800;
    localparam bit [31:0] MinDriveReset = 32'h0010_0000;

    // The reset grid puts a point every 16 degrees C from -40, so 8 and 40 degrees C are points
    // 3 and 5. Points 16 degrees C apart left the step's gain within the scatter of the adapted
    // sets, about 1 dB, on one chain in four.
    int first_temperature = 8 * 8;
    int second_temperature = 40 * 8;
    int middle_temperature = 26 * 8;
    int first_point = 3;
    int second_point = 5;

    int fd_temp;
    int temperature[Chains];
    longint moved[Chains];
    int readings;
    int tstat_reads;
    bit watching;

    function new(gd_env env, gd_sample_source source, gd_plant_link plant);
      super.new(env, source, plant);
      name = "loop_temp";
      case_name = "step";
      foreach (temperature[c]) temperature[c] = -1;
    endfunction

    // the plant and the port move together
    task move_temperature(int chain, int value);
      moved[chain] = vif.cycle;
      gd_plant_set_temperature(chain, value);
      @(negedge vif.clk);
      vif.s_temp_valid = 1'b1;
      vif.s_temp_chain = 6'(chain);
      vif.s_temp_value = 12'(value);
      @(negedge vif.clk);
      vif.s_temp_valid = 1'b0;
      temperature[chain] = value;
      moved[chain] = vif.cycle;
      readings++;
      if (fd_temp != 0) $fdisplay(fd_temp, "temperature %0d %0d %0d", vif.cycle, chain, value);
    endtask

    task move_all(int value);
      for (int c = 0; c < Chains; c++) move_temperature(c, value);
    endtask

    task temp_status(int chain, output bit [31:0] temp, output bit [31:0] tstat);
      read(chain_reg(chain, ChTempReg), temp);
      read(chain_reg(chain, ChTstatReg), tstat);
    endtask

    // the loop stopped with every chain out of flight: its last swaps and the judged banks
    // handed to the model
    task settle_loop();
      bit [31:0] value;
      stop_following();
      for (int c = 0; c < Chains; c++) begin
        status(c, value);
        if (value[11]) gd_model_set_judged(c);
      end
      gd_model_obs_running(0);
    endtask


    task note_chain(string where, int chain);
      bit [31:0] value, temp, tstat;
      status(chain, value);
      temp_status(chain, temp, tstat);
      $fdisplay(fd_temp, "chain %s %0d %0d %0d %0d %0d", where, chain, vif.cycle, value, temp,
                tstat);
    endtask

    task wait_all_idle();
      for (int c = 0; c < Chains; c++) wait_idle(c);
    endtask

    // adapt until every chain has swapped COUNT more times, then stop the scheduler with every
    // chain out of flight
    task adapt(int count);
      int target[Chains];
      poll();
      foreach (target[c]) target[c] = swaps[c] + count;
      start_following();
      scheduler(1);
      for (int c = 0; c < Chains; c++) begin
        counts_t now;
        wait_counts(c, base_swaps[c] + target[c], 0, 0, now, 1500000);
      end
      scheduler(0);
      wait_all_idle();
      settle_loop();
      poll();
    endtask

    // one more observation of every chain with its update withheld, so that the active set is
    // judged and stays
    task judge_all();
      bit [31:0] value;
      longint start;
      write_expect(RegSolveMinDrive, 32'hffff_ffff, 0, "SOLVE_MIN_DRIVE");
      start_following();
      scheduler(1);
      for (int c = 0; c < Chains; c++) begin
        start = vif.cycle;
        do begin
          env.wait_cycles(1000);
          status(c, value);
        end while (!(value[11] && !value[4]) && vif.cycle - start < 600000);
        if (!value[11])
          fail($sformatf("chain %0d: active set never judged, CH_STATUS 0x%08h", c, value));
      end
      scheduler(0);
      wait_all_idle();
      settle_loop();
      write_expect(RegSolveMinDrive, MinDriveReset, 0, "SOLVE_MIN_DRIVE");
    endtask

    task save_all(int point);
      bit [31:0] temp, tstat;
      longint start;
      for (int c = 0; c < Chains; c++) begin
        write_expect(chain_reg(c, ChCmd), CmdSavePoint | 32'(point << 8), 0, "CH_CMD.SAVE");
        start = vif.cycle;
        do begin
          env.wait_cycles(200);
          temp_status(c, temp, tstat);
        end while (!temp[24+point] && vif.cycle - start < 20000);
        if (!temp[24+point])
          fail($sformatf("chain %0d: point %0d not valid after SAVE, CH_TEMP 0x%08h", c, point, temp
               ));
        note_chain($sformatf("saved%0d", point), c);
      end
    endtask

    // the chain's table through a DMA export, its valid points and its active set (the set
    // saved into active_point) handed to the model, whose copies of sets learned by the loop
    // are not the design's
    task settle_table(int chain, int active_point);
      localparam bit [31:0] Base = 32'h0f00_0000;
      localparam int Beats = 161;
      longint line = longint'(Base >> 4);
      bit [31:0] status, previous;
      bit [127:0] trailer;
      bit exported;
      longint start;
      for (int k = 0; k < Beats; k++) env.axi.mem.delete(line + k);
      read(RegDmaStatus, previous);
      write(RegDmaAddr, Base);
      write(RegDmaLen, Beats * 16);
      write_expect(RegDmaCmd, {18'd0, 6'(chain), 5'd0, 3'd5}, 0, "table export");
      start = vif.cycle;
      do begin
        read(RegDmaStatus, status);
      end while ((status[31:24] == previous[31:24] || status[8]) && vif.cycle - start < 100000);
      exported = env.axi.mem.exists(line + Beats - 1);
      if (status[31:24] == previous[31:24] || status[16] || !exported) begin
        fail($sformatf("chain %0d: table export, DMA_STATUS 0x%08h", chain, status));
        return;
      end
      trailer = env.axi.mem[line+Beats-1];
      for (int k = 0; k < 8; k++) begin
        if (!trailer[k]) continue;
        for (int m = 0; m < 20; m++) begin
          bit [127:0] beat = env.axi.mem[line+20*k+m];
          gd_model_coef(2 * m, beat[31:0], beat[63:32]);
          gd_model_coef(2 * m + 1, beat[95:64], beat[127:96]);
        end
        gd_model_table_load(chain, k);
        if (k == active_point) gd_model_settle_active(chain);
      end
    endtask

    task set_control(bit [31:0] value);
      for (int c = 0; c < Chains; c++) write_expect(chain_reg(c, ChCtrl), value, 0, "CH_CTRL");
    endtask

    // Every sample of a window comes from one bank generation: no swap and the same BANK_GEN on
    // both sides.
    task generation_window(string name);
      bit [31:0] earlier[Chains], later[Chains];
      for (int c = 0; c < Chains; c++) status(c, earlier[c]);
      dump_window(name);
      for (int c = 0; c < Chains; c++) begin
        status(c, later[c]);
        $fdisplay(fd_temp, "generation %s %0d %0d %0d", name, c, earlier[c][31:24],
                  later[c][31:24]);
      end
    endtask

    // points saved at two plant temperatures, then with adaptation off a delta step to a
    // temperature between them
    task case_step();
      bit [31:0] value, temp, tstat;
      int stepped[Chains];
      longint start;
      bit ready;
      string dir = out_dir();
      int seed = int'($urandom % 1000000);

      // full steps for the first four updates, so the second temperature is learned like the first
      solve_ctrl = 32'h0418_1001;
      read_settings();
      void'($value$plusargs("DATA_SEED=%d", seed));
      vif.budget = cycle_limit + 200000;
      env.radio.period = slot_period;
      env.scoreboard.check_outputs = 0;
      bring_up();
      gd_model_temp_checks(1);
      fd_events = $fopen({dir, "/loop_events.txt"}, "w");
      fd_temp   = $fopen({dir, "/temp_events.txt"}, "w");
      if (fd_events == 0 || fd_temp == 0) $fatal(1, "cannot write events in %s", dir);
      if (make_ofdm(seed, symbols, rms_dbfs, {dir, "/ofdm.txt"}) != 0) $fatal(1, "no signal");
      if (source.load({dir, "/ofdm.txt"}) <= 0) $fatal(1, "no signal");
      source.start(0);
      if (plant.init(seed, loop_delay, fd_events) != 0) $fatal(1, "no plant");
      $fdisplay(fd_temp, "points %0d %0d %0d %0d %0d", first_temperature, second_temperature,
                middle_temperature, first_point, second_point);

      // first temperature
      move_all(first_temperature);
      configure();

      // The guard is not under test here, and at its widest margin the first verdict after a
      // temperature move rarely rolls back.
      write_expect(RegGuardMargin, 32'hff, 0, "GUARD_MARGIN");
      env.wait_cycles(2000);
      dump_window("loop_bypass");
      env.radio.hold();
      start_identity();
      dump_window("loop_identity");
      for (int i = 0; i < Obs; i++) begin
        fork
          automatic int obs_input = i;
          watch_switch(obs_input);
        join_none
      end
      adapt(sweeps);
      judge_all();
      save_all(first_point);
      generation_window("loop_first");
      $display("first temperature saved at cycle %0d", vif.cycle);

      // second temperature
      move_all(second_temperature);
      adapt(sweeps);
      judge_all();
      save_all(second_point);
      generation_window("loop_second");

      // T_SET of the updates learned here is compared by the scoreboard
      for (int c = 0; c < Chains; c++) begin
        int mask;
        void'(gd_model_ch_temp(c, mask));
        if (mask[23:12] != 12'hfff) fail($sformatf("chain %0d: T_SET open in the model", c));
        temp_status(c, temp, tstat);
        settle_table(c, second_point);
      end
      $display("second temperature saved at cycle %0d", vif.cycle);

      // adaptation off, steps on, with the strobe held so the steps wait in the shadow
      env.radio.hold();
      set_control(CtrlEnable | CtrlDpdEn | CtrlTemp);
      commit_held();
      for (int c = 0; c < Chains; c++) temp_status(c, temp, tstat);
      move_all(middle_temperature);
      for (int c = 0; c < Chains; c++) begin
        start = vif.cycle;
        do begin
          env.wait_cycles(500);
          status(c, value);
          temp_status(c, temp, tstat);
          ready = value[7:6] == 2'd2 && tstat[2];
        end while (!ready && vif.cycle - start < 200000);
        if (!ready)
          fail($sformatf(
               "chain %0d: no step ready, CH_STATUS 0x%08h CH_TSTAT 0x%08h", c, value, tstat));
        else if (gd_model_step_start(c) != 1 || gd_model_build_ready(c) != 0)
          fail($sformatf("chain %0d: step ready, not in the model", c));
        note_chain("ready", c);
      end
      poll();
      stepped = swaps;

      // the replaced set on the PA at the middle temperature; the window lets the strobes run
      // again after it, and the steps swap in at the next boundary
      generation_window("loop_replaced");
      start = vif.cycle;
      do begin
        env.wait_cycles(1000);
        poll();
      end while (!step_swapped(
          stepped
      ) && vif.cycle - start < 4 * slot_period);
      for (int c = 0; c < Chains; c++) begin
        note_chain("stepped", c);
        if (swaps[c] != stepped[c] + 1)
          fail($sformatf(
               "chain %0d: %0d swaps after the step, expected one", c, swaps[c] - stepped[c]));
      end
      read(RegIrqStatus, value);
      generation_window("loop_step");

      // Captures of the stepped sets with their updates withheld, for the NumPy solution. One
      // chain adapts at a time, because an export that waits for the other input's export would
      // find its buffer holding a later capture.
      write_expect(RegSolveMinDrive, 32'hffff_ffff, 0, "SOLVE_MIN_DRIVE");
      for (int c = 0; c < Chains; c++) begin
        counts_t earlier, now;
        for (int other = 0; other < Chains; other++)
        write_expect(chain_reg(other, ChCtrl),
                     CtrlEnable | CtrlDpdEn | (other == c ? CtrlAdaptEn : 32'd0), 0, "CH_CTRL");
        commit_and_wait();
        counts(c, earlier);
        scheduler(1);
        wait_counts(c, 0, 0, earlier.completed + 1, now, 300000);
        scheduler(0);
        wait_idle(c);
        export_lock.get();
        export_lock.put();
      end
      exporting = 0;
      export_lock.get();
      for (int c = 0; c < Chains; c++) begin
        bit [31:0] observations;
        read(chain_reg(c, ChObs), observations);
        $fdisplay(fd_events, "observations %0d %0d %0d", c, observations[15:0],
                  observations[31:16]);
      end
      $fclose(fd_events);
      $fclose(fd_temp);
      if (gd_plant_finish() != 0) fail("a plant dump was cut short");
    endtask

    function bit step_swapped(int stepped[Chains]);
      foreach (stepped[c]) if (swaps[c] < stepped[c] + 1) return 0;
      return 1;
    endfunction

    task load_point(int chain, int point, gd_coef_set set, bit [31:0] addr);
      bit [31:0] status, previous;
      longint start;
      env.axi.write_image(addr, set.coef_i, set.coef_q);
      read(RegDmaStatus, previous);
      write(RegDmaAddr, addr);
      write(RegDmaLen, 320);
      for (int k = 0; k < 40; k++) gd_model_coef(k, set.coef_i[k], set.coef_q[k]);
      gd_model_table_pending(chain, point, 1);
      write_expect(RegDmaCmd, {13'd0, 3'(point), 2'd0, 6'(chain), 5'd0, 3'd4}, 0, "table load");
      start = vif.cycle;
      do begin
        read(RegDmaStatus, status);
      end while ((status[31:24] == previous[31:24] || status[8]) && vif.cycle - start < 100000);
      if (status[31:24] == previous[31:24] || status[16])
        fail($sformatf("chain %0d: table load of point %0d, DMA_STATUS 0x%08h", chain, point, status
             ));
      gd_model_table_load(chain, point);
    endtask

    // readings of every chain wander between 16 and 32 degrees C, one chain every 1,000 to 2,000
    // cycles
    task wander();
      int step;
      while (watching) begin
        for (int c = 0; c < Chains && watching; c++) begin
          env.wait_cycles($urandom_range(1000, 2000));
          step = $urandom_range(0, 32) - 16;
          if (temperature[c] + step < 16 * 8 || temperature[c] + step > 32 * 8) step = -step;
          move_temperature(c, temperature[c] + step);
        end
      end
    endtask

    // no adapting chain may ever be due or hold a step job
    task watch_tstat();
      while (watching) begin
        env.wait_cycles(700);
        for (int c = 0; c < Chains; c++) begin
          bit [31:0] temp, tstat;
          longint cycle = vif.cycle;
          longint last = moved[c];
          temp_status(c, temp, tstat);
          tstat_reads++;
          if (tstat[2:0] != 3'd0)
            fail($sformatf("chain %0d: CH_TSTAT 0x%08h at cycle %0d while adapting", c, tstat, cycle
                 ));
          if (moved[c] == last && last < cycle - 4 && temp[11:0] != 12'(temperature[c]))
            fail($sformatf(
                 "chain %0d: CH_TEMP 0x%08h, last reading 0x%03h at cycle %0d",
                 c,
                 temp,
                 12'(temperature[c]),
                 last
                 ));
        end
      end
    endtask

    // adapting chains with TEMP_EN high, valid points and moving readings, under the revisit checks
    task case_revisit_temperature();
      gd_coef_set set = new;
      bit [31:0] temp, tstat;
      set.identity();
      set_up();
      gd_model_temp_checks(1);
      fd_temp = $fopen({out_dir(), "/temp_events.txt"}, "w");
      for (int c = 0; c < Chains; c++) begin
        load_point(c, 3, set, 32'h0003_0000 + 32'(c * 1024));
        load_point(c, 4, set, 32'h0003_0000 + 32'(c * 1024 + 512));
        temp_status(c, temp, tstat);
        if (temp[31:24] != 8'h18)
          fail($sformatf("chain %0d: POINT_VALID 0x%02h after the table loads", c, temp[31:24]));
      end
      set_control(CtrlEnable | CtrlDpdEn | CtrlAdaptEn | CtrlTemp);
      commit_and_wait();

      // the PAs follow the readings, and the widest margin keeps the verdicts from rolling back
      write_expect(RegGuardMargin, 32'hff, 0, "GUARD_MARGIN");
      move_all(24 * 8);
      gd_model_obs_running(1);
      watching = 1;
      fork
        wander();
        watch_tstat();
      join_none
      case_revisit();
      watching = 0;
      env.wait_cycles(3000);
      for (int c = 0; c < Chains; c++) begin
        counts_t now;
        counts(c, now);
        $display("chain %0d: %0d swaps, %0d rollbacks, %0d observations, %0d aborts", c, now.swaps,
                 now.rollbacks, now.completed, now.aborts);
        $fdisplay(fd_temp, "counts %0d %0d %0d %0d %0d", c, now.swaps, now.rollbacks,
                  now.completed, now.aborts);
      end
      for (int c = 0; c < Chains; c++) begin
        temp_status(c, temp, tstat);
        if (tstat[4:3] != 2'd0 || tstat[7:5] != 3'd0)
          fail($sformatf(
               "chain %0d: CH_TSTAT 0x%08h at the end, expected no hold and no step", c, tstat));
      end
      $display("%0d readings, %0d CH_TSTAT reads of adapting chains", readings, tstat_reads);
      if (readings < 40 * Chains || tstat_reads < 100 * Chains)
        fail($sformatf("%0d readings and %0d CH_TSTAT reads are too few", readings, tstat_reads));
      $fclose(fd_temp);
    endtask

    task run();
      void'($value$plusargs("CASE=%s", case_name));
      $display("case %s", case_name);
      case (case_name)
        "step": case_step();
        "revisit": case_revisit_temperature();
        default: fail("no such case");
      endcase
      void'(gd_plant_finish());
    endtask
  endclass

endpackage
