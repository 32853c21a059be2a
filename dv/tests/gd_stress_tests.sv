package gd_stress_tests_pkg;
  import gd_tb_pkg::*;
  import gd_top_tests_pkg::*;

  localparam int ImageBeats = 20;
  localparam int CaptureLength = 4096;
  localparam bit [1:0] RespSlverr = 2'b10;
  localparam bit [1:0] RespDecerr = 2'b11;

  class gd_stress_test extends gd_test;
    // handshakes and switch events seen at the ports
    longint obs_rise[Obs][$];
    longint obs_fall[Obs][$];
    int obs_chain[Obs][$];
    bit obs_enabled[Obs];
    longint ar_cycles[$];
    longint r_cycles[$];
    longint aw_cycles[$];
    longint w_cycles[$];
    longint b_cycles[$];
    int mask;
    int stall_percent;
    bit w_waiting;
    bit [144:0] w_payload;
    int w_changes;

    function new(gd_env env, string name);
      super.new(env, name);
    endfunction

    // a CH_CMD write set up to complete in the cycle given
    task command_at(int chain, bit [31:0] cmd, longint done_cycle, output longint done);
      gd_apb_item item;
      transfer_at(1, chain_reg(chain, ChCmd), cmd, done_cycle - 1, item);
      done = item.done_cycle;
      if (item.slverr) report_error($sformatf("chain %0d: CH_CMD 0x%0h refused", chain, cmd));
    endtask

    function void sample_ports();
      longint k = vif.cycle;
      for (int i = 0; i < Obs; i++) begin
        bit enabled = vif.m_obs_en_s[i] === 1'b1;
        if (enabled && !obs_enabled[i]) begin
          obs_rise[i].push_back(k);
          obs_chain[i].push_back(int'(vif.m_obs_sel_s[6*i+:6]));
        end
        if (!enabled && obs_enabled[i]) obs_fall[i].push_back(k);
        obs_enabled[i] = enabled;
      end
      if (vif.arvalid_s === 1'b1 && vif.arready_s === 1'b1) ar_cycles.push_back(k);
      if (vif.rvalid_s === 1'b1 && vif.rready_s === 1'b1) r_cycles.push_back(k);
      if (vif.awvalid_s === 1'b1 && vif.awready_s === 1'b1) aw_cycles.push_back(k);
      if (vif.wvalid_s === 1'b1 && vif.wready_s === 1'b1) w_cycles.push_back(k);
      if (vif.bvalid_s === 1'b1 && vif.bready_s === 1'b1) b_cycles.push_back(k);

      // the fields of a W beat that moved while it waited, for the report
      if (w_waiting && {vif.wdata_s, vif.wstrb_s, vif.wlast_s} !== w_payload) begin
        w_changes++;
        if (w_changes <= 4)
          $display(
              "cycle %0d: waiting W beat changed: valid %b, data 0x%032h to 0x%032h, strobes 0x%04h to 0x%04h, last %b to %b",
              k,
              vif.wvalid_s,
              w_payload[144:17],
              vif.wdata_s,
              w_payload[16:1],
              vif.wstrb_s,
              w_payload[0],
              vif.wlast_s
          );
      end
      w_waiting = vif.wvalid_s === 1'b1 && vif.wready_s !== 1'b1;
      w_payload = {vif.wdata_s, vif.wstrb_s, vif.wlast_s};
    endfunction

    // random stalls of every AXI channel while stall_percent is above zero
    task stall_bus();
      forever begin
        env.wait_cycles($urandom_range(20, 200));
        if (stall_percent > 0 && $urandom_range(0, 99) < stall_percent) begin
          env.axi.stall = 1;
          env.wait_cycles($urandom_range(5, 300));
          env.axi.stall = 0;
        end
      end
    endtask

    task start_watch();
      fork
        forever begin
          @(negedge vif.clk);
          sample_ports();
        end
        stall_bus();
      join_none
    endtask

    function int count_after(ref longint cycles[$], input longint from);
      int n = 0;
      foreach (cycles[k]) if (cycles[k] >= from) n++;
      return n;
    endfunction

    function longint last_of(ref longint cycles[$]);
      return cycles.size() == 0 ? -1 : cycles[cycles.size()-1];
    endfunction

    task dpd_on(bit [Chains-1:0] adapt = '0, bit cfr = 0);
      for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl),
              CtrlEnable | CtrlDpdEn | (adapt[c] ? CtrlAdaptEn : 0) | (cfr ? CtrlCfrEn : 0));
      commit_held();
    endtask

    task boundary(string where, int settle = 250);
      single_strobe(10);
      env.wait_cycles(settle);
      for (int c = 0; c < Chains; c++) check_status(c, where);
    endtask

    task identity_all(string where);
      for (int c = 0; c < Chains; c++) command(c, CmdInit);
      for (int c = 0; c < Chains; c++) wait_ready(c);
      boundary(where);
    endtask

    task status_of(int chain, output bit [31:0] status);
      read(chain_reg(chain, ChStatus), status);
    endtask

    task dma_count(output int count);
      bit [31:0] status;
      read(RegDmaStatus, status);
      count = int'(status[31:24]);
    endtask

    // DMA_CMD written so that it completes as early as the bus allows
    task dma_command(bit [31:0] addr, int length, bit [31:0] cmd, output longint done_cycle,
                     input bit refused = 0);
      gd_apb_item item = new;
      write(RegDmaAddr, addr);
      write(RegDmaLen, length);
      item.write = 1;
      item.addr  = RegDmaCmd;
      item.data  = cmd;
      item.strb  = 4'hf;
      env.apb.transfer(item);
      done_cycle = item.done_cycle;
      if (item.slverr !== refused)
        report_error($sformatf("DMA_CMD 0x%08h: PSLVERR %b, expected %b", cmd, item.slverr, refused
                     ));
    endtask

    task dma_wait(int count, output bit [31:0] status, input int limit = 300000);
      longint start = vif.cycle;
      do begin
        read(RegDmaStatus, status);
        if (vif.cycle - start > limit) begin
          report_error(
              $sformatf(
              "DMA not done after %0d cycles, DMA_STATUS 0x%08h, %0d expected", limit, status, count
              ));
          return;
        end
      end while (status[31:24] != 8'(count) || status[8] || status[2:0] != 0);
    endtask

    // every accepted burst has its data and response, nothing is left in flight
    function void check_bus_drained(string where);
      if (env.axi.read_queue.size() != 0)
        report_error($sformatf(
                     "%s: %0d read bursts still owed data", where, env.axi.read_queue.size()));
      if (env.axi.aw_queue.size() != 0 || env.axi.w_data.size() != 0)
        report_error($sformatf(
                     "%s: %0d write bursts without their data, %0d beats without a burst",
                     where,
                     env.axi.aw_queue.size(),
                     env.axi.w_data.size()
                     ));
      if (env.axi.b_queue.size() != 0)
        report_error($sformatf("%s: %0d write responses not taken", where, env.axi.b_queue.size()));
    endfunction

    task observation_start(int settle = 64);
      gd_model_obs_running(1);
      write(RegSolveMinDrive, 32'hffff_ffff);
      write(RegObsSettle, settle);
      write(RegObsCdelay, 4);
      write(RegObsCtrl, 32'h0004_1001);
    endtask

    // scheduler off, every chain out of flight, judged bits told to the model
    task observation_stop();
      bit [31:0] status;
      longint start;
      write(RegObsCtrl, 32'h0004_1000);
      for (int c = 0; c < Chains; c++) begin
        start = vif.cycle;
        do begin
          env.wait_cycles(100);
          status_of(c, status);
        end while (status[4] && vif.cycle - start < 300000);
        if (status[4]) report_error($sformatf("chain %0d still in flight", c));
        if (status[11]) gd_model_set_judged(c);
      end
      gd_model_obs_running(0);
    endtask

    // the output cycle of capture index 0 of an exported capture, found in the output history
    // of the chain, or -1
    function longint find_capture(bit [31:0] addr, int chain, longint from, longint to);
      longint base = longint'(addr >> 4);
      for (longint t = from; t <= to; t++) begin
        bit found = 1;
        for (int k = 0; k < 32 && found; k++)
        if (!env.axi.mem.exists(
                base + k
            ) || !env.dac.history.exists(
                t + k
            ) || env.axi.mem[base+k][31:0] !== env.dac.history[t+k][32*chain+:32])
          found = 0;
        if (found) return t;
      end
      return -1;
    endfunction

    // with identity sets everywhere, y equals x and the neighbor streams are the neighbors'
    // outputs at the same index
    function void check_capture(string where, bit [31:0] addr, int beats, int chain, longint t0);
      longint base = longint'(addr >> 4);
      int neighbor_a = (chain + 1) % Chains;
      int neighbor_b = (chain + Chains - 1) % Chains;
      int bad = 0;
      for (int k = 0; k < beats; k++) begin
        bit [127:0] beat = env.axi.mem.exists(base + k) ? env.axi.mem[base+k] : 'x;
        bit [ 31:0] x = env.dac.history[t0+k][32*chain+:32];
        bit [ 31:0] xa = env.dac.history[t0+k][32*neighbor_a+:32];
        bit [ 31:0] xb = env.dac.history[t0+k][32*neighbor_b+:32];
        if (beat !== {xb, xa, x, x}) begin
          if (bad < 4)
            report_error($sformatf(
                         "%s: capture export beat %0d is 0x%032h, expected 0x%032h",
                         where,
                         k,
                         beat,
                         {
                           xb, xa, x, x
                         }
                         ));
          bad++;
        end
      end
      if (bad > 4) report_error($sformatf("%s: %0d export beats differ", where, bad));
    endfunction

    task finish_checks();
      quiet();
      for (int c = 0; c < Chains; c++) check_counters(c, "end");
    endtask
  endclass

  // two or more commands in one CH_CMD write
  class gd_test_meet_commands extends gd_stress_test;
    function new(gd_env env);
      super.new(env, "meet_commands");
    endfunction

    task expect_bits(int chain, bit [31:0] bits, bit [31:0] value, string where);
      bit [31:0] status;
      status_of(chain, status);
      if ((status & bits) != value)
        report_error($sformatf(
                     "%s: chain %0d CH_STATUS 0x%08h, bits 0x%08h expected 0x%08h",
                     where,
                     chain,
                     status,
                     bits,
                     value
                     ));
    endtask

    task both(int chain, bit [31:0] cmd, string where);
      write_expect(chain_reg(chain, ChCmd), cmd, 0, where);
      env.wait_cycles(20);
      check_status(chain, where);
    endtask

    task run();
      set_budget(2000000);
      bring_up();
      start_watch();
      env.obs.mode = 1;
      env.source.make_ofdm(24, 5000.0);
      env.source.kind = gd_tx_source::SrcPeaky;
      dpd_on('1);

      // last-good invalid: every rollback is refused
      command(0, CmdRollback);
      env.wait_cycles(20);
      expect_bits(0, 32'h4_0000, 32'h4_0000, "refused rollback");
      both(0, CmdRollback | CmdClearFault, "rollback and clear fault, refused");
      expect_bits(0, 32'h4_0020, 32'h0, "clear fault served after the refused rollback");
      both(1, CmdInit | CmdRollback, "init and rollback, refused");
      expect_bits(1, 32'h4_0020, 32'h4_0000, "rollback refused behind the init");
      command(2, CmdRollback);
      env.wait_cycles(20);
      both(2, CmdInit | CmdClearFault, "init and clear fault");
      expect_bits(2, 32'h4_0000, 32'h0, "clear fault after the init");
      both(3, CmdInit | CmdRollback | CmdForce | CmdClearFault, "four commands, refused rollback");
      expect_bits(3, 32'h4_0020, 32'h0, "clear fault served last");
      command(0, CmdInit);
      for (int c = 0; c < Chains; c++) wait_ready(c);
      boundary("identity swapped in");
      for (int c = 0; c < Chains; c++) command(c, CmdClearFault);
      env.wait_cycles(20);
      for (int c = 0; c < Chains; c++) check_status(c, "sticky bits cleared");

      // a judged active bank, then a swap, so last-good is valid everywhere
      judge_chains('1);
      for (int c = 0; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn);
      commit_held();
      identity_all("judged bank kept as last-good");
      for (int c = 0; c < Chains; c++) expect_bits(c, 32'h400, 32'h400, "last-good valid");

      // the rollback is served after the init in the same write
      both(0, CmdInit | CmdRollback, "init and rollback");
      expect_bits(0, 32'h4_00e0, 32'h20, "rollback pending, build of the init cancelled");
      command(1, CmdRollback);
      env.wait_cycles(20);
      expect_bits(1, 32'h4_0020, 32'h20, "first rollback accepted");
      both(1, CmdRollback | CmdClearFault, "second rollback and clear fault");
      expect_bits(1, 32'h4_0020, 32'h20, "second rollback refused, then cleared");
      both(2, CmdInit | CmdRollback | CmdForce | CmdClearFault, "four commands");
      expect_bits(2, 32'h4_00e0, 32'h20, "four commands, rollback pending and shadow empty");
      command(3, CmdInit);
      wait_ready(3);
      both(3, CmdInit | CmdRollback, "init and rollback with the shadow ready");
      expect_bits(3, 32'h4_00e0, 32'h20, "ready shadow dropped, init cancelled");

      // a build the rollback failed to cancel would be visible by now
      env.wait_cycles(4000);
      for (int c = 0; c < Chains; c++) check_status(c, "before the boundary");
      boundary("rollbacks applied");
      check_latency("after the rollbacks");
      for (int c = 0; c < Chains; c++) command(c, CmdClearFault);
      env.wait_cycles(20);
      for (int c = 0; c < Chains; c++) check_status(c, "end");
      finish_checks();
    endtask
  endclass

  // image loads and inits for one chain, in both orders and in the same cycle
  class gd_test_meet_image_init extends gd_stress_test;
    gd_coef_set set = new;
    gd_coef_set half = new;
    int build_cycles;

    function new(gd_env env);
      super.new(env, "meet_image_init");
    endfunction

    task measure_build();
      bit [31:0] status;
      longint start;
      command(0, CmdInit);
      start = vif.cycle;
      do status_of(0, status); while (status[7:6] != 2'd2 && vif.cycle - start < 200000);
      build_cycles = int'(vif.cycle - start);
      $display("build of one set: about %0d cycles", build_cycles);
      wait_ready(0);
      for (int c = 1; c < Chains; c++) command(c, CmdInit);
      for (int c = 1; c < Chains; c++) wait_ready(c);
      boundary("identity swapped in");
    endtask

    task image_then_init(int chain);
      bit [31:0] status;
      bit [31:0] addr = 32'h0010_0000 + 32'(chain) * 32'h800;
      longint done_cycle;
      longint start;
      int count;
      void'(set.randomize());
      env.axi.write_image(addr, set.coef_i, set.coef_q);
      dma_count(count);
      dma_command(addr, 320, {18'd0, 6'(chain), 6'd0, 2'd1}, done_cycle);
      start = vif.cycle;
      do status_of(chain, status); while (status[7:6] != 2'd1 && vif.cycle - start < 20000);
      if (status[7:6] != 2'd1) report_error($sformatf("chain %0d: image build never seen", chain));
      model_image(chain, set);
      command(chain, CmdInit);
      status_of(chain, status);
      if (status[7:6] != 2'd1)
        $display("chain %0d: shadow state %0d after the init, not building", chain, status[7:6]);
      dma_wait(count + 1, status);
      env.wait_cycles(3 * build_cycles);
      wait_ready(chain);
    endtask

    task init_then_image(int chain);
      bit [31:0] status;
      bit [31:0] addr = 32'h0010_0000 + 32'(chain) * 32'h800;
      longint done_cycle, start;
      int count;
      void'(set.randomize());
      env.axi.write_image(addr, set.coef_i, set.coef_q);
      dma_count(count);
      env.axi.stall = 1;
      dma_command(addr, 320, {18'd0, 6'(chain), 6'd0, 2'd1}, done_cycle);
      command(chain, CmdInit);
      start = vif.cycle;
      do status_of(chain, status); while (status[7:6] != 2'd1 && vif.cycle - start < 5000);
      if (status[7:6] != 2'd1)
        report_error($sformatf(
                     "chain %0d: INIT not built while the image waits on the bus, CH_STATUS 0x%08h",
                     chain,
                     status
                     ));
      env.axi.stall = 0;
      dma_wait(count + 1, status);
      model_image(chain, set);
      status_of(chain, status);
      if (status[7:6] != 2'd1)
        $display(
            "chain %0d: shadow state %0d when the image arrived, not building", chain, status[7:6]
        );
      env.wait_cycles(3 * build_cycles);
      wait_ready(chain);
    endtask

    task ready_then(int chain, bit init_last);
      bit [31:0] status;
      void'(set.randomize());
      if (init_last) begin
        load_image_dma(chain, set, 32'h0010_0000 + 32'(chain) * 32'h800);
        model_image(chain, set);
        wait_ready(chain);
        command(chain, CmdInit);
      end else begin
        command(chain, CmdInit);
        wait_ready(chain);
        load_image_dma(chain, set, 32'h0010_0000 + 32'(chain) * 32'h800);
        model_image(chain, set);
      end
      env.wait_cycles(2 * build_cycles);
      wait_ready(chain);
    endtask

    // INIT completing at a given distance from the last image beat; the winner is told by the
    // output gain, one for the identity and one half for the image
    task same_cycle(int chain, int delta, output int winner, output int seen_delta);
      bit [31:0] addr = 32'h0030_0000 + 32'(chain) * 32'h800;
      bit [31:0] status;
      gd_apb_item item = new;
      longint done_cycle, last_beat, sent, seen;
      int count, beats_before;
      static int lead = -1;
      half.identity();
      half.coef_i[0] = 32'h0080_0000;
      env.axi.write_image(addr, half.coef_i, half.coef_q);
      env.axi.ready_percent = 100;
      env.axi.min_latency   = 12;
      env.axi.max_latency   = 12;
      dma_count(count);
      beats_before = r_cycles.size();
      dma_command(addr, 320, {18'd0, 6'(chain), 6'd0, 2'd1}, done_cycle);
      if (lead < 0) begin
        dma_wait(count + 1, status);
        lead = int'(r_cycles[beats_before+ImageBeats-1] - done_cycle);
        $display("last image beat %0d cycles after DMA_CMD", lead);
        void'(gd_model_image(chain));
        env.wait_cycles(3 * build_cycles);
        wait_ready(chain);
        single_strobe(10);
        env.wait_cycles(250);
        count++;
        beats_before = r_cycles.size();
        dma_command(addr, 320, {18'd0, 6'(chain), 6'd0, 2'd1}, done_cycle);
      end
      item.write = 1;
      item.addr = chain_reg(chain, ChCmd);
      item.data = CmdInit;
      item.strb = 4'hf;
      item.start_cycle = done_cycle + lead + delta - 1;
      env.apb.transfer(item);
      if (item.slverr) report_error("INIT refused");
      dma_wait(count + 1, status);
      last_beat  = r_cycles[beats_before+ImageBeats-1];
      seen_delta = int'(item.done_cycle - last_beat);
      void'(gd_model_image(chain));
      env.wait_cycles(3 * build_cycles);
      wait_ready(chain);
      single_strobe(10);
      env.wait_cycles(250);
      env.axi.ready_percent = 70;
      env.axi.min_latency = 1;
      env.axi.max_latency = 24;

      sent = vif.cycle + 20;
      env.source.inject(sent, chain, pack_iq(1800, -1400));
      env.wait_cycles(Latency + 60);
      seen = env.dac.history[sent+Latency][32*chain+:32];
      if (seen == pack_iq(1800, -1400)) winner = 0;
      else if (seen == pack_iq(900, -700)) winner = 1;
      else begin
        winner = 2;
        report_error($sformatf(
                     "chain %0d: marker (1800, -1400) left as (%0d, %0d), neither the identity nor the image",
                     chain,
                     sample_i(
                         seen
                     ),
                     sample_q(
                         seen
                     )
                     ));
      end
      $display("INIT %0d cycles after the last image beat: %s swapped in", seen_delta,
               winner == 0 ? "identity" : winner == 1 ? "image" : "neither");
    endtask

    task sweep();
      int winner_at[int];
      int deltas[] = '{-12, -3, -2, -1, 0, 1, 2, 3, 12, 40};
      int last_image = -1000, first_identity = 1000;
      env.source.kind = gd_tx_source::SrcZero;
      env.wait_cycles(200);

      // the model can not tell which request arrived first
      env.scoreboard.check_outputs = 0;
      foreach (deltas[k]) begin
        int winner, seen_delta;
        same_cycle(k % Chains, deltas[k], winner, seen_delta);
        winner_at[seen_delta] = winner;
      end
      foreach (winner_at[d]) begin
        if (winner_at[d] == 1 && d > last_image) last_image = d;
        if (winner_at[d] == 0 && d < first_identity) first_identity = d;
      end
      if (last_image > first_identity)
        report_error($sformatf(
                     "the later request did not win: image after an INIT %0d cycles later, identity after one %0d cycles later",
                     last_image,
                     first_identity
                     ));
      if (last_image == -1000 || first_identity == 1000)
        report_error("the sweep did not reach both arrival orders");
    endtask

    task run();
      set_budget(2500000);
      bring_up();
      start_watch();
      env.source.make_ofdm(24, 5000.0);
      env.source.kind = gd_tx_source::SrcPeaky;
      dpd_on();
      measure_build();
      image_then_init(0);
      init_then_image(1);
      ready_then(2, 1);
      ready_then(3, 0);
      env.wait_cycles(200);
      boundary("later build swapped in");
      check_latency("after the swaps");
      env.wait_cycles(2000);
      for (int c = 0; c < Chains; c++) check_counters(c, "before the sweep");
      sweep();
      quiet();
    endtask
  endclass

  // bus errors in mid-image and mid-export, with random stalls on every channel
  class gd_test_dma_errors extends gd_stress_test;
    gd_coef_set set = new;

    function new(gd_env env);
      super.new(env, "dma_errors");
    endfunction

    function bit [31:0] page_end_address();
      bit [31:0] page = 32'($urandom_range(16, 200)) << 12;
      return page + 4096 - 16 * $urandom_range(1, 19);
    endfunction

    task randomize_bus();
      env.axi.ready_percent = $urandom_range(15, 95);
      env.axi.min_latency   = $urandom_range(1, 40);
      env.axi.max_latency   = env.axi.min_latency + $urandom_range(0, 60);
    endtask

    task expect_error(string where, bit error, bit [31:0] status);
      if (status[16] !== error)
        report_error($sformatf("%s: DMA_STATUS 0x%08h, ERROR expected %0b", where, status, error));
      read_expect(RegIrqStatus, error ? 32'h6 : 32'h2, error ? 32'h6 : 32'h2, {where, ": IRQ_STATUS"
                  });
      write(RegIrqStatus, 32'h6);
    endtask

    task bad_image(bit [1:0] resp, bit follow);
      bit [31:0] addr = page_end_address();
      bit [31:0] good_addr = page_end_address() + 32'h0100_0000;
      bit [31:0] status;
      int chain = $urandom_range(0, Chains - 1);
      int good_chain = $urandom_range(0, Chains - 1);
      int beat = $urandom_range(0, ImageBeats - 1);
      int count, bursts;
      longint done_cycle, good_done;
      gd_coef_set good = new;
      void'(set.randomize());
      void'(good.randomize());
      env.axi.write_image(addr, set.coef_i, set.coef_q);
      env.axi.write_image(good_addr, good.coef_i, good.coef_q);
      env.axi.read_error[longint'(addr>>4)+beat] = resp;
      randomize_bus();
      dma_count(count);
      dma_command(addr, 320, {18'd0, 6'(chain), 6'd0, 2'd1}, done_cycle);
      if (follow) dma_command(good_addr, 320, {18'd0, 6'(good_chain), 6'd0, 2'd1}, good_done);
      dma_wait(count + 1 + follow, status);
      bursts = count_after(ar_cycles, done_cycle);
      $display("image with response %0d on beat %0d at 0x%08h: %0d bursts%s", resp, beat, addr,
               bursts, follow ? " with the next image" : "");
      check_bus_drained("image with a bus error");
      expect_error($sformatf("image with response %0d then %s", resp, follow ? "clean" : "none"),
                   !follow, status);
      env.axi.read_error.delete();
      if (follow) begin
        model_image(good_chain, good);
        wait_ready(good_chain);
      end
      env.wait_cycles(3000);
      for (int c = 0; c < Chains; c++) check_status(c, "after an image with a bus error");
      boundary("boundary after an image with a bus error");
    endtask

    task clean_export();
      bit [31:0] addr = 32'($urandom_range(300, 400)) << 12;
      bit [31:0] status;
      int count, changes = w_changes;
      longint done_cycle;
      randomize_bus();
      dma_count(count);
      dma_command(addr, 16 * 1024, 32'h2, done_cycle);
      dma_wait(count + 1, status);
      check_bus_drained("clean capture export");
      expect_error("clean capture export", 0, status);
      $display("clean capture export: %0d bursts, %0d waiting W beats changed", count_after(
               aw_cycles, done_cycle), w_changes - changes);
    endtask

    task bad_export(bit [1:0] kind, bit [1:0] resp);
      bit [31:0] addr = 32'($urandom_range(300, 400)) << 12;
      int beats = kind == 2 ? 1024 : Chains;
      int beat = $urandom_range(kind == 2 ? 64 : 0, beats - 1);
      bit [31:0] status;
      int count, bursts, responses;
      longint done_cycle;
      env.axi.write_error[longint'(addr>>4)+beat] = resp;
      randomize_bus();
      dma_count(count);
      dma_command(addr, 16 * beats, {22'd0, 8'd0, kind}, done_cycle);
      dma_wait(count + 1, status);
      bursts = count_after(aw_cycles, done_cycle);
      responses = count_after(b_cycles, done_cycle);
      $display("export kind %0d with response %0d on beat %0d: %0d bursts, %0d responses", kind,
               resp, beat, bursts, responses);
      if (bursts != responses)
        report_error($sformatf(
                     "export with a bus error: %0d bursts and %0d responses", bursts, responses));
      check_bus_drained("export with a bus error");
      expect_error($sformatf("export kind %0d with response %0d", kind, resp), 1, status);
      env.axi.write_error.delete();
    endtask

    // metrics export checked against the registers
    task clean_metrics();
      bit [31:0] addr = 32'h0050_0000;
      bit [31:0] status, value;
      int count;
      longint done_cycle;
      for (int c = 0; c < Chains; c++) env.axi.mem[longint'(addr>>4)+c] = '0;
      randomize_bus();
      dma_count(count);
      dma_command(addr, 16 * Chains, 32'h3, done_cycle);
      dma_wait(count + 1, status);
      check_bus_drained("metrics export");
      expect_error("clean metrics export", 0, status);
      for (int c = 0; c < Chains; c++) begin
        bit [127:0] beat = env.axi.mem[longint'(addr>>4)+c];
        bit [31:0] expected[4];
        read(chain_reg(c, ChErr), expected[0]);
        read(chain_reg(c, ChPower), expected[1]);
        read(chain_reg(c, ChUpdates), expected[2]);
        read(chain_reg(c, ChObs), expected[3]);
        if (beat !== {expected[3], expected[2], expected[1], expected[0]})
          report_error($sformatf(
                       "metrics export chain %0d: 0x%032h, registers 0x%08h%08h%08h%08h",
                       c,
                       beat,
                       expected[3],
                       expected[2],
                       expected[1],
                       expected[0]
                       ));
      end
    endtask

    task run();
      set_budget(2500000);
      bring_up();
      start_watch();
      env.source.make_ofdm(24, 5000.0);
      env.source.kind = gd_tx_source::SrcPeaky;
      env.obs.mode = 1;
      dpd_on(1);
      identity_all("identity swapped in");
      judge_chains(1);
      stall_percent = 50;
      for (int round = 0; round < 3; round++) begin
        clean_export();
        bad_image(RespSlverr, 0);
        bad_image(RespDecerr, 0);
        bad_image(round % 2 ? RespSlverr : RespDecerr, 1);
        bad_export(2, RespSlverr);
        bad_export(2, RespDecerr);
        bad_export(3, round % 2 ? RespSlverr : RespDecerr);
        clean_metrics();
      end
      stall_percent = 0;
      check_latency("end");
      finish_checks();
    endtask
  endclass

  // resets while bursts are outstanding on the read or the write channels
  class gd_test_dma_reset extends gd_stress_test;
    gd_coef_set set = new;

    function new(gd_env env);
      super.new(env, "dma_reset");
    endfunction

    task configure();
      dpd_on(1);
      for (int c = 0; c < Chains; c++) command(c, CmdInit);
      for (int c = 0; c < Chains; c++) wait_ready(c);
      boundary("identity swapped in");
    endtask

    task first_access();
      gd_apb_item item = new;
      item.write = 0;
      item.addr = RegDmaStatus;
      item.start_cycle = vif.cycle + 1;
      env.apb.transfer(item);
      // PREADY stays low until the registers have left reset, then the access completes as usual
      if (item.slverr || item.rdata != 0 || item.done_cycle != item.setup_cycle + 1 + ResetDelay)
        report_error($sformatf("first access after reset: %s", item.describe()));
      read_expect(RegIrqStatus, 0, '1, "IRQ_STATUS after reset");
      for (int c = 0; c < Chains; c++) check_status(c, "after reset");
    endtask

    task reset_in_flight(bit writes);
      bit [31:0] addr = 32'($urandom_range(16, 200)) << 12;
      longint done_cycle, reset_end;
      longint start;
      int want = $urandom_range(1, 12);
      bit [31:0] status;
      void'(set.randomize());
      env.axi.write_image(addr, set.coef_i, set.coef_q);

      // a held capture, so the export carries defined data
      if (writes) judge_chains(1);
      env.axi.ready_percent = $urandom_range(30, 90);
      env.axi.min_latency   = $urandom_range(20, 40);
      env.axi.max_latency   = env.axi.min_latency + $urandom_range(0, 40);
      if (writes) dma_command(addr, 16 * 2048, 32'h2, done_cycle);
      else
        dma_command(addr, 320, {18'd0, 6'($urandom_range(0, Chains - 1)), 6'd0, 2'd1}, done_cycle);

      // outstanding beats at the reset
      start = vif.cycle;
      if (writes)
        while ((count_after(
            w_cycles, done_cycle
        ) < want || env.axi.aw_queue.size() == 0) && vif.cycle - start < 20000)
          env.wait_cycles(1);
      else
        while ((count_after(
            ar_cycles, done_cycle
        ) < 1 || env.axi.read_queue.size() == 0 || count_after(
            r_cycles, done_cycle
        ) < want % 4) && vif.cycle - start < 20000)
          env.wait_cycles(1);
      $display("reset with %0d read bursts and %0d write bursts outstanding, %0d beats written",
               env.axi.read_queue.size(), env.axi.aw_queue.size() + env.axi.b_queue.size(),
               count_after(w_cycles, done_cycle));
      if (env.axi.read_queue.size() + env.axi.aw_queue.size() + env.axi.b_queue.size() == 0)
        report_error("no burst outstanding at the reset");
      env.reset_offered($urandom_range(1, 6), 0, RegCfrThr1, 32'h1234, $urandom_range(0, 1));
      reset_end  = vif.cycle;
      generation = 0;
      first_access();
      env.wait_cycles(500);
      if (count_after(
              ar_cycles, reset_end
          ) + count_after(
              aw_cycles, reset_end
          ) + count_after(
              w_cycles, reset_end
          ) != 0)
        report_error($sformatf(
                     "bus traffic after reset: %0d AR, %0d AW, %0d W",
                     count_after(
                         ar_cycles, reset_end
                     ),
                     count_after(
                         aw_cycles, reset_end
                     ),
                     count_after(
                         w_cycles, reset_end
                     )
                     ));
      check_bus_drained("after reset");
      read_expect(RegDmaStatus, 0, '1, "DMA_STATUS after reset");
    endtask

    // a clean image and a clean export after the reset
    task clean_after(string where);
      bit [31:0] status;
      int chain = $urandom_range(0, Chains - 1);
      int count;
      longint done_cycle;
      configure();
      void'(set.randomize());
      env.axi.ready_percent = 70;
      env.axi.min_latency   = 1;
      env.axi.max_latency   = 24;
      load_image_dma(chain, set, 32'h0070_0000 + 32'(chain) * 32'h400);
      model_image(chain, set);
      wait_ready(chain);
      boundary({where, ", image swapped in"});
      dma_count(count);
      dma_command(32'h0071_0000, 16 * Chains, 32'h3, done_cycle);
      dma_wait(count + 1, status);
      if (status[16]) report_error($sformatf("%s: metrics export failed", where));
      check_bus_drained(where);
      check_latency(where);
    endtask

    task run();
      set_budget(2500000);
      bring_up();
      start_watch();
      env.source.make_ofdm(24, 6000.0);
      env.source.kind = gd_tx_source::SrcPeaky;
      env.source.bursts = 1;
      env.obs.mode = 1;
      configure();
      for (int round = 0; round < 6; round++) begin
        reset_in_flight(round % 2);
        clean_after($sformatf("reset %0d", round));
      end
      finish_checks();
    endtask
  endclass

  // resets of one cycle with samples, an APB write, image load bursts and captures in flight
  class gd_test_reset_one_cycle extends gd_stress_test;
    localparam int Settle = 64;
    gd_coef_set set = new;
    longint reset_cycles[$];

    function new(gd_env env);
      super.new(env, "reset_one_cycle");
    endfunction

    task watch_reset();
      fork
        forever begin
          @(negedge vif.clk);
          if (vif.rst_n_s === 1'b0) reset_cycles.push_back(vif.cycle);
        end
      join_none
    endtask

    // one chain of each input adapts, never the input's first, so no select is at the lowest
    // chain when the reset comes
    task configure();
      bit [Chains-1:0] adapt = '0;
      for (int i = 0; i < Obs; i++) adapt[i*(Chains/Obs)+$urandom_range(1, Chains/Obs-1)] = 1'b1;
      dpd_on(adapt, 1);
      identity_all("identity swapped in");
    endtask

    // every input with its switch enabled for longer than the settle time and a capture started
    task wait_captures(int round);
      longint start = vif.cycle;
      bit all_running;
      do begin
        env.wait_cycles(1);
        all_running = 1;
        for (int i = 0; i < Obs; i++) begin
          longint rise = last_of(obs_rise[i]);
          if (!obs_enabled[i] || rise < start || vif.cycle - rise < Settle + 100) all_running = 0;
        end
      end while (!all_running && vif.cycle - start < 100000);
      if (!all_running)
        report_error($sformatf("round %0d: no capture running on every input", round));
    endtask

    task reset_mid_traffic(int round);
      bit [31:0] addr = 32'($urandom_range(16, 200)) << 12;
      int apb_phase = round % 2 == 0 ? 2 : 1;
      int strobe_offset = $urandom_range(0, 5) - 3;
      longint done_cycle, reset_cycle;
      int resets_before = reset_cycles.size();
      gd_apb_item item = new;

      observation_start(Settle);
      wait_captures(round);

      // a commit requested, and an image load with read bursts outstanding
      write(RegCfrThr1, 32'($urandom_range(16'h1800, 16'h3000)));
      commit();
      void'(set.randomize());
      env.axi.write_image(addr, set.coef_i, set.coef_q);
      env.axi.min_latency = $urandom_range(20, 40);
      env.axi.max_latency = env.axi.min_latency + $urandom_range(0, 40);
      dma_command(addr, 320, {18'd0, 6'($urandom_range(0, Chains - 1)), 6'd0, 2'd1}, done_cycle);
      while ((count_after(
          ar_cycles, done_cycle
      ) == 0 || env.axi.read_queue.size() == 0) && vif.cycle - done_cycle < 2000)
        env.wait_cycles(1);

      // The strobe that applies the commit falls from three cycles before the reset to two after
      // it. reset_offered applies the reset in the third cycle after the one it is called in.
      env.radio.start(10);
      env.wait_cycles(8 - strobe_offset);
      if (env.axi.read_queue.size() == 0)
        report_error($sformatf("round %0d: no read burst outstanding at the reset", round));
      env.reset_offered(1, apb_phase, RegCfrThr1, 32'h1234, 1);
      env.radio.hold();
      generation = 0;

      // the access set up in the first cycle after the reset waits until the registers leave it
      item.write = 0;
      item.addr = RegId;
      item.start_cycle = vif.cycle + 1;
      env.apb.transfer(item);
      gd_model_obs_running(0);

      if (reset_cycles.size() != resets_before + 1) begin
        report_error($sformatf(
                     "round %0d: %0d cycles of reset, expected one",
                     round,
                     reset_cycles.size() - resets_before
                     ));
        return;
      end
      reset_cycle = reset_cycles[resets_before];
      $display("round %0d: reset in cycle %0d, APB phase %0d, strobe at offset %0d", round,
               reset_cycle, apb_phase, strobe_offset);
      if (item.setup_cycle != reset_cycle + 1)
        report_error($sformatf(
                     "round %0d: first access set up in cycle %0d, expected %0d",
                     round,
                     item.setup_cycle,
                     reset_cycle + 1
                     ));
      if (item.slverr || item.rdata != 32'h4744_0001 ||
          item.done_cycle != item.setup_cycle + 1 + ResetDelay)
        report_error($sformatf("round %0d: first access after reset: %s", round, item.describe()));

      // the switches open until the registers take their reset values, then no transfer and no
      // new switch
      for (int i = 0; i < Obs; i++)
        if (last_of(obs_fall[i]) != reset_cycle + ResetDelay + 1)
          report_error($sformatf(
                       "round %0d: switch %0d fell in cycle %0d, expected %0d",
                       round,
                       i,
                       last_of(
                           obs_fall[i]
                       ),
                       reset_cycle + ResetDelay + 1
                       ));
      env.wait_cycles(500);
      if (count_after(
              ar_cycles, reset_cycle
          ) + count_after(
              r_cycles, reset_cycle
          ) + count_after(
              aw_cycles, reset_cycle
          ) + count_after(
              w_cycles, reset_cycle
          ) != 0)
        report_error($sformatf("round %0d: bus traffic after the reset", round));
      for (int i = 0; i < Obs; i++)
        if (last_of(obs_rise[i]) > reset_cycle)
          report_error($sformatf("round %0d: switch %0d enabled after the reset", round, i));
      check_bus_drained($sformatf("round %0d", round));

      // every register at its reset value, the write offered in the reset left no trace
      read_expect(RegCfrThr1, 32'h7fff, 32'hffff, "write offered in reset left no trace");
      read_expect(RegCommitStatus, 0, '1, "COMMIT_STATUS after reset");
      read_expect(RegDmaStatus, 0, '1, "DMA_STATUS after reset");
      read_expect(RegIrqStatus, 0, '1, "IRQ_STATUS after reset");
      read_expect(RegObsCtrl, 32'h0004_1000, '1, "OBS_CTRL after reset");
      for (int c = 0; c < Chains; c++) begin
        check_status(c, "after reset");
        read_expect(chain_reg(c, ChCtrl), 1, '1, "CH_CTRL after reset");
        read_expect(chain_reg(c, ChObs), 0, '1, "CH_OBS after reset");
      end
      check_latency($sformatf("after reset %0d", round));
    endtask

    task run();
      set_budget(1500000);
      bring_up();
      start_watch();
      watch_reset();
      env.source.make_ofdm(24, 6000.0);
      env.source.kind = gd_tx_source::SrcPeaky;
      env.obs.mode = 1;
      for (int round = 0; round < 2; round++) begin
        configure();
        reset_mid_traffic(round);
      end
      finish_checks();
    endtask
  endclass

  // capture export holding the buffer while the scheduler waits for it
  class gd_test_meet_export extends gd_stress_test;
    localparam int Settle = 64;
    localparam int ExportBeats = 1024;

    function new(gd_env env);
      super.new(env, "meet_export");
    endfunction

    task wait_fall(int input_index, int count, int limit = 400000);
      longint start = vif.cycle;
      while (obs_fall[input_index].size() < count && vif.cycle - start < limit) env.wait_cycles(1);
      if (obs_fall[input_index].size() < count)
        report_error($sformatf("input %0d: capture %0d never ended", input_index, count));
    endtask

    // export of the held capture of an input, with the bus held for the cycles given
    task export_capture(int input_index, bit [31:0] addr, int hold, output longint last_response,
                        output int chain, output longint t0);
      bit [31:0] status;
      int count, index;
      longint done_cycle, fall;
      index = obs_fall[input_index].size() - 1;
      chain = obs_chain[input_index][index];
      fall  = obs_fall[input_index][index];
      for (int k = 0; k < ExportBeats; k++) env.axi.mem.delete(longint'(addr >> 4) + k);
      dma_count(count);
      env.axi.stall = hold > 0;
      dma_command(addr, 16 * ExportBeats, {23'd0, 1'(input_index), 6'd0, 2'd2}, done_cycle);
      env.wait_cycles(hold);
      env.axi.stall = 0;
      dma_wait(count + 1, status);
      if (status[16]) report_error("capture export failed");
      last_response = last_of(b_cycles);
      t0 = find_capture(addr, chain, fall - CaptureLength - 400, fall - CaptureLength + 200);
      if (t0 < 0)
        report_error($sformatf(
                     "input %0d: export is not the capture of chain %0d ending in cycle %0d",
                     input_index,
                     chain,
                     fall
                     ));
      else
        check_capture($sformatf("input %0d chain %0d", input_index, chain), addr, ExportBeats,
                      chain, t0);
    endtask

    task run();
      longint export_end, held_end, t0, start_free, start_held, offset;
      int chain, held_rise;
      set_budget(1500000);
      bring_up();
      start_watch();
      env.dac.keep = 400000;
      env.obs.mode = 1;
      env.source.make_ofdm(24, 5000.0);
      env.source.kind = gd_tx_source::SrcPeaky;
      dpd_on('1);
      identity_all("identity swapped in");
      observation_start(Settle);

      // a capture that found the buffer free gives the offset from start to output history
      wait_fall(0, 1);
      export_capture(0, 32'h0080_0000, 0, export_end, chain, t0);
      start_free = obs_rise[0][0] + Settle;
      offset = t0 - start_free;
      $display("capture 1 of chain %0d: enable at %0d, index 0 leaves at %0d", chain,
               obs_rise[0][0], t0);

      // the next capture finds the buffer held by an export stalled on the bus
      wait_fall(0, 2);
      held_rise = obs_rise[0].size();
      export_capture(0, 32'h0090_0000, 12000, held_end, chain, t0);
      wait_fall(0, 3);
      if (obs_rise[0].size() <= held_rise)
        report_error("no capture was waiting for the buffer during the export");
      else if (obs_rise[0][held_rise] + Settle >= held_end)
        report_error($sformatf(
                     "the waiting capture was enabled in cycle %0d, too late to meet the export ending in cycle %0d",
                     obs_rise[0][held_rise],
                     held_end
                     ));
      export_capture(0, 32'h00a0_0000, 0, export_end, chain, t0);
      if (t0 >= 0) begin
        start_held = t0 - offset;
        $display("capture 3 of chain %0d: enable at %0d, start at %0d, export ended at %0d", chain,
                 obs_rise[0][held_rise], start_held, held_end);
        if (start_held <= held_end)
          report_error($sformatf(
                       "capture started in cycle %0d, before the export ended in cycle %0d",
                       start_held,
                       held_end
                       ));
      end
      observation_stop();
      for (int c = 0; c < Chains; c++) check_status(c, "end");
      if (Obs == 1) missing_input();
      finish_checks();
    endtask

    // an export naming input 1 in the one-input build writes the capture of input 0
    task missing_input();
      bit [31:0] status;
      int count, differ = 0;
      longint done_cycle;
      dma_count(count);
      dma_command(32'h00e0_0000, 16 * ExportBeats, 32'h0000_0002, done_cycle);
      dma_command(32'h00f0_0000, 16 * ExportBeats, 32'h0000_0102, done_cycle);
      dma_wait(count + 2, status);
      for (int k = 0; k < ExportBeats; k++) begin
        longint first = longint'(32'h00e0_0000 >> 4) + k;
        longint second = longint'(32'h00f0_0000 >> 4) + k;
        if (!env.axi.mem.exists(
                first
            ) || !env.axi.mem.exists(
                second
            ) || env.axi.mem[first] !== env.axi.mem[second])
          differ++;
      end
      if (differ != 0)
        report_error(
            $sformatf(
            "export of input 1 in the one-input build: %0d beats differ from input 0", differ));
    endtask
  endclass

  // two observation inputs capturing at once, and the export of input 1
  class gd_test_obs2_capture extends gd_stress_test;
    localparam int Settle = 64;
    longint idle_at[Chains][$];

    function new(gd_env env);
      super.new(env, "obs2_capture");
    endfunction

    // cycles at which each chain leaves flight, polled
    task poll_flight(longint stop);
      bit [31:0] status;
      bit [Chains-1:0] flying = '0;
      while (vif.cycle < stop)
        for (int c = 0; c < Chains; c++) begin
          status_of(c, status);
          if (flying[c] && !status[4]) idle_at[c].push_back(vif.cycle);
          flying[c] = status[4];
        end
    endtask

    task run();
      longint end_of_run;
      int overlap = 0;
      // the second input by a variable, because a build with one input has no index 1
      int second = Obs - 1;
      set_budget(1500000);
      bring_up();
      start_watch();
      env.dac.keep = 400000;
      env.obs.mode = 1;
      env.source.make_ofdm(24, 5000.0);
      env.source.kind = gd_tx_source::SrcPeaky;
      if (Obs != 2) report_error("obs2_capture needs the two-input build");
      dpd_on('1);
      identity_all("identity swapped in");
      observation_start(Settle);
      poll_flight(vif.cycle + 200000);

      // each input keeps to its own half of the chains
      for (int i = 0; i < Obs; i++) begin
        $display("input %0d: %0d captures", i, obs_fall[i].size());
        for (int k = 0; k < obs_chain[i].size(); k++)
        if (obs_chain[i][k] / (Chains / Obs) != i)
          report_error($sformatf("input %0d selected chain %0d", i, obs_chain[i][k]));
        if (obs_fall[i].size() < 3)
          report_error($sformatf("input %0d: only %0d captures", i, obs_fall[i].size()));
      end

      // captures of both inputs overlap in time
      for (int a = 0; a < obs_fall[0].size(); a++)
        for (int b = 0; b < obs_fall[second].size(); b++)
          if (obs_rise[0][a] + Settle < obs_fall[second][b] && obs_rise[second][b] + Settle < obs_fall[0][a])
            overlap++;
      if (overlap == 0) report_error("the two inputs never captured at the same time");

      // whole captures served oldest first: a capture that ended earlier leaves flight earlier
      for (int a = 0; a < obs_fall[0].size(); a++)
        for (int b = 0; b < obs_fall[second].size(); b++) begin
          longint done_a = -1, done_b = -1;
          int chain_a = obs_chain[0][a], chain_b = obs_chain[second][b];
          for (int k = 0; k < idle_at[chain_a].size(); k++)
          if (done_a < 0 && idle_at[chain_a][k] > obs_fall[0][a]) done_a = idle_at[chain_a][k];
          for (int k = 0; k < idle_at[chain_b].size(); k++)
          if (done_b < 0 && idle_at[chain_b][k] > obs_fall[second][b]) done_b = idle_at[chain_b][k];
          if (done_a < 0 || done_b < 0 || obs_fall[0][a] == obs_fall[second][b]) continue;
          if ((obs_fall[0][a] < obs_fall[second][b]) != (done_a < done_b))
            report_error($sformatf(
                         "capture of chain %0d ended in cycle %0d and was done in %0d, capture of chain %0d ended in %0d and was done in %0d",
                         chain_a,
                         obs_fall[0][a],
                         done_a,
                         chain_b,
                         obs_fall[second][b],
                         done_b
                         ));
        end

      // export of input 1 right after one of its captures ends
      begin
        gd_test_meet_export exporter = new(env);
        longint last_response, t0;
        int chain;
        int falls = obs_fall[second].size();
        while (obs_fall[second].size() == falls && vif.cycle < vif.budget - 100000)
        env.wait_cycles(1);
        exporter.obs_fall  = obs_fall;
        exporter.obs_chain = obs_chain;
        exporter.b_cycles  = b_cycles;
        exporter.export_capture(1, 32'h00b0_0000, 0, last_response, chain, t0);
        if (chain < Chains / 2) report_error("input 1 served a chain of input 0");
        falls = obs_fall[0].size();
        while (obs_fall[0].size() == falls && vif.cycle < vif.budget - 100000) env.wait_cycles(1);
        exporter.obs_fall  = obs_fall;
        exporter.obs_chain = obs_chain;
        exporter.export_capture(0, 32'h00c0_0000, 0, last_response, chain, t0);
        if (chain >= Chains / 2) report_error("input 0 served a chain of input 1");
      end
      observation_stop();
      for (int c = 0; c < Chains; c++) check_status(c, "end");
      finish_checks();
    endtask
  endclass

  // software rollbacks completing around the guard's rollback of a mute on probation
  class gd_test_meet_guard_rollback extends gd_stress_test;
    localparam int FirstOffset = -4;
    localparam int Rounds = 8;
    gd_coef_set set = new;
    int single_at[int];

    function new(gd_env env);
      super.new(env, "meet_guard_rollback");
    endfunction

    task probation_all(string where);
      for (int c = 0; c < Chains; c++) begin
        void'(set.randomize());
        load_image_dma(c, set, 32'h0040_0000 + 32'(c) * 32'h400);
        model_image(c, set);
        wait_ready(c);
      end
      boundary(where);
      for (int c = 0; c < Chains; c++) begin
        bit [31:0] status;
        status_of(c, status);
        if (!status[3]) report_error($sformatf("%s: chain %0d not on probation", where, c));
      end
    endtask

    task trial(int round);
      longint strobe_cycle;
      longint done_at[Chains];
      bit [31:0] status;
      probation_all($sformatf("round %0d, on probation", round));
      env.source.kind = gd_tx_source::SrcPeaky;
      env.wait_cycles(3000);
      for (int c = 0; c < Chains; c++) gd_model_defer_rollback(c, 1);

      // every chain clips, so all are muted by the strobe and ask for their rollback
      guard_limits(32'hffff_ffff, 3, 32'hffff);
      strobe_cycle = vif.cycle + 1 + 40;
      env.radio.start(40);
      for (int c = 0; c < Chains; c++) begin
        gd_apb_item item = new;
        item.write = 1;
        item.addr = chain_reg(c, ChCmd);
        item.data = CmdRollback;
        item.strb = 4'hf;
        item.start_cycle = strobe_cycle + FirstOffset + round + Rounds * c - 1;
        env.apb.transfer(item);
        done_at[c] = item.done_cycle;
      end
      env.radio.hold();
      guard_limits();
      while (vif.cycle < strobe_cycle + 400) env.wait_cycles(1);

      // one rollback either way; a second request in another cycle is refused
      for (int c = 0; c < Chains; c++) begin
        int offset = int'(done_at[c] - strobe_cycle);
        status_of(c, status);
        single_at[offset] = !status[18];
        $display("software rollback %0d cycles after the muting strobe on chain %0d: %s", offset,
                 c, status[18] ? "refused as a second request" : "one request");
        if (status[18]) void'(gd_model_resolve_rollback(c, RollbackAfter));
        gd_model_defer_rollback(c, 0);
        check_status(c, $sformatf("software rollback %0d cycles after the muting strobe", offset));
      end
      quiet();
      clear_mutes();
      env.wait_cycles(20);
      for (int c = 0; c < Chains; c++) check_status(c, "mutes cleared");
    endtask

    task run();
      int singles = 0;
      set_budget(3000000);
      bring_up();
      start_watch();
      gd_model_guard_checks(GuardFaults);
      env.obs.mode = 1;
      env.source.make_ofdm(24, 5000.0);
      env.source.kind = gd_tx_source::SrcOfdm;
      write(RegClipLevel, 32'h1800);
      dpd_on('1, 1);
      identity_all("identity swapped in");
      judge_chains('1);
      for (int c = 0; c < Chains; c++)
        write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn | CtrlCfrEn);
      commit_held();
      for (int round = 0; round < Rounds; round++) trial(round);
      foreach (single_at[offset]) if (single_at[offset]) singles++;
      $display("%0d of %0d offsets gave a single rollback request", singles, single_at.num());
      if (singles == 0)
        report_error("no software rollback met the guard's rollback as one request at any offset");
      check_latency("end");
      finish_checks();
    endtask
  endclass

  // the judge of a verdict reaching the banks around the boundary read of a swap
  class gd_test_meet_judge_boundary extends gd_stress_test;
    localparam int Settle = 64;
    localparam int ReadDelay = 124;
    localparam int JudgedBefore = 0;
    localparam int JudgeStale = 1;
    localparam int CaptureStale = 2;
    int outcome_at[int];
    longint lead;
    int near;

    function new(gd_env env);
      super.new(env, "meet_judge_boundary");
    endfunction

    // the scheduler enabled at one phase of the tone table, so every capture holds the same
    // samples
    task enable_in_phase();
      gd_apb_item item = new;
      longint done_cycle = vif.cycle + 40;
      done_cycle += (1024 - done_cycle % 1024) % 1024;
      item.write = 1;
      item.addr = RegObsCtrl;
      item.data = 32'h0004_1001;
      item.strb = 4'hf;
      item.start_cycle = done_cycle - 1;
      env.apb.transfer(item);
    endtask

    // one capture of chain 0, with the scheduler stopped once the switch opens
    task capture(output longint rise);
      int rises = obs_rise[0].size();
      int falls = obs_fall[0].size();
      longint start = vif.cycle;
      enable_in_phase();
      while (obs_rise[0].size() == rises && vif.cycle - start < 50000) env.wait_cycles(1);
      rise = obs_rise[0].size() > rises ? obs_rise[0][rises] : -1;
      while (obs_fall[0].size() == falls && vif.cycle - start < 50000) env.wait_cycles(1);
      write(RegObsCtrl, 32'h0004_1000);
      if (rise < 0 || obs_fall[0].size() == falls) report_error("no capture of chain 0");
    endtask

    task wait_landed(output bit [31:0] status);
      longint start = vif.cycle;
      do begin
        env.wait_cycles(50);
        status_of(0, status);
      end while (status[4] && vif.cycle - start < 200000);
      if (status[4]) report_error("chain 0 still in flight");
    endtask

    // a capture with no strobe near it: the judged bit gives the lead from the switch
    task calibrate(int index);
      bit [31:0] status;
      int rises = obs_rise[0].size();
      int falls = obs_fall[0].size();
      longint start = vif.cycle;
      command(0, CmdInit);
      wait_ready(0);
      enable_in_phase();
      while (obs_rise[0].size() == rises && vif.cycle - start < 100000) env.wait_cycles(1);
      while (obs_fall[0].size() == falls && vif.cycle - start < 100000) env.wait_cycles(1);
      write(RegObsCtrl, 32'h0004_1000);
      do status_of(0, status); while (!status[11] && status[4] && vif.cycle - start < 200000);
      if (!status[11]) begin
        report_error($sformatf(
                     "capture %0d with no strobe near it: active bank never judged, CH_STATUS 0x%08h",
                     index,
                     status
                     ));
        wait_landed(status);
      end else begin
        lead = vif.cycle - obs_rise[0][rises];
        $display("capture %0d: judged bit seen %0d cycles after the switch closed", index, lead);
        wait_landed(status);
        gd_model_set_judged(0);
      end
      boundary("judged bank swapped out");
    endtask

    task trial(int delta);
      bit [31:0] prior, status;
      longint rise, strobe_cycle;
      longint judged_seen = -1, swap_seen = -1;
      bit [31:0] observations, counted;
      int outcome;
      command(0, CmdInit);
      wait_ready(0);
      status_of(0, prior);
      read(chain_reg(0, ChObs), observations);
      capture(rise);
      strobe_cycle = rise + lead - ReadDelay + delta;
      if (strobe_cycle <= vif.cycle + 2) begin
        $display("offset %0d: capture ended after the planned strobe, no trial", delta);
        wait_landed(status);
        single_strobe(10);
        env.wait_cycles(250);
        return;
      end
      env.radio.start(int'(strobe_cycle - vif.cycle - 1));

      // status changes as the reads see them; a judge seen before the swap corrects the lead
      status = prior;
      while (vif.cycle < strobe_cycle + 400) begin
        bit [31:0] now;
        status_of(0, now);
        if ((now ^ status) & 32'h00f8_3800)
          $display(
              "offset %0d: CH_STATUS 0x%08h at %0d cycles from the strobe",
              delta,
              now,
              vif.cycle - strobe_cycle
          );
        if (now[11] && !status[11]) judged_seen = vif.cycle;
        if (now[13:12] != status[13:12]) swap_seen = vif.cycle;
        status = now;
      end
      env.radio.hold();
      if (env.radio.last_strobe != strobe_cycle)
        report_error($sformatf(
                     "strobe in cycle %0d, wanted %0d", env.radio.last_strobe, strobe_cycle));
      wait_landed(status);

      // roles (S, L, A) when the judge came first, (S, A, L) when it was dropped
      if (status[13:12] != prior[15:14])
        report_error($sformatf(
                     "offset %0d: no swap, CH_STATUS 0x%08h before 0x%08h", delta, status, prior));
      if (status[11])
        report_error($sformatf(
                     "offset %0d: the judge of the old generation judged the new active bank, CH_STATUS 0x%08h",
                     delta,
                     status
                     ));
      if (status[17:16] == prior[13:12] && !status[19]) outcome = JudgedBefore;
      else if (status[17:16] == prior[17:16] && status[19]) outcome = JudgeStale;
      else if (status[17:16] == prior[17:16] && status[22:20] == 3'd5) outcome = CaptureStale;
      else begin
        outcome = -1;
        report_error($sformatf(
                     "offset %0d: CH_STATUS 0x%08h before 0x%08h is none of the allowed outcomes",
                     delta,
                     status,
                     prior
                     ));
      end
      read(chain_reg(0, ChObs), counted);
      $display(
          "strobe %0d cycles from the judge, in cycle %0d: %s, CH_OBS 0x%08h to 0x%08h", delta,
          strobe_cycle,
          outcome == JudgedBefore ? "judged before the swap" : outcome == JudgeStale ? "judge dropped as stale" : outcome == CaptureStale ? "capture discarded" : "other",
          observations, counted);
      outcome_at[delta] = outcome;
      if (outcome == JudgeStale || (outcome == JudgedBefore && swap_seen - judged_seen < 30))
        near++;
      if (judged_seen >= 0 && swap_seen > judged_seen) lead = judged_seen - rise;
      command(0, CmdClearFault);
      env.wait_cycles(20);
    endtask

    task run();
      int judged = 0, dropped = 0;
      set_budget(3000000);
      bring_up();
      start_watch();
      env.obs.mode = 1;
      env.source.make_ofdm(24, 5000.0);
      env.source.kind = gd_tx_source::SrcOfdm;
      write(chain_reg(0, ChCtrl), CtrlEnable | CtrlDpdEn | CtrlAdaptEn);
      for (int c = 1; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn);
      commit_held();
      identity_all("identity swapped in");
      write(RegSolveMinDrive, 32'hffff_ffff);
      write(RegObsSettle, Settle);
      write(RegObsCdelay, 4);
      for (int k = 0; k < 3; k++) calibrate(k);

      // every bank holds the identity, so the roles the model keeps do not change the output
      gd_model_obs_running(1);
      for (int delta = -7900; delta < -100; delta += 800) trial(delta);
      for (int delta = -24; delta <= 24; delta += 3) trial(delta);
      foreach (outcome_at[d]) begin
        if (outcome_at[d] == JudgedBefore) judged++;
        if (outcome_at[d] == JudgeStale || outcome_at[d] == CaptureStale) dropped++;
      end

      // the verdict latency moves from capture to capture, so the exact cycle is not placed
      $display("%0d trials judged before the swap, %0d dropped or discarded, %0d near the read",
               judged, dropped, near);
      if (judged == 0 || dropped == 0)
        report_error("the trials did not reach both sides of the boundary read");
      finish_checks();
    endtask
  endclass

  // an adaptive update and an image load for one chain, in both arrival orders
  class gd_test_meet_update_image extends gd_stress_test;
    localparam int Settle = 64;
    gd_coef_set set = new;

    function new(gd_env env);
      super.new(env, "meet_update_image");
    endfunction

    // one observation of chain 0 with the solve allowed, then its update ready in the shadow
    task update_ready(output bit [31:0] status);
      int falls = obs_fall[0].size();
      longint start = vif.cycle;
      gd_model_obs_running(1);
      write(RegObsCtrl, 32'h0004_1001);
      while (obs_fall[0].size() == falls && vif.cycle - start < 100000) env.wait_cycles(1);
      write(RegObsCtrl, 32'h0004_1000);

      // a shadow already ready goes back to building when the update replaces it
      do begin
        env.wait_cycles(10);
        status_of(0, status);
      end while (status[7:6] == 2'd2 && status[4] && vif.cycle - start < 300000);
      do begin
        env.wait_cycles(100);
        status_of(0, status);
      end while (status[7:6] != 2'd2 && status[4] && vif.cycle - start < 300000);
      $display("update of chain 0: CH_STATUS 0x%08h", status);
      if (status[7:6] != 2'd2 || status[22:20] != 3'd1)
        report_error($sformatf("chain 0: no update ready in the shadow, CH_STATUS 0x%08h", status));
    endtask

    task run();
      bit [31:0] status, prior;
      longint sent;
      bit [31:0] seen;
      set_budget(2500000);
      bring_up();
      start_watch();
      env.obs.mode = 1;
      env.source.make_ofdm(24, 5000.0);
      env.source.kind = gd_tx_source::SrcPeaky;
      write(chain_reg(0, ChCtrl), CtrlEnable | CtrlDpdEn | CtrlAdaptEn);
      for (int c = 1; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable | CtrlDpdEn);
      commit_held();
      identity_all("identity swapped in");
      write(RegObsSettle, Settle);
      write(RegObsCdelay, 4);

      // The stand-in receiver copies the actuator output, so E is the small error of the delay
      // estimate and the interpolation. FLOOR 12 (2^-20) lets every verdict pass, which is not
      // under test here.
      write(RegGuardMargin, 32'h0000_0c60);

      // the image arrives after the update is ready and replaces it
      update_ready(status);
      if (status[11]) gd_model_set_judged(0);
      set.identity();
      set.coef_i[0] = 32'h00c0_0000;
      load_image_dma(0, set, 32'h00d0_0000);
      model_image(0, set);
      wait_ready(0);
      status_of(0, status);
      if (status[22:20] != 3'd7)
        report_error($sformatf(
                     "chain 0: update replaced by an image not counted as superseded, CH_STATUS 0x%08h",
                     status
                     ));
      gd_model_obs_running(0);
      boundary("image swapped in over the update");
      check_latency("image swapped in");

      // the update arrives after the image is ready and replaces it; the model can not
      // follow the update, so the output only has to differ from the image's gain of 0.5
      env.wait_cycles(1000);
      env.scoreboard.check_outputs = 0;
      set.identity();
      set.coef_i[0] = 32'h0080_0000;
      load_image_dma(0, set, 32'h00d1_0000);
      model_image(0, set);
      wait_ready(0);
      status_of(0, prior);
      update_ready(status);
      if (status[22:20] != 3'd1)
        report_error($sformatf("chain 0: update after the image not built, CH_STATUS 0x%08h", status
                     ));
      single_strobe(10);
      env.wait_cycles(300);
      quiet();
      sent = vif.cycle + 20;
      env.source.inject(sent, 0, pack_iq(1800, -1400));
      env.wait_cycles(Latency + 60);
      seen = env.dac.history[sent+Latency][31:0];
      $display("marker (1800, -1400) after the swap: (%0d, %0d)", sample_i(seen), sample_q(seen));
      if (seen == pack_iq(900, -700) || seen == pack_iq(1800, -1400))
        report_error($sformatf(
                     "chain 0: the set swapped in is not the later update, marker left as (%0d, %0d)",
                     sample_i(
                         seen
                     ),
                     sample_q(
                         seen
                     )
                     ));
      write(RegObsCtrl, 32'h0004_1000);
    endtask
  endclass

  // a clear that waits for the answer to its own rollback, and a second rollback written
  // before or after it
  class gd_test_meet_clear_rollback extends gd_stress_test;
    localparam int MaxOffset = 5;
    localparam int Gap = 60;

    function new(gd_env env);
      super.new(env, "meet_clear_rollback");
    endfunction

    task expect_refused(int chain, bit refused, string where);
      bit [31:0] status;
      status_of(chain, status);
      if (status[18] != refused)
        report_error(
            $sformatf(
            "%s: chain %0d CH_STATUS 0x%08h, RB_REFUSED %0b expected", where, chain, status, refused
            ));
    endtask

    // Last-good is invalid, so every rollback is refused. The clear acts once the refusal of
    // the rollback in its own write has come back. A second rollback written after the clear
    // leaves RB_REFUSED set, one written before it is cleared with the first.
    task trial(int chain, bit clear_first, int offset);
      longint base = vif.cycle + 20;
      longint clear_done, second_done;
      string where;
      if (offset == 0) begin
        command_at(chain, CmdRollback | CmdClearFault, base, clear_done);
        second_done = clear_done;
      end else if (clear_first) begin
        command_at(chain, CmdRollback | CmdClearFault, base, clear_done);
        command_at(chain, CmdRollback, base + offset, second_done);
      end else begin
        command_at(chain, CmdRollback, base, second_done);
        command_at(chain, CmdRollback | CmdClearFault, base + offset, clear_done);
      end
      where = $sformatf(
          "%s %0d cycles %s the clear",
          offset == 0 ? "rollback" : "second rollback",
          offset,
          clear_first ? "after" : "before"
      );
      if ((clear_first ? second_done - clear_done : clear_done - second_done) != offset)
        report_error($sformatf(
                     "%s: writes completed in cycles %0d and %0d", where, clear_done, second_done));
      env.wait_cycles(Gap);
      expect_refused(chain, clear_first && offset > 0, where);
      check_status(chain, where);
      command(chain, CmdClearFault);
      env.wait_cycles(20);
      check_status(chain, {where, ", cleared"});
    endtask

    task run();
      int trials = 0;
      set_budget(400000);
      bring_up();
      env.source.kind = gd_tx_source::SrcRandom;
      env.wait_cycles(200);
      for (int order = 0; order < 2; order++)
        for (int offset = 0; offset <= MaxOffset; offset++) begin
          // two writes of one port complete at least two cycles apart
          if (offset == 1 || (offset == 0 && order == 1)) continue;
          for (int c = 0; c < Chains; c++) trial(c, order == 1, offset);
          trials++;
        end
      $display("%0d orders and offsets on %0d chains", trials, Chains);
      finish_checks();
    endtask
  endclass

  function automatic gd_test gd_make_stress_test(string name, gd_env env);
    case (name)
      "meet_commands": begin
        gd_test_meet_commands test = new(env);
        return test;
      end
      "meet_image_init": begin
        gd_test_meet_image_init test = new(env);
        return test;
      end
      "meet_export": begin
        gd_test_meet_export test = new(env);
        return test;
      end
      "dma_errors": begin
        gd_test_dma_errors test = new(env);
        return test;
      end
      "dma_reset": begin
        gd_test_dma_reset test = new(env);
        return test;
      end
      "reset_one_cycle": begin
        gd_test_reset_one_cycle test = new(env);
        return test;
      end
      "meet_guard_rollback": begin
        gd_test_meet_guard_rollback test = new(env);
        return test;
      end
      "meet_judge_boundary": begin
        gd_test_meet_judge_boundary test = new(env);
        return test;
      end
      "meet_update_image": begin
        gd_test_meet_update_image test = new(env);
        return test;
      end
      "obs2_capture": begin
        gd_test_obs2_capture test = new(env);
        return test;
      end
      "meet_clear_rollback": begin
        gd_test_meet_clear_rollback test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
