package gd_safety_tests_pkg;
  import gd_tb_pkg::*;
  import gd_top_tests_pkg::*;

  import "DPI-C" function int gd_model_guard_rollback(input int chain);
  import "DPI-C" function void gd_model_renewed(input int chain);
  import "DPI-C" function void gd_model_faulted(input int chain);

  localparam int RetryLimit = 2;
  localparam int CaptureLength = 4096;
  localparam int HistoryDepth = 1 << 18;
  localparam int MarkerOffset = 16'h2000;

  function automatic int input_of(int chain);
    return Obs == 2 && chain >= Chains / 2 ? 1 : 0;
  endfunction

  // observation samples: a stamp of the cycle in which they are sampled, full scale on
  // chosen chains and picks, or noise added to the copy of gd_obs_receiver
  class gd_safety_receiver;
    virtual gd_tb_if vif;
    bit stamps;
    bit [Chains-1:0] full_scale;
    bit [Chains-1:0] noisy;
    int noise = 4000;
    longint spike_at[Obs];

    function new(virtual gd_tb_if vif);
      this.vif = vif;
      foreach (spike_at[i]) spike_at[i] = -1;
    endfunction

    static function bit [31:0] stamp(longint cycle, int input_index);
      int i = int'(cycle & 64'h3fff) - MarkerOffset;
      int q = int'((cycle >> 14) & 64'h7ff) + 2048 * input_index - MarkerOffset;
      return pack_iq(i, q);
    endfunction

    static function longint unstamp(bit [31:0] word, output int input_index);
      longint high = longint'(sample_q(word) + MarkerOffset);
      input_index = int'(high / 2048);
      return ((high % 2048) << 14) | longint'(sample_i(word) + MarkerOffset);
    endfunction

    // drives after gd_obs_receiver in the same falling edge, so these values win
    task run();
      forever begin
        @(negedge vif.clk);
        #0;
        for (int input_index = 0; input_index < Obs; input_index++) begin
          longint k = vif.cycle + 1;
          int chain = int'(vif.m_obs_sel[6*input_index+:6]) % Chains;
          bit on = vif.m_obs_en[input_index] === 1'b1;
          bit [31:0] word = vif.s_obs_data[32*input_index+:32];
          if (stamps) word = stamp(k, input_index);
          else if (on && noisy[chain])
            word = pack_iq(
                sample_i(
                    word
                ) / 2 + int'($urandom_range(
                    0, 2 * noise
                )) - noise,
                sample_q(
                    word
                ) / 2 + int'($urandom_range(
                    0, 2 * noise)) - noise
            );
          if (on && (full_scale[chain] || spike_at[input_index] == k)) word = pack_iq(32767, 0);
          vif.s_obs_data[32*input_index+:32] = word;
        end
      end
    endtask
  endclass

  // revisit bound per wait: a chain seen eligible is picked before (1 + T) N + ceil(N / R)
  // picks of other chains, N the chains of its input eligible in some cycle of the wait
  class gd_revisit_check;
    int share = 16;
    bit [Chains-1:0] waiting;
    int others[Chains];
    bit [Chains-1:0] seen[Chains];
    int least_share[Chains];
    longint opened[Chains];
    longint last_pick[Chains];
    int checked;
    int closest = 1000;
    int longest_picks;
    longint longest_cycles;

    function new();
      foreach (last_pick[c]) last_pick[c] = -1;
    endfunction

    function bit [Chains-1:0] served(int input_index);
      bit [Chains-1:0] mask = '0;
      for (int c = 0; c < Chains; c++) if (input_of(c) == input_index) mask[c] = 1;
      return mask;
    endfunction

    function void set_share(int value);
      share = value == 0 ? 1 : value;
      for (int c = 0; c < Chains; c++)
      if (waiting[c] && share < least_share[c]) least_share[c] = share;
    endfunction

    function void close_all();
      waiting = '0;
    endfunction

    // status read of the chains, each read set up in the cycle given
    function void poll(bit [Chains-1:0] eligible, longint read_cycle[Chains], longint k);
      for (int c = 0; c < Chains; c++) begin
        if (!eligible[c]) begin
          waiting[c] = 0;
          continue;
        end
        if (waiting[c] || last_pick[c] >= read_cycle[c]) continue;
        waiting[c] = 1;
        others[c] = 0;
        seen[c] = '0;
        least_share[c] = share;
        opened[c] = k;
      end
      for (int c = 0; c < Chains; c++) if (waiting[c]) seen[c] |= eligible & served(input_of(c));
    endfunction

    function void pick(int input_index, int chain, longint k);
      last_pick[chain] = k;
      for (int c = 0; c < Chains; c++) begin
        int n, bound;
        if (!waiting[c] || input_of(c) != input_index) continue;
        seen[c][chain] = 1;
        if (c != chain) begin
          others[c]++;
          continue;
        end
        n = $countones(seen[c]);
        bound = (1 + RetryLimit) * n + (n + least_share[c] - 1) / least_share[c];
        checked++;
        if (bound - others[c] < closest) closest = bound - others[c];
        if (others[c] > longest_picks) longest_picks = others[c];
        if (k - opened[c] > longest_cycles) longest_cycles = k - opened[c];
        if (others[c] >= bound)
          report_error($sformatf(
                       "chain %0d: picked in cycle %0d after %0d picks of other chains since cycle %0d, bound %0d (N %0d, SHARE %0d)",
                       chain,
                       k,
                       others[c],
                       opened[c],
                       bound,
                       n,
                       least_share[c]
                       ));
        waiting[c] = 0;
      end
    endfunction

    function void report();
      $display(
          "revisit: %0d waits checked, at most %0d picks of other chains and %0d cycles, closest margin %0d",
          checked, longest_picks, longest_cycles, closest);
    endfunction
  endclass

  typedef struct {
    int input_index;
    int chain;
    longint rise;
    longint fall;
  } gd_window_t;

  // switch ports and downlink gate, kept per cycle, and the windows in which a switch was on
  class gd_switch_monitor;
    virtual gd_tb_if vif;
    bit enable_at[Obs][HistoryDepth];
    bit [5:0] select_at[Obs][HistoryDepth];
    bit gate_at[HistoryDepth];
    longint rise[Obs];
    gd_window_t ended[$];
    gd_revisit_check revisit;
    longint picks[Chains];
    int pick_chains[Obs][$];
    longint first_cycle = -1;

    function new(virtual gd_tb_if vif);
      this.vif = vif;
      foreach (rise[i]) rise[i] = -1;
    endfunction

    function bit known(longint k);
      return first_cycle >= 0 && k >= first_cycle && k > vif.cycle - HistoryDepth + 16 && k <= vif.cycle;
    endfunction

    task run();
      forever begin
        longint k;
        @(negedge vif.clk);
        k = vif.cycle;
        if (vif.rst_n_s !== 1'b1) begin
          foreach (rise[i]) rise[i] = -1;
          first_cycle = -1;
          continue;
        end
        if (first_cycle < 0) first_cycle = k;
        gate_at[k%HistoryDepth] = vif.dl_gate_s === 1'b1;
        for (int input_index = 0; input_index < Obs; input_index++) begin
          bit on = vif.m_obs_en_s[input_index] === 1'b1;
          int chain = int'(vif.m_obs_sel_s[6*input_index+:6]);
          enable_at[input_index][k%HistoryDepth] = on;
          select_at[input_index][k%HistoryDepth] = 6'(chain);
          if (on && rise[input_index] < 0) begin
            rise[input_index] = k;
            if (chain >= Chains || input_of(chain) != input_index)
              report_error($sformatf("cycle %0d: input %0d selects chain %0d", k, input_index, chain
                           ));
            else picks[chain]++;
            pick_chains[input_index].push_back(chain);
            if (revisit != null) revisit.pick(input_index, chain, k);
          end
          if (!on && rise[input_index] >= 0) begin
            gd_window_t window;
            window.input_index = input_index;
            window.chain = int'(select_at[input_index][(k-1)%HistoryDepth]);
            window.rise = rise[input_index];
            window.fall = k;
            ended.push_back(window);
            rise[input_index] = -1;
          end
        end
      end
    endtask
  endclass

  // common set-up of the safety tests
  class gd_safety_test extends gd_test;
    gd_safety_receiver receiver;
    gd_switch_monitor monitor;
    gd_coef_set set = new;
    bit [Chains-1:0] control_ok;
    bit scheduler_on;
    int settle = 1024;
    int capture_delay;
    int image_count;

    function new(gd_env env, string name);
      super.new(env, name);
      receiver = new(env.vif);
      monitor  = new(env.vif);
    endfunction

    task start_monitors();
      fork
        receiver.run();
        monitor.run();
      join_none
    endtask

    // reset, monitors, OFDM traffic copied into the observation inputs and a short settle
    task observed_bring_up(bit guard_faults);
      bring_up();
      start_monitors();
      if (guard_faults) gd_model_guard_checks(GuardFaults);
      observed_traffic();
      settle = 64;
      capture_delay = 4;
    endtask

    // a strobe in the cycle given, with the radio held around it
    task strobe_at(longint cycle);
      if (cycle < vif.cycle + 3) begin
        report_error($sformatf("strobe wanted in cycle %0d, now %0d", cycle, vif.cycle));
        cycle = vif.cycle + 3;
      end
      env.radio.period = 1 << 30;
      env.radio.start(int'(cycle - vif.cycle - 1));
      while (env.radio.last_strobe < cycle && vif.cycle <= cycle + 2) @(negedge vif.clk);
      env.radio.hold();
      if (env.radio.last_strobe != cycle)
        report_error($sformatf("strobe seen in cycle %0d, wanted %0d", env.radio.last_strobe, cycle
                     ));
    endtask

    task access_at(gd_apb_item item, longint done_cycle);
      item.start_cycle = done_cycle - 1;
      env.apb.transfer(item);
      if (item.done_cycle != done_cycle)
        report_error(
            $sformatf(
            "%s completed in cycle %0d, wanted %0d", item.describe(), item.done_cycle, done_cycle));
    endtask

    task image(int chain, bit neighbors = 1);
      if (!set.randomize() with {
            strong_neighbors == neighbors;
            saturating == 0;
          })
        report_error("randomize of a coefficient set failed");
      image_count++;
      load_image_dma(chain, set, 32'h0100_0000 + 32'(image_count % 4000) * 32'h400);
      model_image(chain, set);
    endtask

    // every chain on the identity set, swapped in
    task identity_all(bit [31:0] control);
      for (int c = 0; c < Chains; c++) write(chain_reg(c, ChCtrl), control);
      commit_held();
      control_ok = control[0] && control[2] && control[3] ? '1 : '0;
      for (int c = 0; c < Chains; c++) command(c, CmdInit);
      for (int c = 0; c < Chains; c++) wait_ready(c);
      single_strobe(10);
      env.wait_cycles(250);
      for (int c = 0; c < Chains; c++) check_status(c, "identity swapped in");
    endtask

    task observing(bit on, int share = 16, int overrange_limit = 4);
      bit [31:0] control = {12'd0, 4'(overrange_limit), 3'd0, 5'(share), 7'd0, on};
      if (on) begin
        gd_model_obs_running(1);
        write(RegSolveMinDrive, 32'hffff_ffff);
        write(RegObsSettle, settle);
        write(RegObsCdelay, capture_delay);
      end
      write_expect(RegObsCtrl, control, 0, "OBS_CTRL");
      scheduler_on = on;
      if (monitor.revisit != null) begin
        monitor.revisit.set_share(share);
        if (!on) monitor.revisit.close_all();
      end
    endtask

    // scheduler off and every chain out of flight, then the loop's outcome handed to the model
    task stop_and_settle(bit [Chains-1:0] may_stay = '0, int limit = 300000);
      bit [31:0] status;
      longint start;
      observing(0);
      for (int c = 0; c < Chains; c++) begin
        start = vif.cycle;
        do begin
          read(chain_reg(c, ChStatus), status);
          if (status[4] && !may_stay[c]) env.wait_cycles(300);
        end while (status[4] && !may_stay[c] && vif.cycle - start < limit);
        if (status[4] && !may_stay[c])
          report_error($sformatf(
                       "chain %0d still in flight after the scheduler was stopped, CH_STATUS 0x%08h",
                       c,
                       status
                       ));
      end
      sync_loop_outcome();
      gd_model_obs_running(0);
    endtask

    // rollbacks requested and banks judged by the loop, as CH_STATUS shows them
    task sync_loop_outcome();
      bit [31:0] status;
      int mask;
      for (int c = 0; c < Chains; c++) begin
        int expected;
        read(chain_reg(c, ChStatus), status);
        expected = gd_model_ch_status(c, mask);
        if (status[5] && !expected[5]) begin
          $display("cycle %0d: chain %0d rollback requested by the loop", vif.cycle, c);
          void'(gd_model_guard_rollback(c));
        end
        if (status[18] && !expected[18]) void'(gd_model_guard_rollback(c));
        if (status[11] && !expected[11]) gd_model_set_judged(c);
        if (status[23] && !expected[23]) gd_model_renewed(c);
        if (status[2] && !expected[2]) gd_model_faulted(c);
      end
    endtask

    // CH_STATUS of every chain, eligibility handed to the revisit check
    task poll_eligibility(output bit [Chains-1:0] faulted);
      bit [31:0] status;
      bit [Chains-1:0] eligible = '0;
      longint read_cycle[Chains];
      faulted = '0;
      for (int c = 0; c < Chains; c++) begin
        gd_apb_item item = new;
        item.write = 0;
        item.addr  = chain_reg(c, ChStatus);
        env.apb.transfer(item);
        status = item.rdata;
        read_cycle[c] = item.setup_cycle;
        faulted[c] = status[2];
        eligible[c] = scheduler_on && control_ok[c] && status[8] && !status[1] && !status[2] && !status[4];
      end
      if (monitor.revisit != null) monitor.revisit.poll(eligible, read_cycle, vif.cycle);
    endtask

    task finish_checks();
      quiet();
      for (int c = 0; c < Chains; c++) begin
        check_status(c, "end");
        check_counters(c, "end");
      end
    endtask
  endclass

  // settings of every kind changed at every offset from the strobe, overlapping builds,
  // swaps, rollbacks, bypass toggles, invalidations and mutes, under traffic; the
  // scoreboard compares every output sample
  class gd_safety_settings_storm extends gd_safety_test;
    int iterations = 36;
    gd_cfr_settings settings = new;
    gd_env_offsets offsets = new;
    bit [Chains-1:0] building;
    int mute_target = -1;
    int env_chain = -1;
    int offset_hits[int];
    bit gapless = $test$plusargs("GAPLESS");

    function new(gd_env env);
      super.new(env, "safety_settings_storm");
    endfunction

    task random_settings(bit keep_cfr);
      bit slverr;
      if (!settings.randomize()) report_error("randomize of CFR settings failed");
      if (!keep_cfr) begin
        write(RegCfrThr1, settings.thr1);
        write(RegCfrThr2, settings.thr2);
        write(RegCfrWin, {28'd0, settings.win2, settings.win1});
        write(RegClipLevel, settings.clip);
      end
      repeat ($urandom_range(
          0, 12
      )) begin
        int k = $urandom_range(0, 32);
        write(RegPulse1 + 16'(4 * k), settings.pulse1[k]);
        write(RegPulse2 + 16'(4 * k), settings.pulse2[k]);
      end
      for (int c = 0; c < Chains; c++) begin
        bit [31:0] control = 0;
        bit [31:0] current;
        if ($urandom_range(0, 2) == 0) continue;
        read(chain_reg(c, ChCtrl), current);
        control = current;
        control[0] = $urandom_range(0, 5) != 0;
        control[2] = $urandom_range(0, 3) != 0;
        if (!keep_cfr) control[1] = settings.cfr_on[c];
        env.write(chain_reg(c, ChCtrl), control, slverr);
        if (!slverr) $display("cycle %0d: CH_CTRL of chain %0d now 0x%0h", vif.cycle, c, control);
      end
    endtask

    // a new envelope shift or neighbor pair, accepted only while DPD is off in both copies
    task random_env(int c);
      bit slverr;
      void'(offsets.randomize() with {
        offset_a inside {[-8 : 8]};
        offset_b inside {[-8 : 8]};
      });
      env.write(chain_reg(c, ChEnv), offsets.value(), slverr);
      if (!slverr)
        $display("cycle %0d: CH_ENV of chain %0d now 0x%08h", vif.cycle, c, offsets.value());
    endtask

    // shadow builds, reported to the model before any strobe
    task start_builds(bit [Chains-1:0] chains);
      for (int c = 0; c < Chains; c++) begin
        if (!chains[c]) continue;
        if ($urandom_range(0, 1)) command(c, CmdInit);
        else image(c, $urandom_range(0, 3) != 0);
        $display("cycle %0d: build of chain %0d requested", vif.cycle, c);
        building[c] = 1;
      end
    endtask

    task finish_builds();
      for (int c = 0; c < Chains; c++)
        if (building[c]) begin
          wait_ready(c);
          $display("cycle %0d: shadow of chain %0d ready", vif.cycle, c);
        end
      building = '0;
    endtask

    // model shadow state of a chain
    function int shadow_state(int chain);
      int mask;
      int status;
      status = gd_model_ch_status(chain, mask);
      return (status >> 6) & 3;
    endfunction

    function bit rollback_pending(int chain);
      int mask;
      int status;
      status = gd_model_ch_status(chain, mask);
      return status[5];
    endfunction

    task rollback_at(int chain, longint done_cycle);
      gd_apb_item item = new;
      item.write = 1;
      item.addr  = chain_reg(chain, ChCmd);
      item.data  = CmdRollback;
      item.strb  = 4'hf;
      access_at(item, done_cycle);
    endtask

    // strobes until no commit waits or is pending
    task drain_commit();
      bit [31:0] status;
      finish_builds();
      forever begin
        read(RegCommitStatus, status);
        if (!status[16]) break;
        strobe_at(vif.cycle + 20);
        env.wait_cycles(150);
      end
    endtask

    task iteration(int index);
      longint strobe;
      int commit_offset;
      int rollback_chain = -1;
      int rollback_offset = 0;
      int late_init = -1;
      bit [Chains-1:0] builds = '0;
      bit env_round = env_chain >= 0 && mute_target < 0;
      gd_apb_item item;

      // a new CH_ENV on a chain whose DPD is first committed off
      if (env_round) begin
        bit slverr;
        drain_commit();
        env.write(chain_reg(env_chain, ChCtrl), CtrlEnable, slverr);
        commit();
        strobe_at(vif.cycle + 40);
        wait_pending_clear();
        random_env(env_chain);
        env_chain = -1;
      end

      // builds on some chains, rollback on another, settled before the strobe is placed
      if (!env_round)
        for (int c = 0; c < Chains; c++) builds[c] = $urandom_range(0, 3) == 0 && !building[c];
      start_builds(builds);
      if (!env_round && $urandom_range(0, 2) == 0) begin
        int c = $urandom_range(0, Chains - 1);
        if (!builds[c] && !building[c]) rollback_chain = c;
      end

      // shadow settings, some refused while a commit waits
      random_settings(mute_target >= 0);
      if (!env_round && mute_target < 0 && $urandom_range(0, 4) == 0)
        env_chain = $urandom_range(0, Chains - 1);
      finish_builds();

      // the commit at an offset from the strobe, the strobe cycle itself included, and the
      // rollback well ahead of the boundary read
      strobe = vif.cycle + $urandom_range(160, 700);
      case ($urandom_range(
          0, 3
      ))
        0: commit_offset = $urandom_range(0, 1) ? -1 : 0;
        1: commit_offset = int'($urandom_range(0, 16)) - 8;
        2: commit_offset = -int'($urandom_range(9, 140));
        default: commit_offset = int'($urandom_range(1, 140));
      endcase
      if (rollback_chain >= 0) begin
        rollback_offset = $urandom_range(0, 1) ? -int'($urandom_range(2, 120)) :
            int'($urandom_range(2, 60));
        if (rollback_offset - commit_offset < 2 && commit_offset - rollback_offset < 2)
          rollback_offset = commit_offset >= 0 ? commit_offset - 3 : commit_offset + 3;
        if (rollback_offset > -2 && rollback_offset < 2) rollback_offset = -5;
        if (rollback_offset - commit_offset < 2 && commit_offset - rollback_offset < 2)
          rollback_chain = -1;
      end
      $display(
          "cycle %0d: strobe planned in cycle %0d, commit at %0d, rollback of chain %0d at %0d, builds %b",
          vif.cycle, strobe, commit_offset, rollback_chain, rollback_offset, builds);
      env.radio.period = 1 << 30;
      env.radio.start(int'(strobe - vif.cycle - 1));
      if (rollback_chain >= 0 && rollback_offset < commit_offset)
        rollback_at(rollback_chain, strobe + rollback_offset);
      commit_offset_write(strobe, commit_offset);
      if (rollback_chain >= 0 && rollback_offset > commit_offset)
        rollback_at(rollback_chain, strobe + rollback_offset);
      while (vif.cycle < strobe + 2) @(negedge vif.clk);
      env.radio.hold();
      if (env.radio.last_strobe != strobe)
        report_error($sformatf("strobe seen in cycle %0d, wanted %0d", env.radio.last_strobe, strobe
                     ));

      // an init whose build starts around the boundary read, on a chain with nothing due; the
      // model is asked a cycle later, once it has taken the last write. The chain of a rollback
      // written after this pick is left out, because its init would be dropped behind it.
      env.wait_cycles(1);
      for (int c = 0; c < Chains; c++)
        if (late_init < 0 && $urandom_range(
                0, 3
            ) == 0 && shadow_state(
                c
            ) == 0 && !rollback_pending(
                c
            ) && !env_round && !building[c] && c != rollback_chain)
          late_init = c;
      if (late_init >= 0) begin
        item = new;
        item.write = 1;
        item.addr = chain_reg(late_init, ChCmd);
        item.data = CmdInit;
        item.strb = 4'hf;
        begin
          longint done_cycle = strobe + BoundaryAdvance + 70 + $urandom_range(0, 40);
          if (done_cycle < vif.cycle + 3) done_cycle = vif.cycle + 3;
          access_at(item, done_cycle);
        end
        if (!item.slverr) building[late_init] = 1;
        $display("cycle %0d: init of chain %0d, %0d cycles after the strobe", item.done_cycle,
                 late_init, item.done_cycle - strobe);
      end
      while (vif.cycle < strobe + BoundaryAdvance + Latency + 40) @(negedge vif.clk);
      for (int c = 0; c < Chains; c++)
        check_status(c, $sformatf("after the boundary of iteration %0d", index));
      env.wait_cycles($urandom_range(0, 300));
    endtask

    task commit_offset_write(longint strobe, int offset);
      gd_apb_item item = new;
      generation++;
      item.write = 1;
      item.addr  = RegCommit;
      item.data  = {16'd0, generation};
      item.strb  = 4'hf;
      access_at(item, strobe + offset);
      if (!item.slverr) offset_hits[offset<-8?-9 : offset>8?9 : offset]++;
    endtask

    // one chain clips at a low clip level and is muted by a clip limit of zero, while the
    // others have CFR off for two slots first, so their counts are zero
    task mute_start();
      mute_target = $urandom_range(0, Chains - 1);
      drain_commit();
      write(RegClipLevel, 32'h1000);
      for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl),
              c == mute_target ? CtrlEnable | CtrlDpdEn | CtrlCfrEn : CtrlEnable | CtrlDpdEn);
      commit();
      strobe_at(vif.cycle + 40);
      wait_pending_clear();
      strobe_at(vif.cycle + 300);
      strobe_at(vif.cycle + 400);
      env.wait_cycles(200);
      guard_limits(32'hffff_ffff, 0, 32'hffff);
      $display("cycle %0d: clip limit zero, chain %0d clips", vif.cycle, mute_target);
    endtask

    // zero input; with +GAPLESS the zero samples stay valid, which keeps the samples after
    // the silence clear of the invalid-cycle fault and leaves the settings checks visible
    task silence(int cycles);
      if (!gapless) begin
        quiet(cycles);
        return;
      end
      env.source.kind = gd_tx_source::SrcRandom;
      env.source.amplitude = 0;
      env.source.bursts = 0;
      env.wait_cycles(cycles);
      env.source.amplitude = 6000;
    endtask

    task mute_end();
      finish_builds();
      guard_limits();
      strobe_at(vif.cycle + 50);
      for (int c = 0; c < Chains; c++)
        if (gd_model_muted(c) != (c == mute_target))
          report_error(
              $sformatf(
              "chain %0d: muted %0d in the model, target %0d", c, gd_model_muted(c), mute_target));
      silence(400);
      clear_mutes();
      env.wait_cycles(300);
      for (int c = 0; c < Chains; c++) check_status(c, "mute cleared");
      env.source.kind = gd_tx_source::SrcPeaky;
      mute_target = -1;
    endtask

    // the inputs and outputs around the first mismatch of each run of them, for the log
    task mismatch_context();
      bit [32*Chains-1:0] input_ring[1024];
      bit valid_ring[1024];
      longint reported = 0;
      forever begin
        @(negedge vif.clk);
        input_ring[vif.cycle%1024] = vif.s_tx_data_s;
        valid_ring[vif.cycle%1024] = vif.s_tx_valid_s === 1'b1;
        if (env.scoreboard.mismatches > reported) begin
          longint n = vif.cycle - Latency;
          reported = env.scoreboard.mismatches;
          for (longint k = n - 6; k <= n + 1; k++) begin
            string line = $sformatf("input %0d valid %0b:", k, valid_ring[k%1024]);
            for (int c = 0; c < Chains; c++)
            line = {
              line,
              $sformatf(
                  " (%0d, %0d)",
                  sample_i(
                      input_ring[k%1024][32*c+:32]
                  ),
                  sample_q(
                      input_ring[k%1024][32*c+:32]
                  )
              )
            };
            $display("%s", line);
          end
          for (int c = 0; c < Chains; c++) begin
            int mask;
            $display("chain %0d: model CH_STATUS 0x%08h, muted %0d", c, gd_model_ch_status(c, mask
                     ), gd_model_muted(c));
          end
          env.wait_cycles(8);
          reported = env.scoreboard.mismatches;
        end
      end
    endtask

    task run();
      set_budget(1400000);
      bring_up();
      start_monitors();
      gd_model_guard_checks(GuardFaults);
      env.obs.mode = 1;
      env.source.make_ofdm(24, 5000.0);
      env.source.kind = gd_tx_source::SrcPeaky;
      env.source.peak_per_mille = 6;
      fork
        mismatch_context();
      join_none

      // judged identity banks, then images: last-good valid and probation on every chain
      identity_all(CtrlEnable | CtrlDpdEn | CtrlAdaptEn);
      judge_chains('1);
      for (int c = 0; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn);
      commit_held();
      for (int c = 0; c < Chains; c++) begin
        image(c);
        wait_ready(c);
      end
      single_strobe(10);
      env.wait_cycles(250);
      for (int c = 0; c < Chains; c++) check_status(c, "images swapped in");

      for (int index = 0; index < iterations; index++) begin
        env.source.bursts = !gapless && $urandom_range(0, 3) == 0;
        env.source.noise  = $urandom_range(50, 1500);
        if (index % 12 == 5) mute_start();
        iteration(index);
        if (index % 12 == 9 && mute_target >= 0) mute_end();
        if (index % 6 == 0) begin
          silence(200);
          for (int c = 0; c < Chains; c++) check_status(c, $sformatf("iteration %0d", index));
          env.source.kind = gd_tx_source::SrcPeaky;
        end
      end
      if (mute_target >= 0) mute_end();
      drain_commit();
      for (int c = 0; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn);
      commit();
      strobe_at(vif.cycle + 40);
      wait_pending_clear();
      env.wait_cycles(300);
      foreach (offset_hits[offset])
        $display("commit offset %0d: %0d accepted", offset, offset_hits[offset]);
      check_latency("end", '1);
      finish_checks();
    endtask
  endclass

  // gaps of s_tx_valid with random data on s_tx_data, on chains whose lagged-address
  // branches carry large terms, so the samples after a gap show the envelope of the gap
  class gd_safety_valid_gaps extends gd_safety_test;
    function new(gd_env env);
      super.new(env, "safety_valid_gaps");
    endfunction

    task run();
      gd_cfr_settings settings = new;
      set_budget(300000);
      bring_up();
      env.source.make_ofdm(24, 5000.0);
      env.source.kind = gd_tx_source::SrcPeaky;
      env.source.peak_per_mille = 8;
      env.source.bursts = 1;
      if (!settings.randomize() with {
            thr1 inside {[16'h1800 : 16'h2800]};
            thr2 inside {[16'h1800 : 16'h2800]};
          })
        report_error("randomize of CFR settings failed");
      set_cfr(settings);

      // CFR on the odd chains only, so the pulse tails that reach into a gap show on them
      for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl),
              c % 2 ? CtrlEnable | CtrlDpdEn | CtrlCfrEn : CtrlEnable | CtrlDpdEn);
      commit_held();
      // chain 0 lagged addresses, chain 1 memory taps, chain 2 lagged neighbor samples,
      // chain 3 all three
      for (int c = 0; c < Chains; c++) begin
        set.identity();
        if (c % 4 == 0 || c % 4 == 3) begin
          set.coef_i[22] = 32'h0080_0000;
          set.coef_q[23] = -32'h0040_0000;
          set.coef_i[30] = -32'h0060_0000;
        end
        if (c % 4 == 1 || c % 4 == 3) begin
          set.coef_i[7]  = 32'h0040_0000;
          set.coef_q[12] = 32'h0030_0000;
          set.coef_i[17] = -32'h0020_0000;
        end
        if (c % 4 == 2 || c % 4 == 3) begin
          set.coef_i[36] = 32'h0040_0000;
          set.coef_q[39] = -32'h0040_0000;
        end
        image_count++;
        load_image_dma(c, set, 32'h0200_0000 + 32'(c) * 32'h400);
        model_image(c, set);
        wait_ready(c);
      end
      single_strobe(10);
      env.wait_cycles(20000);
      env.source.bursts = 0;
      check_latency("end");
      finish_checks();
    endtask
  endclass

  // a swap on probation whose next observation is bad: the rollback is requested at that
  // observation, the chain is not picked again nor rebuilt before the rollback takes
  // effect at the next boundary, and it is picked first once the loop restarts
  class gd_safety_guard_rollback extends gd_safety_test;
    function new(gd_env env);
      super.new(env, "safety_guard_rollback");
    endfunction

    task probation_swap(int chain);
      bit [31:0] status;
      image(chain, 0);
      wait_ready(chain);
      single_strobe(10);
      env.wait_cycles(250);
      check_status(chain, "swapped in");
      read(chain_reg(chain, ChStatus), status);
      if (!status[3])
        report_error($sformatf(
                     "chain %0d: CH_STATUS 0x%08h, not on probation after the swap", chain, status
                     ));
    endtask

    // the loop runs with strobes held until the chain's rollback request shows
    // kind: a noisy observation, overranged captures up to the renewal, or up to a fault
    // with OVR_LIMIT 2
    task bad_observation(int chain, int kind);
      bit overrange = kind != 0;
      bit [31:0] status, counts, updates;
      longint start;
      longint picks_before;
      int input_index = input_of(chain);
      write(chain_reg(chain, ChObs), 0);
      read(chain_reg(chain, ChUpdates), updates);
      if (overrange) receiver.full_scale[chain] = 1;
      else receiver.noisy[chain] = 1;
      observing(1, 16, kind == 2 ? 2 : 4);
      start = vif.cycle;
      do begin
        env.wait_cycles(300);
        read(chain_reg(chain, ChStatus), status);
      end while (!status[5] && vif.cycle - start < 600000);
      read(chain_reg(chain, ChObs), counts);
      receiver.full_scale[chain] = 0;
      receiver.noisy[chain] = 0;
      $display("cycle %0d: chain %0d CH_STATUS 0x%08h CH_OBS 0x%08h after a bad observation",
               vif.cycle, chain, status, counts);
      if (!status[5]) begin
        report_error($sformatf(
                     "chain %0d: no rollback requested after %0d cycles of %s observations, CH_STATUS 0x%08h, CH_OBS 0x%08h",
                     chain,
                     vif.cycle - start,
                     overrange ? "overranged" : "noisy",
                     status,
                     counts
                     ));
        stop_and_settle();
        return;
      end
      if (!overrange && counts[15:0] != 1)
        report_error($sformatf(
                     "chain %0d: rollback requested after %0d completed observations, expected at the first",
                     chain,
                     counts[15:0]
                     ));
      if (kind == 1 && (counts[15:0] != 0 || counts[31:16] != RetryLimit + 1 || !status[23]))
        report_error($sformatf(
                     "chain %0d: rollback requested with CH_OBS 0x%08h and CH_STATUS 0x%08h, expected at the renewal after %0d aborts",
                     chain,
                     counts,
                     status,
                     RetryLimit + 1
                     ));

      if (kind == 2 && (counts[15:0] != 0 || counts[31:16] != 2 || !status[2] || status[23]))
        report_error($sformatf(
                     "chain %0d: rollback requested with CH_OBS 0x%08h and CH_STATUS 0x%08h, expected at the fault after 2 overranged aborts",
                     chain,
                     counts,
                     status
                     ));

      // the loop goes on, the chain waits for the boundary
      picks_before = monitor.picks[chain];
      env.wait_cycles(overrange ? 20000 : 60000);
      read(chain_reg(chain, ChStatus), status);
      if (kind != 1 && monitor.picks[chain] != picks_before)
        report_error($sformatf("chain %0d: picked again before its rollback took effect", chain));
      if (status[7:6] != 0 || !status[5])
        report_error($sformatf(
                     "chain %0d: CH_STATUS 0x%08h while the rollback waits, expected it pending with an empty shadow",
                     chain,
                     status
                     ));
      if (!overrange && !status[4])
        report_error($sformatf(
                     "chain %0d: CH_STATUS 0x%08h, out of flight before its rollback took effect",
                     chain,
                     status
                     ));
      stop_and_settle(overrange ? '0 : Chains'(1) << chain);
      for (int c = 0; c < Chains; c++)
        if (c != chain || overrange) check_status(c, "rollback requested by the loop");

      // the boundary rolls back
      single_strobe(10);
      env.wait_cycles(250);
      for (int c = 0; c < Chains; c++) check_status(c, "rolled back at the boundary");
      read_expect(chain_reg(chain, ChUpdates), updates + 32'h0001_0000, '1, "one rollback counted");
      check_latency("after the rollback");
      if (kind == 2) begin
        command(chain, CmdClearFault);
        env.wait_cycles(20);
        check_status(chain, "fault cleared after the rollback");
      end

      // flagged for a recheck: the chain's input picks it first, or second if the share
      // credit has to be earned by an oldest pick
      if (!overrange) begin
        int count = monitor.pick_chains[input_index].size();
        observing(1, 1);
        start = vif.cycle;
        while (monitor.pick_chains[input_index].size() < count + 2 && vif.cycle - start < 100000)
        env.wait_cycles(100);
        if (monitor.pick_chains[input_index].size() < count + 2)
          report_error($sformatf("input %0d: fewer than two picks after the rollback", input_index
                       ));
        else if (monitor.pick_chains[input_index][count] != chain &&
                 monitor.pick_chains[input_index][count+1] != chain)
          report_error($sformatf(
                       "input %0d: picks of chains %0d and %0d after the rollback, expected the flagged chain %0d",
                       input_index,
                       monitor.pick_chains[input_index][count],
                       monitor.pick_chains[input_index][count+1],
                       chain
                       ));
        stop_and_settle();
        for (int c = 0; c < Chains; c++) check_status(c, "after the recheck");
      end
    endtask

    task run();
      int first, second;
      set_budget(2400000);
      bring_up();
      start_monitors();
      env.obs.mode = 1;
      env.source.make_ofdm(24, 5000.0);
      env.source.kind = gd_tx_source::SrcOfdm;
      settle = 64;
      capture_delay = 4;
      identity_all(CtrlEnable | CtrlDpdEn | CtrlAdaptEn);
      judge_chains('1);
      first  = $urandom_range(0, Chains - 1);
      second = (first + $urandom_range(1, Chains - 1)) % Chains;
      write(RegGuardMargin, 32'h60);

      probation_swap(first);
      bad_observation(first, 0);
      probation_swap(second);
      bad_observation(second, 1);
      probation_swap(first);
      bad_observation(first, 2);
      finish_checks();
    endtask
  endclass

  // captures under random downlink gating, exported through the DMA: every observation sample
  // carries the cycle in which it was taken, which is checked against the switch ports
  class gd_safety_switch extends gd_safety_test;
    int captures_checked;
    int late_starts;
    longint exported_starts[$];
    bit [31:0] last_counts[Chains];
    int skipped;
    bit gate_random = 1;

    function new(gd_env env);
      super.new(env, "safety_switch");
    endfunction

    // downlink gate toggled, mostly long downlink periods with short uplinks
    task gate_toggler();
      forever begin
        env.radio.dl_mode = 0;
        env.wait_cycles($urandom_range(0, 3) == 0 ? $urandom_range(50, 3000) : $urandom_range(
                        6000, 30000));
        if (!gate_random) continue;
        env.radio.dl_mode = 2;
        env.wait_cycles($urandom_range(0, 2) == 0 ? $urandom_range(1, 8) : $urandom_range(20, 2500
                        ));
      end
    endtask

    // whether the window ended with a completed capture, from the chain's CH_OBS counts
    task automatic completed(gd_window_t window, output bit done);
      bit [31:0] counts;
      longint start = vif.cycle;
      done = 0;
      do begin
        read(chain_reg(window.chain, ChObs), counts);
        if (counts != last_counts[window.chain]) break;
        env.wait_cycles(20);
      end while (vif.cycle - start < 3000);
      done = counts[15:0] != last_counts[window.chain][15:0];
      last_counts[window.chain] = counts;
    endtask

    task export_capture(gd_window_t window);
      bit [31:0] status, previous, addr;
      longint start;
      longint rise = monitor.rise[window.input_index];

      // the buffer is being written again once the next capture of the input has started
      if (rise >= 0 && vif.cycle + 200 > rise + settle) begin
        $display("input %0d: capture of chain %0d not exported, the next capture is due",
                 window.input_index, window.chain);
        skipped++;
        return;
      end
      addr = 32'h0400_0000 + 32'($urandom_range(0, 63)) * 32'h0002_0000;
      read(RegDmaStatus, previous);
      write(RegDmaAddr, addr);
      write(RegDmaLen, (CaptureLength + CaptureLength / 4 + CaptureLength / 128 + 1) * 16);
      write_expect(RegDmaCmd, {23'd0, 1'(window.input_index), 6'd0, 2'd2}, 0, "capture export");
      start = vif.cycle;
      do begin
        env.wait_cycles(100);
        read(RegDmaStatus, status);
      end while ((status[31:24] == previous[31:24] || status[8]) && vif.cycle - start < 60000);
      if (status[16]) report_error($sformatf("capture export: DMA_STATUS 0x%08h", status));
      $display("input %0d: export written in cycle %0d, done by cycle %0d", window.input_index,
               start, vif.cycle);
      check_export(window, addr);
    endtask

    // the observation samples of the export against the port history
    function void check_export(gd_window_t window, bit [31:0] addr);
      longint cycle[CaptureLength];
      longint first, expected_start;
      int errors = 0;
      int input_seen;
      longint trailer_line = longint'(addr >> 4) + CaptureLength + CaptureLength / 4 +
          CaptureLength / 128;
      bit [127:0] trailer = env.axi.mem.exists(trailer_line) ? env.axi.mem[trailer_line] : 128'h0;

      // A later capture of the input that aborted leaves its part over this one, and the
      // trailer then names that capture, so the samples are not this window's.
      if (trailer[24] !== 1'b1 || trailer[5:0] !== 6'(window.chain)) begin
        $display("export of input %0d: buffer holds a later capture (trailer 0x%016h), not checked",
                 window.input_index, trailer[63:0]);
        skipped++;
        return;
      end
      for (int s = 0; s < CaptureLength; s++) begin
        longint line = longint'(addr >> 4) + CaptureLength + s / 4;
        bit [31:0] word = env.axi.mem.exists(line) ? env.axi.mem[line][32*(s%4)+:32] : 32'h0;
        cycle[s] = gd_safety_receiver::unstamp(word, input_seen);
        if (input_seen != window.input_index && errors++ < 4)
          report_error($sformatf(
                       "export of input %0d: sample %0d word 0x%08h carries input %0d",
                       window.input_index,
                       s,
                       word,
                       input_seen
                       ));
      end
      first = cycle[0];
      foreach (exported_starts[k]) if (exported_starts[k] == first) return;
      exported_starts.push_back(first);
      for (int s = 1; s < CaptureLength; s++)
      if (cycle[s] != first + s && errors++ < 4)
        report_error($sformatf(
                     "export of input %0d: sample %0d from cycle %0d, sample 0 from cycle %0d",
                     window.input_index,
                     s,
                     cycle[s],
                     first
                     ));
      if (!monitor.known(
              first - capture_delay - settle - 2
          ) || !monitor.known(
              first + CaptureLength - 1
          )) begin
        $display("export of input %0d: samples from cycle %0d, outside the history",
                 window.input_index, first);
        return;
      end
      captures_checked++;

      // every sample taken with the switch on, on one chain, settled, in a downlink period
      begin
        longint rise = first;
        int chain = int'(monitor.select_at[window.input_index][first%HistoryDepth]);
        while (monitor.known(
            rise - 1
        ) && monitor.enable_at[window.input_index][(rise-1)%HistoryDepth])
        rise--;
        for (int s = 0; s < CaptureLength && errors < 8; s++) begin
          longint k = first + s;
          if (!monitor.enable_at[window.input_index][k%HistoryDepth] ||
              monitor.select_at[window.input_index][k%HistoryDepth] != 6'(chain)) begin
            errors++;
            report_error($sformatf(
                         "input %0d: observation sample %0d taken in cycle %0d with the switch off or moved (chain %0d, switch on from %0d)",
                         window.input_index,
                         s,
                         k,
                         chain,
                         rise
                         ));
          end
          if (!monitor.gate_at[k%HistoryDepth]) begin
            errors++;
            report_error($sformatf(
                         "input %0d: observation sample %0d taken in cycle %0d with dl_gate low (chain %0d)",
                         window.input_index,
                         s,
                         k,
                         chain
                         ));
          end
        end
        for (longint k = first - capture_delay; k < first && errors < 8; k++)
        if (!monitor.gate_at[k%HistoryDepth]) begin
          errors++;
          report_error($sformatf(
                       "input %0d: dl_gate low in cycle %0d inside the capture of chain %0d that starts in cycle %0d",
                       window.input_index,
                       k,
                       chain,
                       first - capture_delay
                       ));
        end
        if (first - capture_delay < rise + settle)
          report_error($sformatf(
                       "input %0d: capture of chain %0d starts in cycle %0d, %0d cycles after the switch rose in cycle %0d, settle %0d",
                       window.input_index,
                       chain,
                       first - capture_delay,
                       first - capture_delay - rise,
                       rise,
                       settle
                       ));

        // the first cycle with settle elapsed and the gate high, unless the buffer was busy
        expected_start = rise + settle;
        while (expected_start < first - capture_delay && !monitor.gate_at[expected_start%HistoryDepth])
        expected_start++;
        if (first - capture_delay != expected_start) begin
          late_starts++;
          $display(
              "input %0d: capture of chain %0d starts in cycle %0d, first settled cycle with the gate high %0d (switch on from %0d)",
              window.input_index, chain, first - capture_delay, expected_start, rise);
        end
      end
    endfunction

    task run();
      set_budget(2400000);
      bring_up();
      start_monitors();
      env.obs.mode = 0;
      receiver.stamps = 1;
      env.axi.ready_percent = 95;
      env.axi.max_latency = 8;
      env.dac.keep = 2000;
      env.source.make_ofdm(24, 5000.0);
      env.source.kind = gd_tx_source::SrcOfdm;
      identity_all(CtrlEnable | CtrlDpdEn | CtrlAdaptEn);
      fork
        gate_toggler();
      join_none
      repeat (3) begin
        settle = $urandom_range(12000, 16000);
        capture_delay = $urandom_range(0, 60);
        for (int c = 0; c < Chains; c++) read(chain_reg(c, ChObs), last_counts[c]);
        observing(1, $urandom_range(1, 16));
        repeat (2 * Chains) begin
          longint start = vif.cycle;
          while (monitor.ended.size() == 0 && vif.cycle - start < 200000) env.wait_cycles(20);
          if (monitor.ended.size() == 0) begin
            report_error("no switch window ended in 200000 cycles");
            break;
          end
          begin
            gd_window_t window = monitor.ended.pop_front();
            bit done;
            completed(window, done);
            if (done && window.fall - window.rise >= settle + capture_delay + CaptureLength)
              export_capture(window);
          end
        end
        stop_and_settle();
        monitor.ended.delete();
      end
      gate_random = 0;
      env.radio.dl_mode = 0;
      $display(
          "switch: %0d captures checked, %0d not exported, %0d started later than the first settled cycle with the gate high",
          captures_checked, skipped, late_starts);
      if (captures_checked < Chains)
        report_error($sformatf("only %0d captures checked", captures_checked));
      check_latency("end");
      finish_checks();
    endtask
  endclass

  // picks under random aborts from gate toggles, overranged samples, disables and faults,
  // with forced picks and random SHARE, against the revisit bound
  class gd_safety_revisit extends gd_safety_test;
    bit running = 1;
    int rounds  = 6;

    function new(gd_env env);
      super.new(env, "safety_revisit");
      monitor.revisit = new;
    endfunction

    task gate_toggler();
      while (running) begin
        env.radio.dl_mode = 0;
        env.wait_cycles($urandom_range(200, 9000));
        env.radio.dl_mode = 2;
        env.wait_cycles($urandom_range(1, 1500));
      end
      env.radio.dl_mode = 0;
    endtask

    // a full-scale sample inside some captures
    task spiker();
      longint seen_rise[Obs];
      foreach (seen_rise[i]) seen_rise[i] = -1;
      while (running) begin
        @(negedge vif.clk);
        for (int i = 0; i < Obs; i++)
        if (monitor.rise[i] >= 0 && monitor.rise[i] != seen_rise[i]) begin
          seen_rise[i] = monitor.rise[i];
          if ($urandom_range(0, 3) == 0)
            receiver.spike_at[i] = monitor.rise[i] + settle + capture_delay + $urandom_range(
                1, 4000
            );
        end
      end
    endtask

    task poller();
      bit [Chains-1:0] faulted;
      while (running) begin
        poll_eligibility(faulted);
        for (int c = 0; c < Chains; c++)
        if (faulted[c] && $urandom_range(0, 7) == 0) command(c, CmdClearFault);
        env.wait_cycles($urandom_range(20, 200));
      end
    endtask

    // an enable mask committed; the check stops waiting on chains being disabled
    task enable_mask(bit [Chains-1:0] enabled);
      for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl),
              enabled[c] ? CtrlEnable | CtrlDpdEn | CtrlAdaptEn : CtrlDpdEn | CtrlAdaptEn);
      control_ok &= enabled;
      commit();
      strobe_at(vif.cycle + $urandom_range(5, 60));
      wait_pending_clear();
      control_ok = enabled;
    endtask

    task run();
      set_budget(3000000);
      bring_up();
      start_monitors();
      env.obs.mode = 1;
      env.source.make_ofdm(24, 5000.0);
      env.source.kind = gd_tx_source::SrcOfdm;
      identity_all(CtrlEnable | CtrlDpdEn | CtrlAdaptEn);
      settle = $urandom_range(64, 600);
      capture_delay = $urandom_range(0, 30);
      observing(1, $urandom_range(1, 4), $urandom_range(2, 6));
      fork
        gate_toggler();
        spiker();
        poller();
      join_none
      for (int round = 0; round < rounds; round++) begin
        env.wait_cycles($urandom_range(20000, 60000));
        case ($urandom_range(
            0, 3
        ))
          0: enable_mask(Chains'($urandom) | Chains'(1 << $urandom_range(0, Chains - 1)));
          1: enable_mask('1);
          2: observing(1, $urandom_range(1, 16), $urandom_range(2, 6));
          default: repeat ($urandom_range(1, 3)) command($urandom_range(0, Chains - 1), CmdForce);
        endcase
      end
      enable_mask('1);
      env.wait_cycles(60000);
      running = 0;
      env.wait_cycles(2000);
      for (int i = 0; i < Obs; i++) receiver.spike_at[i] = -1;
      stop_and_settle();
      monitor.revisit.report();
      if (monitor.revisit.checked < 2 * Chains)
        report_error($sformatf(
                     "only %0d waits checked against the revisit bound", monitor.revisit.checked));
      for (int c = 0; c < Chains; c++) command(c, CmdClearFault);
      check_latency("end");
      finish_checks();
    endtask
  endclass

  function automatic gd_test gd_make_safety_test(string name, gd_env env);
    case (name)
      "safety_settings_storm": begin
        gd_safety_settings_storm test = new(env);
        return test;
      end
      "safety_valid_gaps": begin
        gd_safety_valid_gaps test = new(env);
        return test;
      end
      "safety_guard_rollback": begin
        gd_safety_guard_rollback test = new(env);
        return test;
      end
      "safety_switch": begin
        gd_safety_switch test = new(env);
        return test;
      end
      "safety_revisit": begin
        gd_safety_revisit test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
