`timescale 1ns / 1ps
`include "gd_defs.vh"

package loop_case_pkg;
  import gd_tb_pkg::*;
  import gd_top_tests_pkg::*;
  import gd_plant_pkg::*;
  import loop_pkg::*;

  typedef struct {
    int obs_input;
    int chain;
    longint rise;
    longint fall;
  } pick_t;

  typedef struct {
    longint cycle;
    int chain;
    bit [31:0] status;
    int swaps;
    int rollbacks;
  } poll_t;

  typedef struct {
    int swaps;
    int rollbacks;
    int completed;
    int aborts;
  } counts_t;

  // observation loop cases on the plant, one per run, chosen with +CASE=name
  class loop_case_test extends loop_test;
    localparam int Retries = 2;
    localparam int Share = 16;
    localparam int Settle = 1024;
    localparam int LongSettle = 60000;
    localparam int CaptureLength = `GD_CAP_LEN;
    localparam int Served = Chains / Obs;

    // pick times at the default settings (interface specification, Scheduling)
    localparam int PickOneInput = 40100;
    localparam int SolveTime = 27034;
    localparam int FillTime = PickOneInput - SolveTime;

    // revisit targets of the requirements, with the downlink gate held open
    localparam int TargetOneInput = 4000000;
    localparam int TargetTwoInputs = 2200000;

    string case_name = "uplink";
    pick_t picks[$];
    poll_t polls[$];
    int open_pick[Obs];
    int cut_chain = -1;
    longint enabled_at = -1;
    bit planted_done = 0;
    longint gate_fall;
    int base[Chains];

    function new(gd_env env, gd_sample_source source, gd_plant_link plant);
      super.new(env, source, plant);
      name = "loop_case";
      judge_verdicts = 0;
      verdict_hold = 0;
      foreach (open_pick[i]) open_pick[i] = -1;
    endfunction

    function void fail(string text);
      report_error({case_name, ": ", text});
    endfunction

    // picks seen on the switch ports
    task watch_picks();
      forever begin
        @(negedge vif.clk);
        for (int i = 0; i < Obs; i++) begin
          bit enable = vif.m_obs_en_s[i] === 1'b1;
          if (enable && open_pick[i] < 0) begin
            pick_t pick;
            pick.obs_input = i;
            pick.chain = int'(vif.m_obs_sel_s[6*i+:6]);
            pick.rise = vif.cycle;
            pick.fall = -1;
            picks.push_back(pick);
            open_pick[i] = picks.size() - 1;
          end else if (!enable && open_pick[i] >= 0) begin
            picks[open_pick[i]].fall = vif.cycle;
            $fdisplay(fd_events, "pick %0d %0d %0d %0d", i, picks[open_pick[i]].chain,
                      picks[open_pick[i]].rise, vif.cycle);
            open_pick[i] = -1;
          end
        end
      end
    endtask

    // CH_STATUS and swaps of every chain about every 1,000 cycles, with a change of the result
    // or of CH_UPDATES logged as it is seen
    task watch_status();
      bit [31:0] seen[Chains];
      foreach (seen[c]) seen[c] = 32'd0;
      forever begin
        env.wait_cycles(1000);
        for (int c = 0; c < Chains; c++) begin
          poll_t entry;
          bit [31:0] updates;
          entry.cycle = vif.cycle;
          entry.chain = c;
          read(chain_reg(c, ChStatus), entry.status);
          read(chain_reg(c, ChUpdates), updates);
          entry.swaps = int'(updates[15:0]);
          entry.rollbacks = int'(updates[31:16]);
          polls.push_back(entry);
          if (entry.status[22:20] != results[c] || updates != seen[c])
            $fdisplay(
                fd_events,
                "status %0d %0d %0d %0d %0d",
                entry.cycle,
                c,
                entry.status[22:20],
                updates[15:0],
                updates[31:16]
            );
          watch_verdict(c, entry.status, updates);
          seen[c] = updates;
        end
      end
    endtask

    task counts(int chain, output counts_t value);
      bit [31:0] updates, observations;
      read(chain_reg(chain, ChUpdates), updates);
      read(chain_reg(chain, ChObs), observations);
      value.swaps = int'(updates[15:0]);
      value.rollbacks = int'(updates[31:16]);
      value.completed = int'(observations[15:0]);
      value.aborts = int'(observations[31:16]);
    endtask

    task status(int chain, output bit [31:0] value);
      read(chain_reg(chain, ChStatus), value);
    endtask

    task wait_until(longint cycle);
      while (vif.cycle < cycle) @(negedge vif.clk);
    endtask

    // first pick from index FROM on of CHAIN (any chain for -1) on OBS_INPUT, -1 after LIMIT
    task next_pick(int chain, int obs_input, int from, output int index,
                   input longint limit = 800000);
      longint start = vif.cycle;
      int k = from;
      index = -1;
      forever begin
        for (; k < picks.size(); k++)
        if (picks[k].obs_input == obs_input && (chain < 0 || picks[k].chain == chain)) begin
          index = k;
          return;
        end
        if (vif.cycle - start >= limit) break;
        @(negedge vif.clk);
      end
      fail($sformatf("no pick of chain %0d on input %0d within %0d cycles", chain, obs_input, limit
           ));
    endtask

    task wait_fall(int index, longint limit = 200000);
      longint start = vif.cycle;
      while (picks[index].fall < 0 && vif.cycle - start < limit) @(negedge vif.clk);
      if (picks[index].fall < 0) fail($sformatf("switch still on %0d cycles later", limit));
    endtask

    task wait_counts(int chain, int swaps, int rollbacks, int completed, output counts_t now,
                     input longint limit = 800000);
      longint start = vif.cycle;
      do begin
        env.wait_cycles(1000);
        counts(chain, now);
      end while ((now.swaps < swaps || now.rollbacks < rollbacks || now.completed < completed) &&
                 vif.cycle - start < limit);
      if (now.swaps < swaps || now.rollbacks < rollbacks || now.completed < completed)
        fail($sformatf(
             "chain %0d: %0d swaps, %0d rollbacks, %0d observations after %0d cycles, expected %0d, %0d, %0d",
             chain,
             now.swaps,
             now.rollbacks,
             now.completed,
             limit,
             swaps,
             rollbacks,
             completed
             ));
    endtask

    // result of the observation that has just completed
    task wait_result(int chain, output bit [2:0] result, input longint limit = 300000);
      bit [31:0] value;
      longint start = vif.cycle;
      do begin
        env.wait_cycles(500);
        status(chain, value);
      end while (value[22:20] == 3'd0 && vif.cycle - start < limit);
      result = value[22:20];
      $fdisplay(fd_events, "result %0d %0d %0d", vif.cycle, chain, result);
    endtask

    task wait_idle(int chain, longint limit = 600000);
      bit [31:0] value;
      longint start = vif.cycle;
      do begin
        env.wait_cycles(500);
        status(chain, value);
      end while (value[4] && vif.cycle - start < limit);
      if (value[4]) fail($sformatf("chain %0d still in flight", chain));
    endtask

    task scheduler(bit on);
      write_expect(RegObsCtrl, on ? 32'h0004_1001 : 32'h0004_1000, 0, "OBS_CTRL");
      if (on) enabled_at = vif.cycle;
    endtask

    // the downlink gate falls inside the capture of a pick and stays low for LENGTH cycles
    task uplink_in_capture(int index, int length);
      wait_until(picks[index].rise + Settle + delay_setting + 1200);
      if (picks[index].fall >= 0) begin
        fail("the capture ended before the gate was to fall");
        return;
      end
      env.radio.dl_mode = 2;
      gate_fall = vif.cycle + 1;
      env.wait_cycles(length);
      env.radio.dl_mode = 0;
    endtask

    // A capture may wait for the buffer after settle, so the gate is cut every 3,000 cycles for as
    // long as the switch stays on the chain, which no capture of 4,096 samples can avoid.
    task cut_captures();
      int from = 0;
      forever begin
        int index;
        next_pick(cut_chain, 0, from, index, 64'h7fff_ffff);
        if (cut_chain < 0 || index < 0) return;
        from = index + 1;
        wait_until(picks[index].rise + Settle + delay_setting + 1200);
        while (picks[index].fall < 0) begin
          env.radio.dl_mode = 2;
          env.wait_cycles(300);
          env.radio.dl_mode = 0;
          env.wait_cycles(2700);
        end
      end
    endtask

    task set_up();
      string dir = out_dir();
      int seed = int'($urandom % 1000000);
      read_settings();
      void'($value$plusargs("DATA_SEED=%d", seed));
      vif.budget = cycle_limit + 200000;
      env.radio.period = slot_period;
      env.scoreboard.check_outputs = 0;
      bring_up();
      fd_events = $fopen({dir, "/loop_events.txt"}, "w");
      if (fd_events == 0) $fatal(1, "cannot write events in %s", dir);
      if (make_ofdm(seed, symbols, rms_dbfs, {dir, "/ofdm.txt"}) != 0) $fatal(1, "no signal");
      if (source.load({dir, "/ofdm.txt"}) <= 0) $fatal(1, "no signal");
      source.start(0);
      if (plant.init(seed, loop_delay, fd_events) != 0) $fatal(1, "no plant");
      fork
        watch_picks();
      join_none
      configure();
      $fdisplay(fd_events, "guard_margin %0d", guard_margin);
      env.wait_cycles(2000);
      env.radio.hold();
      start_identity();
      for (int c = 0; c < Chains; c++) begin
        counts_t now;
        counts(c, now);
        base[c] = now.swaps;
      end
      fork
        watch_status();
      join_none
    endtask

    // uplink period starting mid-capture
    task case_uplink();
      counts_t earlier, later;
      int index, again, chain;
      scheduler(1);
      next_pick(-1, 0, 0, index);
      if (index < 0) return;
      chain = picks[index].chain;
      counts(chain, earlier);
      uplink_in_capture(index, 3000);
      wait_fall(index);
      if (picks[index].fall - gate_fall > 256)
        fail($sformatf("switch off %0d cycles after the gate fell", picks[index].fall - gate_fall));
      counts(chain, later);
      if (later.aborts != earlier.aborts + 1 || later.completed != earlier.completed)
        fail($sformatf(
             "chain %0d: %0d aborts and %0d observations, expected %0d and %0d",
             chain,
             later.aborts,
             later.completed,
             earlier.aborts + 1,
             earlier.completed
             ));
      next_pick(-1, 0, index + 1, again);
      if (again >= 0 && picks[again].chain != chain)
        fail($sformatf(
             "chain %0d picked after the abort, expected chain %0d with its age kept",
             picks[again].chain,
             chain
             ));
      wait_counts(chain, earlier.swaps + 1, 0, earlier.completed + 1, later);
    endtask

    // chain disabled mid-capture by a commit
    task case_disable();
      counts_t earlier, later;
      bit [31:0] value;
      int index, chain, other;
      longint strobe;
      scheduler(1);
      next_pick(-1, 0, 0, index);
      if (index < 0) return;
      chain = picks[index].chain;
      counts(chain, earlier);
      wait_until(picks[index].rise + Settle + delay_setting + 1200);
      write_expect(chain_reg(chain, ChCtrl), 32'd0, 0, "CH_CTRL");
      commit();
      env.radio.start(4);
      strobe = vif.cycle + 5;
      wait_fall(index);
      if (picks[index].fall - strobe > BoundaryAdvance + Latency + 256)
        fail($sformatf("switch off %0d cycles after the strobe", picks[index].fall - strobe));
      wait_pending_clear();
      counts(chain, later);
      if (later.aborts != earlier.aborts + 1 || later.completed != earlier.completed)
        fail($sformatf(
             "chain %0d: %0d aborts and %0d observations, expected %0d and %0d",
             chain,
             later.aborts,
             later.completed,
             earlier.aborts + 1,
             earlier.completed
             ));

      // left out while disabled
      other = index + 1;
      repeat (2 * Served) begin
        next_pick(-1, 0, other, other);
        if (other < 0) break;
        if (picks[other].chain == chain) fail("disabled chain picked");
        other++;
      end
      status(chain, value);
      if (value[4]) fail($sformatf("disabled chain in flight, CH_STATUS 0x%08h", value));

      write_expect(chain_reg(chain, ChCtrl), chain_ctrl(chain), 0, "CH_CTRL");
      commit_and_wait();
      wait_counts(chain, later.swaps + 1, 0, later.completed + 1, later);
    endtask

    // neighbor A muted by the power guard inside a capture, then muted for the whole next one
    task case_mute();
      localparam int Chain = 0;
      localparam int Neighbor = 1;
      counts_t earlier, later;
      bit [31:0] power_chain, power_neighbor, value;
      real limit;
      longint strobe, slot;
      int index, again;

      source.gain[Neighbor] = 2.0;
      env.wait_cycles(2 * slot_period + 200);
      read(chain_reg(Chain, ChPower), power_chain);
      read(chain_reg(Neighbor, ChPower), power_neighbor);
      $fdisplay(fd_events, "power %0d %0d", power_chain, power_neighbor);
      if (real'(power_neighbor) < 2.5 * real'(power_chain)) begin
        fail($sformatf(
             "slot power %0d of the boosted neighbor against %0d", power_neighbor, power_chain));
        return;
      end
      counts(Chain, earlier);
      scheduler(1);
      next_pick(Chain, 0, 0, index);
      if (index < 0) return;
      wait_until(picks[index].rise + Settle + delay_setting + 1200);

      // the limit sits between the two powers for the shortened slot that the next strobe ends
      slot  = vif.cycle + 40 - env.radio.last_strobe;
      limit = $sqrt(real'(power_chain) * real'(power_neighbor)) * real'(slot) / real'(slot_period);
      write_expect(RegGuardPwrLimit, 32'(longint'(limit)), 0, "GUARD_PWR_LIMIT");
      env.radio.start(4);
      strobe = vif.cycle + 5;
      wait_until(strobe + 20);
      write_expect(RegGuardPwrLimit, 32'hffff_ffff, 0, "GUARD_PWR_LIMIT");
      status(Neighbor, value);
      if (!value[1]) fail($sformatf("neighbor not muted, CH_STATUS 0x%08h", value));
      status(Chain, value);
      if (value[1]) fail($sformatf("chain muted, CH_STATUS 0x%08h", value));
      wait_fall(index);
      if (picks[index].fall - strobe > 256)
        fail($sformatf("switch off %0d cycles after the mute", picks[index].fall - strobe));
      counts(Chain, later);
      if (later.aborts != earlier.aborts + 1 || later.completed != earlier.completed)
        fail($sformatf(
             "%0d aborts and %0d observations, expected %0d and %0d",
             later.aborts,
             later.completed,
             earlier.aborts + 1,
             earlier.completed
             ));

      // muted for the whole next capture, so the update leaves the neighbor's columns out
      next_pick(Chain, 0, index + 1, again);
      if (again < 0) return;
      wait_fall(again);
      wait_counts(Chain, earlier.swaps + 1, 0, earlier.completed + 1, later);
      status(Chain, value);
      if (value[22:20] != 3'd1) fail($sformatf("CH_STATUS 0x%08h, RESULT not updated", value));
      status(Neighbor, value);
      if (!value[1]) fail($sformatf("neighbor unmuted during the case, CH_STATUS 0x%08h", value));
      source.gain[Neighbor] = 1.0;
      command(Neighbor, CmdClearFault);
      $fdisplay(fd_events, "unmuted %0d", vif.cycle);

      // the next capture shows the set in use, for dv/py/check_mute.py
      next_pick(Chain, 0, picks.size(), again);
      if (again < 0) return;
      wait_fall(again);
      export_capture(0, Chain, picks[again].fall);
      counts(Chain, later);
      if (later.aborts != earlier.aborts + 1)
        fail($sformatf(
             "%0d aborts, the capture after the unmute did not complete",
             later.aborts - earlier.aborts
             ));
    endtask

    // update withheld for a chain driven at GAIN, with the results allowed
    task withheld(int chain, real gain, bit [7:0] allowed);
      counts_t earlier, later;
      bit [31:0] irq;
      bit [ 2:0] result;
      source.gain[chain] = gain;
      counts(chain, earlier);
      scheduler(1);
      wait_counts(chain, 0, 0, earlier.completed + 1, later);
      wait_result(chain, result);
      if (!allowed[result]) fail($sformatf("chain %0d: RESULT %0d", chain, result));
      wait_counts(chain, 0, 0, earlier.completed + 2, later);
      if (later.swaps != earlier.swaps)
        fail($sformatf(
             "chain %0d: %0d swaps with the update withheld", chain, later.swaps - earlier.swaps));
      read(RegIrqStatus, irq);
      if (!irq[IrqWithheld]) fail($sformatf("IRQ_STATUS 0x%08h without WITHHELD", irq));
    endtask

    // low drive, where the rank test may also fail
    task case_low_drive();
      withheld(1, 1.0 / 8.0, 8'b0000_1100);
    endtask

    // orders 2 and 3 of branch 0 are exactly proportional while the LUT index stays 0
    task case_rank();
      write_expect(RegSolveMinDrive, 32'd0, 0, "SOLVE_MIN_DRIVE");
      withheld(1, 1.0 / 32.0, 8'b0000_1000);
    endtask

    task case_bound();
      counts_t later;
      write_expect(RegSolveCoefBound, 32'h0080_0000, 0, "SOLVE_COEF_BOUND");
      withheld(2, 1.0, 8'b0001_0000);
      write_expect(RegSolveCoefBound, 32'h0800_0000, 0, "SOLVE_COEF_BOUND");
      wait_counts(2, base[2] + 1, 0, 0, later);
    endtask

    // one adapting chain is never picked again before its own update has been swapped in
    task case_single();
      localparam int Chain = 1;
      counts_t now;
      int updates = 4;
      scheduler(1);
      wait_counts(Chain, base[Chain] + updates, 0, 0, now, 1200000);
      scheduler(0);
      // the first poll after a pick comes before that pick's own update can swap
      foreach (picks[k]) begin
        int swaps_after = -1;
        if (picks[k].chain != Chain) fail($sformatf("chain %0d picked", picks[k].chain));
        if (k == 0) continue;
        foreach (polls[p])
        if (polls[p].chain == Chain && polls[p].cycle >= picks[k].rise) begin
          swaps_after = polls[p].swaps;
          break;
        end
        if (swaps_after >= 0 && swaps_after < base[Chain] + k)
          fail($sformatf(
               "pick %0d at cycle %0d with %0d swaps, the update of pick %0d not in",
               k + 1,
               picks[k].rise,
               swaps_after - base[Chain],
               k
               ));
      end
      $display("single chain: %0d picks, %0d swaps", picks.size(), now.swaps - base[Chain]);
    endtask

    // software rollback accepted while the chain's solve runs
    task case_rollback_solve();
      localparam int Chain = 0;
      counts_t earlier, later;
      bit [31:0] value, previous;
      int index, from;
      longint requested;
      scheduler(1);
      wait_counts(Chain, base[Chain] + 1, 0, 0, earlier);
      from = picks.size();
      next_pick(Chain, 0, from, index);
      if (index < 0) return;
      wait_fall(index);
      env.wait_cycles(1000);
      counts(Chain, earlier);
      status(Chain, previous);
      if (!previous[4] || previous[7:6] != 2'd0 || !previous[10])
        fail($sformatf("solve not seen running, CH_STATUS 0x%08h", previous));
      command(Chain, CmdRollback);
      requested = vif.cycle;
      status(Chain, value);
      if (value[18]) fail($sformatf("rollback refused, CH_STATUS 0x%08h", value));
      wait_counts(Chain, 0, earlier.rollbacks + 1, 0, later, 4 * slot_period);
      status(Chain, value);
      if (value[13:12] != previous[17:16])
        fail($sformatf(
             "active bank %0d after the rollback, last-good was %0d", value[13:12], previous[17:16]
             ));
      if (later.swaps != earlier.swaps) fail("the update was swapped in before the rollback");

      // nothing swaps in until a capture after the rollback has completed
      next_pick(Chain, 0, picks.size(), index);
      if (index < 0) return;
      wait_fall(index);
      counts(Chain, later);
      if (later.swaps != earlier.swaps)
        fail($sformatf("%0d swaps before a capture after the rollback", later.swaps - earlier.swaps
             ));
      wait_counts(Chain, earlier.swaps + 1, 0, 0, later);
    endtask

    // a new set is judged without a stored metric, so its first verdict never rolls back
    task judge_new_set(int chain);
      counts_t earlier, later;
      bit [31:0] value;
      bit [ 2:0] result;
      counts(chain, earlier);
      status(chain, value);
      if (value[3]) fail($sformatf("new set on probation, CH_STATUS 0x%08h", value));
      scheduler(1);
      wait_counts(chain, 0, 0, earlier.completed + 1, later);
      wait_result(chain, result);
      if (result != 3'd1) fail($sformatf("first observation of the new set: RESULT %0d", result));
      wait_counts(chain, earlier.swaps + 1, 0, 0, later);
      if (later.rollbacks != earlier.rollbacks)
        fail("rollback after the first verdict on a new set");
    endtask

    task quiet(int chain);
      scheduler(0);
      wait_idle(chain);
      env.radio.hold();
    endtask

    task install_identity(int chain);
      counts_t earlier, later;
      counts(chain, earlier);
      command(chain, CmdInit);
      wait_ready(chain);
      env.radio.start(100);
      wait_counts(chain, earlier.swaps + 1, 0, 0, later, 4 * slot_period);
    endtask

    task case_init();
      localparam int Chain = 0;
      counts_t now;
      scheduler(1);
      wait_counts(Chain, base[Chain] + 2, 0, 0, now);
      quiet(Chain);
      install_identity(Chain);
      judge_new_set(Chain);
    endtask

    task case_env_shift();
      localparam int Chain = 0;
      counts_t now;
      bit [31:0] value, previous;
      bit [31:0] env_value = {11'd0, 5'h1f, 3'd0, 5'd1, 5'd0, 3'(env_shift + 1)};
      scheduler(1);
      wait_counts(Chain, base[Chain] + 2, 0, 0, now);
      scheduler(0);
      wait_idle(Chain);
      status(Chain, previous);
      write_expect(chain_reg(Chain, ChCtrl), CtrlEnable | CtrlAdaptEn, 0, "CH_CTRL");
      commit_and_wait();
      write_expect(chain_reg(Chain, ChEnv), env_value, 0, "CH_ENV");
      write_expect(chain_reg(Chain, ChCtrl), chain_ctrl(Chain), 0, "CH_CTRL");
      commit_and_wait();
      status(Chain, value);
      if (value[10:8] != 3'd0 || value[31:24] == previous[31:24])
        fail($sformatf("CH_STATUS 0x%08h after the shift changed, 0x%08h before", value, previous));
      env.radio.hold();
      install_identity(Chain);
      judge_new_set(Chain);
    endtask

    // a set that drives the receiver to full scale is rolled back at the renewal
    // The PA compresses hard, so the loud set raises its output peaks by only about 40 %. The
    // receiver gain is raised while that set is active and brought back at the third abort,
    // before the overrange count that carries across the renewal can fault the chain.
    task case_overrange();
      localparam int Chain = 1;
      localparam bit [31:0] Address = 32'h0002_0000;
      gd_coef_set loud = new;
      counts_t earlier, later;
      bit [31:0] value, irq;
      longint start;
      scheduler(1);
      wait_counts(Chain, base[Chain] + 1, 0, 0, earlier);
      quiet(Chain);
      loud.identity();
      loud.coef_i[0] = 32'h0200_0000;
      load_image_dma(Chain, loud, Address);
      model_image(Chain, loud);
      wait_ready(Chain);
      env.radio.start(100);
      wait_counts(Chain, earlier.swaps + 1, 0, 0, earlier, 4 * slot_period);
      status(Chain, value);
      if (!value[3]) fail($sformatf("loud set not on probation, CH_STATUS 0x%08h", value));
      gd_plant_set_rx_scale(3.0);
      scheduler(1);
      start = vif.cycle;
      do begin
        env.wait_cycles(300);
        counts(Chain, later);
      end while (later.aborts < earlier.aborts + Retries + 1 &&
                 later.completed == earlier.completed && vif.cycle - start < 600000);
      gd_plant_set_rx_scale(1.0);
      if (later.completed != earlier.completed) fail("a capture of the loud set completed");
      wait_counts(Chain, 0, earlier.rollbacks + 1, 0, later);
      status(Chain, value);
      read(RegIrqStatus, irq);
      if (later.aborts < earlier.aborts + Retries + 1)
        fail($sformatf("%0d aborts before the rollback", later.aborts - earlier.aborts));
      if (!value[23] || value[2])
        fail($sformatf("CH_STATUS 0x%08h, expected RENEWED and not FAULTED", value));
      if (!irq[7]) fail($sformatf("IRQ_STATUS 0x%08h without RENEWED", irq));
    endtask

    // The active set of the chain, copied into table point 7 by CH_CMD.SAVE and read back by a
    // table export. SAVE needs a judged active set.
    task active_set(int chain, output int coef_i[40], output int coef_q[40]);
      localparam int Point = 7;
      localparam bit [31:0] Base = 32'h0f00_0000;
      localparam int Beats = 161;
      longint line = longint'(Base >> 4);
      bit [31:0] value, previous;
      longint start = vif.cycle;
      do begin
        env.wait_cycles(200);
        status(chain, value);
      end while (!value[11] && vif.cycle - start < 400000);
      if (!value[11])
        fail($sformatf("chain %0d: active set never judged, CH_STATUS 0x%08h", chain, value));
      gd_model_set_judged(chain);
      write_expect(chain_reg(chain, ChCmd), CmdSave | 32'(Point << 8), 0, "CH_CMD.SAVE");
      start = vif.cycle;
      do begin
        env.wait_cycles(200);
        read(chain_reg(chain, ChTemp), value);
      end while (!value[24+Point] && vif.cycle - start < 20000);
      if (!value[24+Point])
        fail($sformatf(
             "chain %0d: point %0d not valid after SAVE, CH_TEMP 0x%08h", chain, Point, value));
      for (int k = 0; k < Beats; k++) env.axi.mem.delete(line + k);
      read(RegDmaStatus, previous);
      write(RegDmaAddr, Base);
      write(RegDmaLen, Beats * 16);
      write_expect(RegDmaCmd, {18'd0, 6'(chain), 5'd0, 3'd5}, 0, "table export");
      start = vif.cycle;
      do
        read(RegDmaStatus, value);
      while ((value[31:24] == previous[31:24] || value[8]) && vif.cycle - start < 100000);
      if (value[31:24] == previous[31:24] || value[16] || !env.axi.mem.exists(line + Beats - 1))
        fail($sformatf("chain %0d: table export, DMA_STATUS 0x%08h", chain, value));
      for (int m = 0; m < 20; m++) begin
        bit [127:0] beat = env.axi.mem.exists(
            line + 20 * Point + m
        ) ? env.axi.mem[line+20*Point+m] : '0;
        coef_i[2*m]   = int'(beat[31:0]);
        coef_q[2*m]   = int'(beat[63:32]);
        coef_i[2*m+1] = int'(beat[95:64]);
        coef_q[2*m+1] = int'(beat[127:96]);
      end
    endtask

    // A set worse than the chain's own: every coefficient scaled by 1 dB (gain), turned by 10
    // degrees (phase), or the third order of the main branch scaled by 1.5 (order).
    task worse_image(int chain, string kind, bit [31:0] address);
      gd_coef_set worse = new;
      int coef_i[40], coef_q[40];
      real gain_i = 1.0, gain_q = 0.0;
      active_set(chain, coef_i, coef_q);
      case (kind)
        "gain":  gain_i = 1.1220184543019633;  // 1 dB
        "phase": begin
          gain_i = $cos(10.0 * 3.14159265358979 / 180.0);
          gain_q = $sin(10.0 * 3.14159265358979 / 180.0);
        end
        default: ;
      endcase
      for (int k = 0; k < 40; k++) begin
        real re = real'(coef_i[k]), im = real'(coef_q[k]);
        if (kind == "order" && k == 2) begin
          re *= 1.5;
          im *= 1.5;
        end
        worse.coef_i[k] = int'(re * gain_i - im * gain_q);
        worse.coef_q[k] = int'(re * gain_q + im * gain_i);
      end
      $fdisplay(fd_events, "worse_image %0d %s %0d", chain, kind, vif.cycle);
      load_image_dma(chain, worse, address);
      model_image(chain, worse);
      wait_ready(chain);
    endtask

    // Sets worse than the converged one, loaded as images, each rolled back at the chain's next
    // observation; check_verdicts.py measures the ACLR of each against the set restored. Updates
    // are withheld once the chain has converged, so the set in use stays the one judged.
    task case_bad_images();
      localparam int Chain = 1;
      localparam bit [31:0] Address = 32'h0003_0000;
      string kinds[3] = '{"gain", "phase", "order"};
      counts_t earlier, swapped, later;
      bit [31:0] value;
      judge_verdicts = 1;
      verdict_hold   = 1;
      scheduler(1);
      wait_counts(Chain, base[Chain] + 2, 0, 0, earlier);
      write_expect(RegSolveMinDrive, 32'hffff_ffff, 0, "SOLVE_MIN_DRIVE");
      foreach (kinds[k]) begin
        longint start = vif.cycle;
        do begin
          env.wait_cycles(1000);
          status(Chain, value);
        end while ((!value[11] || value[7:6] != 2'd0) && vif.cycle - start < 600000);
        scheduler(0);
        wait_idle(Chain);
        worse_image(Chain, kinds[k], Address + 32'(k) * 32'h400);
        counts(Chain, earlier);
        wait_counts(Chain, earlier.swaps + 1, 0, 0, swapped, 4 * slot_period);
        status(Chain, value);
        if (!value[3])
          fail($sformatf("%s: the worse set is not on probation, CH_STATUS 0x%08h", kinds[k], value
               ));
        scheduler(1);
        wait_counts(Chain, 0, swapped.rollbacks + 1, 0, later);
        $display("%s: swapped after %0d observations, rolled back after %0d", kinds[k],
                 swapped.completed, later.completed);
        $fdisplay(fd_events, "bad_image %s %0d %0d %0d", kinds[k], swapped.completed,
                  later.completed, later.rollbacks - swapped.rollbacks);
        if (later.rollbacks != swapped.rollbacks + 1 || later.completed != swapped.completed + 1)
          fail($sformatf(
               "%s: %0d rollbacks after %0d observations of the worse set, expected one after one",
               kinds[k],
               later.rollbacks - swapped.rollbacks,
               later.completed - swapped.completed
               ));

        // the recheck on the set restored, whose update is withheld
        wait_counts(Chain, 0, 0, later.completed + 1, earlier);
        wait_verdict_dumps();
      end
      scheduler(0);
      if (verdicts != 3) fail($sformatf("%0d failed verdicts, expected 3", verdicts));
    endtask

    // picks of other chains on the input of CHAIN while it waited, eligible, for pick INDEX
    function int waited_picks(int index);
      int chain = picks[index].chain;
      longint eligible = enabled_at;
      int count = 0;
      for (int k = index - 1; k >= 0; k--)
      if (picks[k].chain == chain && picks[k].obs_input == picks[index].obs_input) begin
        eligible = -1;
        foreach (polls[p])
        if (polls[p].chain == chain && polls[p].cycle > picks[k].fall &&
              polls[p].cycle < picks[index].rise && !polls[p].status[4]) begin
          eligible = polls[p].cycle;
          break;
        end
        break;
      end
      if (eligible < 0) return 0;
      foreach (picks[k])
      if (k < index && picks[k].obs_input == picks[index].obs_input && picks[k].rise > eligible)
        count++;
      return count;
    endfunction

    function int pick_bound();
      return (1 + Retries) * Served + (Served + Share - 1) / Share;
    endfunction

    // every other chain is picked within the bound while one chain's captures keep aborting
    task case_starved();
      localparam int Chain = 0;
      bit [31:0] value, irq;
      counts_t now;
      int worst = 0;
      cut_chain = Chain;
      fork
        cut_captures();
      join_none
      scheduler(1);
      for (int c = 1; c < Served; c++) begin
        longint left = enabled_at + 1200000 - vif.cycle;
        wait_counts(c, base[c] + 2, 0, 0, now, left > 1000 ? left : 1000);
      end
      scheduler(0);
      cut_chain = -1;
      for (int c = 1; c < Served; c++) begin
        int first = -1;
        foreach (picks[k])
        if (picks[k].chain == c) begin
          first = k;
          break;
        end
        if (first < 0)
          fail($sformatf(
               "chain %0d never picked in %0d picks, bound %0d", c, picks.size(), pick_bound()));
      end
      foreach (picks[k])
        if (picks[k].obs_input == 0 && picks[k].chain != Chain) begin
          int waited = waited_picks(k);
          if (waited > worst) worst = waited;
          if (waited > pick_bound())
            fail($sformatf(
                 "chain %0d picked after %0d picks of others, bound %0d",
                 picks[k].chain,
                 waited,
                 pick_bound()
                 ));
        end
      $display("starved chain: at most %0d picks of others before a pick, bound %0d", worst,
               pick_bound());
      status(Chain, value);
      read(RegIrqStatus, irq);
      if (!value[23]) fail($sformatf("CH_STATUS 0x%08h without RENEWED", value));
      if (!irq[7]) fail($sformatf("IRQ_STATUS 0x%08h without RENEWED", irq));
      for (int c = 1; c < Served; c++) begin
        status(c, value);
        if (value[23]) fail($sformatf("chain %0d renewed, CH_STATUS 0x%08h", c, value));
      end
    endtask

    // a failed verdict rolls the chain back, and its recheck is picked ahead of the oldest chains
    task case_recheck();
      localparam int Chain = 1;
      counts_t earlier, later;
      bit [31:0] value, error;
      int index, recheck, input_index = Chain / Served, others = 0;
      longint failed, rolled, picked, updated;
      scheduler(1);
      wait_counts(Chain, base[Chain] + 2, 0, 0, earlier);

      status(Chain, value);
      if (!value[3]) fail($sformatf("not on probation after an update, CH_STATUS 0x%08h", value));

      // The pick is given a settle far longer than an alignment, and the margin goes to zero
      // inside it once no other chain of the input is in flight on probation, that is,
      // waiting for its verdict. Only this chain's verdict on the input can then meet the zero
      // margin, whatever the order of the polls.
      write_expect(RegObsSettle, LongSettle, 0, "OBS_SETTLE");
      next_pick(Chain, input_index, picks.size(), index);
      if (index < 0) return;
      wait_until(picks[index].rise + Settle);
      forever begin
        int busy = 0;
        for (int c = input_index * Served; c < (input_index + 1) * Served; c++)
        if (c != Chain) begin
          status(c, value);
          if (value[4] && value[3]) busy++;
        end
        if (busy == 0 || vif.cycle - picks[index].rise > LongSettle - 8000) break;
        env.wait_cycles(1000);
      end
      if (vif.cycle - picks[index].rise > LongSettle - 8000) begin
        fail("another chain of the input still waits for its verdict late in the settle");
        return;
      end
      counts(Chain, earlier);
      write_expect(RegGuardMargin, 32'h0, 0, "GUARD_MARGIN");
      read(RegGuardMargin, value);
      if (value[7:0] != 8'h0 || picks[index].fall >= 0) begin
        fail($sformatf(
             "GUARD_MARGIN 0x%02h read back with the switch %s",
             value[7:0],
             picks[index].fall >= 0 ? "off" : "on"
             ));
        return;
      end
      wait_fall(index, LongSettle + 200000);
      write_expect(RegObsSettle, Settle, 0, "OBS_SETTLE");

      // a MARGIN of 0 fails every verdict, which shows RESULT 6
      do begin
        env.wait_cycles(200);
        status(Chain, value);
      end while (value[22:20] != 3'd6 && value[3] && vif.cycle - picks[index].fall < 200000);
      failed = vif.cycle;
      write_expect(RegGuardMargin, guard_margin, 0, "GUARD_MARGIN");
      if (value[22:20] != 3'd6) begin
        read(chain_reg(Chain, ChErr), error);
        fail($sformatf(
             "verdict at MARGIN 0 did not fail, CH_STATUS 0x%08h, CH_ERR 0x%08h", value, error));
        return;
      end
      // the rollback takes effect at the next boundary and ends the flight
      do begin
        env.wait_cycles(200);
        counts(Chain, later);
      end while (later.rollbacks == earlier.rollbacks && vif.cycle - failed < 4 * slot_period);
      rolled = vif.cycle;
      status(Chain, value);
      if (later.rollbacks != earlier.rollbacks + 1) begin
        fail($sformatf("%0d rollbacks after the failed verdict", later.rollbacks - earlier.rollbacks
             ));
        return;
      end
      if (value[3]) fail($sformatf("on probation after the rollback, CH_STATUS 0x%08h", value));

      // the flagged chain takes the next pick of its input
      next_pick(Chain, input_index, index + 1, recheck);
      if (recheck < 0) return;
      picked = picks[recheck].rise;
      for (int k = index + 1; k < recheck; k++)
        if (picks[k].obs_input == input_index && picks[k].rise > rolled) others++;
      wait_counts(Chain, later.swaps + 1, 0, 0, later);
      updated = vif.cycle;
      $display("failed verdict %0d, rollback %0d, recheck pick %0d, update %0d", failed, rolled,
               picked, updated);
      $display("rollback after %0d, pick after %0d, update after %0d cycles, %0d other picks",
               rolled - failed, picked - failed, updated - failed, others);
      $fdisplay(fd_events, "recheck %0d %0d %0d %0d %0d", Chain, rolled - failed, picked - failed,
                updated - failed, others);
      if (others > 0)
        fail($sformatf("%0d picks of other chains after the rollback ahead of the recheck", others
             ));
      if (picked - rolled > 2 * (Settle + delay_setting + CaptureLength) + 60000)
        fail($sformatf("recheck picked %0d cycles after the rollback", picked - rolled));
    endtask

    // An identity image on a converged chain, on probation with its stored metric, so that the
    // chain's next verdict fails.
    task plant_verdict(int chain);
      gd_coef_set identity = new;
      counts_t now, at_load;
      bit [31:0] value;
      longint start;
      wait_counts(chain, base[chain] + 1, 0, 0, now, 500000 * Chains);
      start = vif.cycle;
      do begin
        env.wait_cycles(500);
        status(chain, value);
      end while ((!value[11] || value[7:6] != 2'd0) && vif.cycle - start < 500000 * Chains);

      // An update still in flight would be built after the image and replace it when both finish
      // before one boundary, as they do with the full slot, so the image waits for that swap.
      counts(chain, at_load);
      now   = at_load;
      start = vif.cycle;
      while (value[4] && now.swaps == at_load.swaps && vif.cycle - start < 500000 * Chains) begin
        env.wait_cycles(500);
        status(chain, value);
        counts(chain, now);
      end
      counts(chain, at_load);
      identity.identity();
      load_image_dma(chain, identity, 32'h0004_0000);
      model_image(chain, identity);
      $fdisplay(fd_events, "worse_image %0d identity %0d", chain, vif.cycle);
      $display("cycle %0d: identity image loaded on chain %0d", vif.cycle, chain);

      // its swap, the rollback and the update after the recheck
      wait_counts(chain, at_load.swaps + 2, at_load.rollbacks + 1, 0, now, 500000 * Served);
      planted_done = 1;
    endtask

    // revisit in picks and in cycles against the bounds that the pick times of the specification
    // give, the second one for an interval in which a verdict failed and rolled the chain back,
    // and every other interval against the requirements' target
    task case_revisit();
      localparam int TAbort = Settle + CaptureLength;
      counts_t now;
      longint t_obs[Obs], t_fill[Obs];
      int captures[Obs], fills[Obs];
      longint longest[Obs], longest_failed[Obs];
      longint t_obs_limit = Obs == 1 ? PickOneInput : 2 * SolveTime;
      longint fill_limit = PickOneInput + SolveTime;
      longint fill_extra = Obs == 1 ? 0 : FillTime;
      longint target = Obs == 1 ? TargetOneInput : TargetTwoInputs;
      longint bound_cycles, bound_failed, resolution = 0, previous = -1;
      int updates = 3;
      int p_full = Served + (Served + Share - 1) / Share;
      int p_abort = Obs == 1 ? Retries * Served : 0;
      int planted = -1;
      judge_verdicts = 1;
      void'($value$plusargs("PLANT_VERDICT=%d", planted));
      scheduler(1);
      if (planted >= 0)
        fork
          plant_verdict(planted);
        join_none
      for (int c = 0; c < Chains; c++)
        wait_counts(c, base[c] + updates, 0, 0, now, 500000 * Chains);
      if (planted >= 0) wait (planted_done);
      scheduler(0);

      // two poll rounds, so that the status polls see the last swaps
      env.wait_cycles(5000);

      // t_obs from one capture end to the next on the input
      // Only a capture that waited for the buffer counts, because the switch then stays on past
      // settle and capture, and the time between the two ends is the pipeline's own. A pick made
      // late because no chain of the input was eligible is idle time, not t_obs.
      // With two inputs a pick that starts from a capture end within FillTime of a capture end
      // of the other input may take up to PickOneInput + SolveTime. Both streams then reach the
      // solver close together, and the later one waits for the whole accumulation of the other.
      foreach (t_obs[i]) begin
        t_obs[i] = 0;
        t_fill[i] = 0;
        captures[i] = 0;
        fills[i] = 0;
        longest[i] = 0;
        longest_failed[i] = 0;
      end
      foreach (picks[k])
        if (picks[k].fall - picks[k].rise > TAbort + delay_setting + 16)
          for (int j = k - 1; j >= 0; j--)
            if (picks[j].obs_input == picks[k].obs_input) begin
              if (picks[j].fall >= 0) begin
                int input_index = picks[k].obs_input;
                longint pick_time = picks[k].fall - picks[j].fall;
                bit fill = 0;
                if (Obs > 1)
                  foreach (picks[m])
                  if (picks[m].obs_input != input_index &&
                        picks[m].fall - picks[m].rise >= TAbort + delay_setting &&
                        picks[m].fall > picks[j].fall - FillTime &&
                        picks[m].fall < picks[j].fall + FillTime)
                    fill = 1;
                captures[input_index]++;
                if (fill) begin
                  fills[input_index]++;
                  if (pick_time > t_fill[input_index]) t_fill[input_index] = pick_time;
                  if (pick_time > fill_limit)
                    fail($sformatf(
                         "input %0d: pick after the capture end at cycle %0d took %0d cycles, specification %0d with the fill",
                         input_index,
                         picks[j].fall,
                         pick_time,
                         fill_limit
                         ));
                end else begin
                  if (pick_time > t_obs[input_index]) t_obs[input_index] = pick_time;
                  if (pick_time > t_obs_limit)
                    fail($sformatf(
                         "input %0d: pick after the capture end at cycle %0d took %0d cycles, specification %0d",
                         input_index,
                         picks[j].fall,
                         pick_time,
                         t_obs_limit
                         ));
                end
              end
              break;
            end

      // a swap is seen up to one poll interval late
      foreach (polls[p])
        if (polls[p].chain == 0) begin
          if (previous >= 0 && polls[p].cycle - previous > resolution)
            resolution = polls[p].cycle - previous;
          previous = polls[p].cycle;
        end

      // the fill once, and once more after the failed verdict, which leaves the solver idle
      bound_cycles = p_full * t_obs_limit + fill_extra + p_abort * (TAbort + delay_setting)
          + slot_period;
      bound_failed = (p_full + 2) * t_obs_limit + 2 * fill_extra
          + p_abort * (TAbort + delay_setting) + 2 * slot_period;

      $display(
          "chain  picks  mean on  max on  swaps  rollbacks  max cycles between swaps  bound  max waited picks");
      for (int c = 0; c < Chains; c++) begin
        int count = 0, worst = 0, input_index = c / Served, rolled = 0;
        longint on_total = 0, on_max = 0, gap = 0, gap_failed = 0, last = enabled_at, limit = 0;
        int seen = base[c], rolled_at_swap = 0;
        foreach (picks[k])
        if (picks[k].chain == c && picks[k].fall >= 0) begin
          count++;
          on_total += picks[k].fall - picks[k].rise;
          if (picks[k].fall - picks[k].rise > on_max) on_max = picks[k].fall - picks[k].rise;
          if (waited_picks(k) > worst) worst = waited_picks(k);
        end
        foreach (polls[p])
        if (polls[p].chain == c) begin
          if (polls[p].swaps > seen) begin
            bit failed = polls[p].rollbacks > rolled_at_swap;
            longint interval = polls[p].cycle - last;
            longint allowed = failed ? bound_failed : bound_cycles;
            if (interval > allowed + resolution)
              fail($sformatf(
                   "chain %0d: %0d cycles between updates up to cycle %0d, bound %0d%s",
                   c,
                   interval,
                   polls[p].cycle,
                   allowed,
                   failed ? " with a failed verdict" : ""
                   ));
            if (!failed && interval > target)
              fail($sformatf(
                   "chain %0d: %0d cycles between updates up to cycle %0d, requirements' target %0d",
                   c,
                   interval,
                   polls[p].cycle,
                   target
                   ));
            if (failed && interval > longest_failed[input_index])
              longest_failed[input_index] = interval;
            if (!failed && interval > longest[input_index]) longest[input_index] = interval;
            if (failed && interval > gap_failed) gap_failed = interval;
            if (interval > gap) begin
              gap   = interval;
              limit = allowed;
            end
            last = polls[p].cycle;
            seen = polls[p].swaps;
            rolled_at_swap = polls[p].rollbacks;
          end
          rolled = polls[p].rollbacks;
        end
        $display("%5d  %5d  %7d  %6d  %5d  %9d  %24d  %5d  %16d", c, count,
                 count ? on_total / count : 0, on_max, seen - base[c], rolled, gap, limit, worst);
        $fdisplay(fd_events, "revisit %0d %0d %0d %0d %0d %0d %0d %0d", c, count, on_max,
                  seen - base[c], gap, limit, worst, rolled);
        if (c == planted) begin
          $display(
              "chain %0d: planted failed verdict, interval with it %0d cycles, bound %0d, requirements' target %0d%s",
              c, gap_failed, bound_failed, target, gap_failed > target ? ", exceeded" : "");
          if (rolled == 0) fail($sformatf("chain %0d: the planted set was not rolled back", c));
        end
        if (worst > pick_bound())
          fail($sformatf(
               "chain %0d: %0d picks of others while eligible, bound %0d", c, worst, pick_bound()));
      end

      foreach (t_obs[i]) begin
        $display("input %0d: t_obs %0d cycles over %0d waiting captures, specification %0d", i,
                 t_obs[i], captures[i] - fills[i], t_obs_limit);
        if (Obs > 1)
          $display(
              "input %0d: %0d picks with the fill, longest %0d cycles, specification %0d",
              i,
              fills[i],
              t_fill[i],
              fill_limit
          );
        $display(
            "input %0d: longest interval %0d cycles, bound %0d, requirements' target %0d, with a failed verdict %0d, bound %0d",
            i, longest[i], bound_cycles, target, longest_failed[i], bound_failed);
        if (captures[i] == fills[i])
          fail($sformatf("input %0d: no capture waited for the buffer outside the fill", i));
      end
      $display("poll interval %0d cycles", resolution);
    endtask

    task run();
      void'($value$plusargs("CASE=%s", case_name));
      if (case_name == "single") adapting = 2;
      if ($test$plusargs("VERDICT_DUMP")) judge_verdicts = 1;
      set_up();
      $display("case %s from cycle %0d", case_name, vif.cycle);
      case (case_name)
        "uplink": case_uplink();
        "disable": case_disable();
        "mute": case_mute();
        "low_drive": case_low_drive();
        "rank": case_rank();
        "bound": case_bound();
        "single": case_single();
        "rollback_solve": case_rollback_solve();
        "init": case_init();
        "env_shift": case_env_shift();
        "overrange": case_overrange();
        "starved": case_starved();
        "revisit": case_revisit();
        "recheck": case_recheck();
        "bad_images": case_bad_images();
        default: fail("no such case");
      endcase
      void'(gd_plant_finish());
    endtask
  endclass

endpackage
