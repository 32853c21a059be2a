`timescale 1ns / 1ps
`include "gd_defs.vh"

package loop_pkg;
  import gd_tb_pkg::*;
  import gd_top_tests_pkg::*;
  import gd_plant_pkg::*;

  // closed loop on the plant from the identity set, with the PA outputs dumped after every swap
  class loop_test extends gd_test;
    int sweeps = 2;
    int slot_period = 30720;
    int loop_delay = 40;
    int delay_setting = 40;
    int window = 16384;
    int symbols = 4;
    real rms_dbfs = -15.0;
    int poll_period = 2000;
    int window_gap = 0;
    int downlink;
    longint cycle_limit = 3000000;

    // ENV_SHIFT 2 keeps the uncut peaks of the -15 dBFS signal inside the LUT, and SOLVE_CTRL is
    // written with its reset value (two full steps, then mu of 1/2)
    int env_shift = 2;
    bit [31:0] solve_ctrl = 32'h0218_1001;
    bit [31:0] guard_margin = 32'h60;
    bit [Chains-1:0] adapting = '1;

    // CFR with its clipper at this level on every chain (0 leaves the CFR bypassed), and chains
    // disabled for the whole run
    int clip_level = 0;
    bit [Chains-1:0] disabled = '0;

    gd_sample_source source;
    gd_plant_link plant;
    int fd_events;
    int windows;
    int captures;
    semaphore export_lock = new(1);
    bit exporting = 1;
    int base_swaps[Chains];
    int swaps[Chains];
    int dumped[Chains];
    int rollbacks[Chains];

    // failed verdicts: each dumps a plant window with the new set and one with the set restored
    bit judge_verdicts = 1;
    bit verdict_hold = 1;
    int verdicts;
    int verdicts_dumped;
    bit [2:0] results[Chains];
    int verdict_rollbacks[Chains];
    semaphore plant_lock = new(1);

    function new(gd_env env, gd_sample_source source, gd_plant_link plant);
      super.new(env, "loop");
      foreach (verdict_rollbacks[c]) verdict_rollbacks[c] = -1;
      this.source = source;
      this.plant  = plant;
    endfunction

    task poll();
      bit [31:0] commit_status, irq_status, faults;
      read(RegCommitStatus, commit_status);
      read(RegIrqStatus, irq_status);
      read(RegFaultLo, faults);
      $fdisplay(fd_events, "global %0d %0d %0d %0d", vif.cycle, commit_status, irq_status, faults);
      for (int c = 0; c < Chains; c++) begin
        bit [31:0] status, updates, observations, error;
        read(chain_reg(c, ChStatus), status);
        read(chain_reg(c, ChUpdates), updates);
        read(chain_reg(c, ChObs), observations);
        read(chain_reg(c, ChErr), error);
        swaps[c] = int'(updates[15:0]) - base_swaps[c];
        rollbacks[c] = int'(updates[31:16]);
        $fdisplay(fd_events, "poll %0d %0d %0d %0d %0d %0d", vif.cycle, c, status, updates,
                  observations, error);
        watch_verdict(c, status, updates);
      end
    endtask

    // RESULT 6 newly seen, or seen again with a rollback pending that no earlier failed verdict
    // of the chain was seen with
    task watch_verdict(int chain, bit [31:0] status, bit [31:0] updates);
      if (judge_verdicts && status[22:20] == 3'd6 &&
          (results[chain] != 3'd6 || status[5] && int'(updates[31:16]) != verdict_rollbacks[chain]))
      begin
        verdict_rollbacks[chain] = int'(updates[31:16]);
        fork
          automatic int failed_chain = chain;
          automatic bit [31:0] counted = updates;
          dump_verdict(failed_chain, counted);
        join_none
      end
      results[chain] = status[22:20];
    endtask

    task plant_dump(string name, int length);
      while (gd_plant_dump_busy()) env.wait_cycles(100);
      if (gd_plant_dump(name, length, -1) != 0) begin
        report_error({"plant refused the dump ", name});
        return;
      end
      $fdisplay(fd_events, "verdict_window %s %0d %0d", name, gd_plant_cycle(), length);
      while (gd_plant_dump_busy()) env.wait_cycles(100);
    endtask

    // A failed verdict is dumped twice on the plant: before its rollback lands with the new set
    // still on air, and after it with the last-good set back. With verdict_hold the strobes are
    // held for the first window, so the rollback cannot land inside it. The swap and rollback
    // counts around each window tell whether a boundary fell inside it.
    task dump_verdict(int chain, bit [31:0] updates);
      localparam int Length = 8192;
      int number = verdicts++;
      bit [31:0] error, at_start, at_end;
      string name = $sformatf("verdict_%0d", number);
      longint start = vif.cycle;
      bit held = 0;
      plant_lock.get();
      if (verdict_hold) begin
        env.radio.hold();
        held = 1;
      end
      read(chain_reg(chain, ChErr), error);
      $fdisplay(fd_events, "verdict %0d %0d %0d %0d %0d %0d", number, chain, vif.cycle,
                gd_plant_cycle(), error[15:0], error[31:16]);
      read(chain_reg(chain, ChUpdates), at_start);
      plant_dump({name, "_new"}, Length);
      read(chain_reg(chain, ChUpdates), at_end);
      $fdisplay(fd_events, "verdict_counts %s_new %0d %0d %0d %0d %0d", name, at_start[15:0],
                at_start[31:16], at_end[15:0], at_end[31:16], updates[31:16]);
      if (held) env.radio.start(100);
      plant_lock.put();

      do begin
        env.wait_cycles(1000);
        read(chain_reg(chain, ChUpdates), at_start);
      end while (at_start[31:16] == updates[31:16] && vif.cycle - start < 4 * slot_period + Length);
      env.wait_cycles(1000);
      plant_lock.get();
      read(chain_reg(chain, ChUpdates), at_start);
      plant_dump({name, "_old"}, Length);
      read(chain_reg(chain, ChUpdates), at_end);
      $fdisplay(fd_events, "verdict_counts %s_old %0d %0d %0d %0d %0d", name, at_start[15:0],
                at_start[31:16], at_end[15:0], at_end[31:16], updates[31:16]);
      plant_lock.put();
      verdicts_dumped++;
    endtask

    task wait_verdict_dumps(longint limit = 400000);
      longint start = vif.cycle;
      while (verdicts_dumped < verdicts && vif.cycle - start < limit) env.wait_cycles(500);
      if (verdicts_dumped < verdicts)
        report_error($sformatf("%0d of %0d failed verdicts dumped", verdicts_dumped, verdicts));
    endtask

    function int fewest_swaps();
      int fewest = -1;
      foreach (swaps[c]) if (!disabled[c] && (fewest < 0 || swaps[c] < fewest)) fewest = swaps[c];
      return fewest;
    endfunction

    // A swap lands at the boundary after its strobe, so the radio is held and that boundary let
    // through before the window opens.
    task dump_window(string name);
      int held[Chains];
      longint hold_start;
      plant_lock.get();
      hold_start = vif.cycle;
      env.radio.hold();
      env.wait_cycles(400);
      poll();
      held = swaps;
      if (gd_plant_dump(name, window, 0) != 0) begin
        report_error({"plant refused the dump ", name});
        return;
      end
      $fdisplay(fd_events, "window %s %0d %0d", name, gd_plant_cycle(), window);
      while (gd_plant_dump_busy()) env.wait_cycles(256);
      poll();
      for (int c = 0; c < Chains; c++) begin
        $fdisplay(fd_events, "window_swaps %s %0d %0d", name, c, held[c]);
        if (swaps[c] != held[c])
          report_error($sformatf("%s: chain %0d swapped during the window", name, c));
      end
      dumped = held;
      env.radio.start(100);
      $fdisplay(fd_events, "hold %0d %0d", hold_start, vif.cycle + 100);
      plant_lock.put();
    endtask

    function bit [31:0] chain_ctrl(int chain);
      if (disabled[chain]) return 32'd0;
      return CtrlEnable | CtrlDpdEn | (adapting[chain] ? CtrlAdaptEn : 32'd0) |
          (clip_level > 0 ? CtrlCfrEn : 32'd0);
    endfunction

    task configure();
      write_expect(RegObsCdelay, delay_setting, 0, "OBS_CDELAY");
      write_expect(RegSolveCtrl, solve_ctrl, 0, "SOLVE_CTRL");
      if ($value$plusargs("GUARD_MARGIN=%h", guard_margin))
        write_expect(RegGuardMargin, guard_margin, 0, "GUARD_MARGIN");
      if (clip_level > 0) begin
        write_expect(RegClipLevel, clip_level, 0, "CLIP_LEVEL");
        $fdisplay(fd_events, "clip_level %0d", clip_level);
      end
      for (int c = 0; c < Chains; c++) begin
        bit [31:0] env_value = {11'd0, 5'h1f, 3'd0, 5'd1, 5'd0, 3'(env_shift)};
        write_expect(chain_reg(c, ChEnv), env_value, 0, "CH_ENV");
        write_expect(chain_reg(c, ChCtrl), chain_ctrl(c), 0, "CH_CTRL");
        $fdisplay(fd_events, "env %0d %0d", c, env_value);
        if (disabled[c]) $fdisplay(fd_events, "disabled %0d", c);
      end
      commit_held();
      $fdisplay(fd_events, "solve_ctrl %0d", solve_ctrl);
      $fdisplay(fd_events, "sweeps %0d", sweeps);
      $fdisplay(fd_events, "slot_period %0d", slot_period);
    endtask

    // The first init written after the builder's queue fills is answered OKAY and lost
    // (top_dpd_init_n8), so the inits go in groups of four, each built before the next.
    task start_identity();
      for (int c = 0; c < Chains; c++) begin
        if (!disabled[c]) command(c, CmdInit);
        if (c % 4 == 3 || c == Chains - 1)
          for (int k = c - c % 4; k <= c; k++) if (!disabled[k]) wait_ready(k);
      end
      env.radio.start(100);
      wait_strobe();
      env.wait_cycles(400);
      for (int c = 0; c < Chains; c++) begin
        bit [31:0] status, updates;
        read(chain_reg(c, ChStatus), status);
        read(chain_reg(c, ChUpdates), updates);
        if (!status[8] && !disabled[c])
          report_error($sformatf(
                       "chain %0d: no valid active bank after init, CH_STATUS 0x%08h", c, status));
        base_swaps[c] = int'(updates[15:0]);
        $fdisplay(fd_events, "baseline %0d %0d", c, base_swaps[c]);
      end
      poll();
    endtask

    // The solver reads the held capture, so each one is exported as soon as its switch opens and
    // the NumPy solution can be computed from exactly the same samples.
    task export_capture(int obs_input, int chain, longint fall);
      localparam bit [31:0] Base = 32'h0010_0000;
      localparam int ObsBeat = `GD_CAP_LEN;
      localparam int ClipBeat = ObsBeat + `GD_CAP_LEN / 4;
      localparam int TrailerBeat = ClipBeat + `GD_CAP_LEN / 128;
      localparam int Beats = TrailerBeat + 1;
      bit [31:0] observations, previous, status;
      bit [127:0] trailer;
      longint start;
      int fd;
      string name;
      export_lock.get();
      read(chain_reg(chain, ChObs), observations);
      read(RegDmaStatus, previous);
      write_expect(RegDmaAddr, Base, 0, "DMA_ADDR");
      write_expect(RegDmaLen, 16 * Beats, 0, "DMA_LEN");
      write_expect(RegDmaCmd, {23'd0, 1'(obs_input), 6'd0, 2'd2}, 0, "capture export");
      start = vif.cycle;
      do begin
        env.wait_cycles(64);
        read(RegDmaStatus, status);
      end while ((status[31:24] == previous[31:24] || status[8]) && vif.cycle - start < 100000);
      if (status[31:24] == previous[31:24] || status[16])
        report_error($sformatf("export of input %0d: DMA_STATUS 0x%08h", obs_input, status));
      name = $sformatf("capture%0d", ++captures);
      fd   = $fopen({out_dir(), "/", name, ".txt"}, "w");
      for (int n = 0; n < `GD_CAP_LEN; n++) begin
        bit [127:0] beat = env.axi.mem[longint'(Base>>4)+n];
        bit [127:0] group = env.axi.mem[longint'(Base>>4)+ObsBeat+n/4];
        bit [127:0] clips = env.axi.mem[longint'(Base>>4)+ClipBeat+n/128];
        bit [31:0] observed = group[32*(n%4)+:32];
        string line = "";
        for (int k = 0; k < 4; k++) begin
          int i = sample_i(beat[32*k+:32]);
          int q = sample_q(beat[32*k+:32]);
          line = {line, $sformatf("%0d %0d ", i, q)};
        end
        $fdisplay(fd, "%s%0d %0d %0d", line, sample_i(observed), sample_q(observed), clips[n%128]);
      end
      $fclose(fd);
      $fdisplay(fd_events, "capture %s %0d %0d %0d %0d %0d %0d", name, obs_input, chain, fall,
                vif.cycle, observations[15:0], observations[31:16]);

      // trailer fields
      trailer = env.axi.mem[longint'(Base>>4)+TrailerBeat];
      $fdisplay(fd_events, "trailer %s %0d %0d %0d %0d %0d %0d", name, trailer[5:0], trailer[15:8],
                trailer[16], trailer[17], trailer[62:32], trailer[24]);
      export_lock.put();
    endtask

    task watch_switch(int obs_input);
      bit enabled = 0;
      forever begin
        @(negedge vif.clk);
        if (enabled && vif.m_obs_en_s[obs_input] !== 1'b1 && exporting)
          export_capture(obs_input, int'(vif.m_obs_sel_s[6*obs_input+:6]), vif.cycle);
        enabled = vif.m_obs_en_s[obs_input] === 1'b1;
      end
    endtask

    task read_settings();
      longint limit;
      int chain;
      void'($value$plusargs("SWEEPS=%d", sweeps));
      if ($value$plusargs("CYCLES=%d", limit)) cycle_limit = limit;
      void'($value$plusargs("CDELAY=%d", delay_setting));
      void'($value$plusargs("ENV_SHIFT=%d", env_shift));
      void'($value$plusargs("SOLVE_CTRL=%h", solve_ctrl));
      void'($value$plusargs("CLIP_LEVEL=%d", clip_level));
      if ($value$plusargs("DISABLE=%d", chain)) disabled[chain] = 1'b1;
      void'($value$plusargs("SLOT=%d", slot_period));
      void'($value$plusargs("WINDOW_GAP=%d", window_gap));
      if ($value$plusargs("DOWNLINK=%d", downlink)) env.radio.set_tdd(downlink);
    endtask

    task run();
      string dir = out_dir();
      int seed = int'($urandom % 1000000);
      int sweep = 0;
      longint last_window = 0;
      read_settings();
      void'($value$plusargs("DATA_SEED=%d", seed));
      vif.budget = cycle_limit + 200000;
      env.radio.period = slot_period;
      env.scoreboard.check_outputs = 0;
      bring_up();

      fd_events = $fopen({dir, "/loop_events.txt"}, "w");
      if (fd_events == 0) begin
        report_error({"cannot write events in ", dir});
        return;
      end
      if (make_ofdm(seed, symbols, rms_dbfs, {dir, "/ofdm.txt"}) != 0) return;
      if (source.load({dir, "/ofdm.txt"}) <= 0) return;
      source.start(0);
      if (plant.init(seed, loop_delay, fd_events) != 0) return;

      configure();
      env.wait_cycles(2000);
      dump_window("loop_bypass");
      env.radio.hold();
      start_identity();
      dump_window("loop_identity");

      // captures exported as they end, and a window of PA outputs after every swap
      for (int i = 0; i < Obs; i++) begin
        fork
          automatic int obs_input = i;
          watch_switch(obs_input);
        join_none
      end
      write_expect(RegObsCtrl, 32'h0004_1001, 0, "OBS_CTRL");
      while (sweep < sweeps && vif.cycle < cycle_limit) begin
        env.wait_cycles(poll_period);
        poll();
        if (swaps != dumped && vif.cycle >= last_window + window_gap) begin
          dump_window($sformatf("loop_update%0d", ++windows));
          last_window = vif.cycle;
        end
        while (fewest_swaps() > sweep) begin
          sweep++;
          $fdisplay(fd_events, "sweep %0d %0d", sweep, vif.cycle);
          $display("sweep %0d complete at cycle %0d", sweep, vif.cycle);
        end
      end
      if (window_gap > 0 && swaps != dumped) dump_window($sformatf("loop_update%0d", ++windows));
      if (sweep < sweeps)
        report_error($sformatf("sweep %0d not complete after %0d cycles", sweep + 1, vif.cycle));
      wait_verdict_dumps();
      $display("%0d failed verdicts", verdicts);
      exporting = 0;
      export_lock.get();

      for (int c = 0; c < Chains; c++) begin
        bit [31:0] observations;
        read(chain_reg(c, ChObs), observations);
        $fdisplay(fd_events, "observations %0d %0d %0d", c, observations[15:0],
                  observations[31:16]);
        $display("chain %0d: %0d swaps, %0d rollbacks, %0d observations, %0d aborts", c, swaps[c],
                 rollbacks[c], observations[15:0], observations[31:16]);
      end
      $fclose(fd_events);
      if (gd_plant_finish() != 0) report_error("a plant dump was cut short");
    endtask
  endclass

endpackage
