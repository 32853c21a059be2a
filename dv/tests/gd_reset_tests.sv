package gd_reset_tests_pkg;
  import gd_tb_pkg::*;
  import gd_top_tests_pkg::*;

  // Every chain muted by a power limit of 0 under traffic, then a reset of 1, 2 and 3 cycles.
  // The reset clears every mute at once, and the chains run again from their reset values.
  class gd_test_reset_muted extends gd_test;
    function new(gd_env env);
      super.new(env, "reset_muted");
    endfunction

    task mute_all(string where);
      bit [31:0] status;
      for (int c = 0; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable);
      commit_held();
      guard_limits(0);
      single_strobe(400);
      single_strobe(400);
      env.wait_cycles(40);
      for (int c = 0; c < Chains; c++) begin
        read(chain_reg(c, ChStatus), status);
        if (!status[1])
          report_error($sformatf("%s: chain %0d not muted, CH_STATUS 0x%08h", where, c, status));
      end
      check_status_all(where);
    endtask

    task run();
      set_budget(400000);
      bring_up();
      gd_model_guard_checks(GuardFaults);
      env.source.make_ofdm(24, 6000.0);
      env.source.kind  = gd_tx_source::SrcPeaky;
      env.radio.period = 1500;

      for (int cycles = 1; cycles <= 3; cycles++) begin
        bit [31:0] status;
        string where = $sformatf("reset of %0d cycles", cycles);
        mute_all({where, ", before"});
        env.wait_cycles($urandom_range(0, 20));
        env.reset(cycles);
        generation = 0;
        env.wait_cycles(ResetDelay + 8);
        for (int c = 0; c < Chains; c++) begin
          read(chain_reg(c, ChStatus), status);
          if (status[2:1] != 0)
            report_error($sformatf("%s: chain %0d CH_STATUS 0x%08h after it", where, c, status));
        end
        check_status_all({where, ", after"});
      end
      check_latency("end");
      check_counters_quiet();
    endtask
  endclass

  // A reset starting in every cycle of an APB read in flight, to a chain register and to a
  // global one, for 1 and 2 cycles. The manager drops PSEL and PENABLE in the first reset
  // cycle, and sets up the next access in the first cycle after the reset.
  class gd_test_reset_apb_access extends gd_test;
    localparam int ChainAnswerMost = 8;

    function new(gd_env env);
      super.new(env, "reset_apb_access");
    endfunction

    // Setup in cycle s, reset low from cycle s + offset for the cycles given. An access already
    // answered before s + offset is completed as usual and no reset is applied.
    task cut_access(bit [15:0] addr, int offset, int cycles, output bit cut);
      longint setup;
      cut = 0;
      env.apb.lock.get();
      @(negedge vif.clk);
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = addr;
      vif.pwdata = $urandom;
      vif.pstrb = 4'h0;
      setup = vif.cycle + 1;
      for (int k = 1; k <= offset; k++) begin
        @(negedge vif.clk);
        if (vif.pready_s === 1'b1) begin
          env.apb.idle();
          env.apb.last_sync = $realtime;
          env.apb.lock.put();
          return;
        end
        if (k < offset) vif.penable = 1;
      end
      $display("read 0x%04h set up in cycle %0d, reset low in cycles %0d to %0d", addr, setup,
               vif.cycle + 1, vif.cycle + cycles);
      vif.rst_n = 0;
      env.apb.idle();
      repeat (cycles) @(negedge vif.clk);
      vif.rst_n = 1;
      cut = 1;
      env.apb.last_sync = $realtime;
      env.apb.lock.put();
    endtask

    // a read set up in the first cycle after the reset starts when the registers leave it
    task first_read(bit [15:0] addr, int answer_most, bit check_data, bit [31:0] expected,
                    string where);
      gd_apb_item item = new;
      longint start;
      item.write = 0;
      item.addr = addr;
      item.start_cycle = vif.cycle + 1;
      env.apb.transfer(item);
      start = item.setup_cycle + ResetDelay;
      if (item.slverr || item.done_cycle <= start || item.done_cycle > start + answer_most ||
          (check_data && item.rdata != expected))
        report_error($sformatf("%s: first access after the reset: %s", where, item.describe()));
    endtask

    task run();
      int cuts = 0;
      set_budget(200000);
      bring_up();
      env.source.make_ofdm(24, 6000.0);
      env.source.kind = gd_tx_source::SrcPeaky;
      for (int c = 0; c < Chains; c++) write(chain_reg(c, ChCtrl), CtrlEnable | CtrlCfrEn);
      commit_held();
      env.wait_cycles(200);

      for (int cycles = 1; cycles <= 2; cycles++) begin
        for (int offset = 1; offset <= ChainAnswerMost; offset++) begin
          int chain = $urandom_range(0, Chains - 1);
          bit cut;
          string where = $sformatf(
              "CH_STATUS of chain %0d, reset from setup + %0d for %0d cycles", chain, offset, cycles
          );
          cut_access(chain_reg(chain, ChStatus), offset, cycles, cut);
          if (cut) begin
            cuts++;
            generation = 0;
            first_read(chain_reg(chain, ChStatus), ChainAnswerMost, 0, 0, where);
            check_status_all(where);
          end
          env.wait_cycles($urandom_range(0, 30));
        end

        begin
          bit cut;
          string where = $sformatf("ID, reset from setup + 1 for %0d cycles", cycles);
          cut_access(RegId, 1, cycles, cut);
          if (!cut) report_error({where, ": answered in its setup cycle"});
          generation = 0;
          first_read(RegId, 1, 1, 32'h4744_0001, where);
          read_expect(RegCommitStatus, 0, '1, {where, ", COMMIT_STATUS"});
          env.wait_cycles($urandom_range(0, 30));
        end
      end

      if (cuts < 2) report_error($sformatf("only %0d chain status reads cut by a reset", cuts));
      $display("%0d chain status reads cut by a reset", cuts);
      check_latency("end");
      check_counters_quiet();
    endtask
  endclass

  function automatic gd_test gd_make_reset_test(string name, gd_env env);
    case (name)
      "reset_muted": begin
        gd_test_reset_muted test = new(env);
        return test;
      end
      "reset_apb_access": begin
        gd_test_reset_apb_access test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
