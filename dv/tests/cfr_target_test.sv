`timescale 1ns / 1ps
package cfr_target_pkg;
  import gd_tb_pkg::*;
  import gd_top_tests_pkg::*;
  import gd_plant_pkg::*;

  // OFDM at -15 dBFS through both CFR stages and the clipper, DPD bypassed, samples dumped
  class cfr_target_test extends gd_test;
    int symbols = 8;
    real rms_dbfs = -15.0;

    // thresholds 8.0 and 7.8 dB and clip level 7.25 dB above the rms of the signal
    bit [15:0] threshold1 = 16'h392d;
    bit [15:0] threshold2 = 16'h37e0;
    bit [15:0] clip_level = 16'h3472;
    bit [3:0] windows = 4'b1010;
    string pulse_file = "dv/tests/cases/pulse_ofdm100.hex";

    gd_sample_source source;
    gd_plant_link plant;

    function new(gd_env env, gd_sample_source source, gd_plant_link plant);
      super.new(env, "cfr_target");
      this.source = source;
      this.plant  = plant;
    endfunction

    task configure();
      logic [15:0] pulse[33];
      foreach (pulse[k]) pulse[k] = 'x;
      $readmemh(pulse_file, pulse);
      foreach (pulse[k])
        if ($isunknown(pulse[k])) begin
          report_error($sformatf("%s: no value for H[%0d]", pulse_file, k));
          return;
        end
      if (pulse[0] != 16'h7fff) report_error($sformatf("%s: H[0] is 0x%04h", pulse_file, pulse[0]));

      write_expect(RegCfrThr1, threshold1, 0, "stage 1 threshold");
      write_expect(RegCfrThr2, threshold2, 0, "stage 2 threshold");
      write_expect(RegCfrWin, windows, 0, "windows");
      write_expect(RegClipLevel, clip_level, 0, "clip level");
      for (int k = 0; k < 33; k++) begin
        write_expect(RegPulse1 + 16'(4 * k), pulse[k], 0, "stage 1 pulse");
        write_expect(RegPulse2 + 16'(4 * k), pulse[k], 0, "stage 2 pulse");
      end
      for (int c = 0; c < Chains; c++)
        write_expect(chain_reg(c, ChCtrl), CtrlEnable | CtrlCfrEn, 0, "CH_CTRL");
      commit_held();
    endtask

    function void write_samples(int fd, string line, bit [32*Chains-1:0] word);
      for (int c = 0; c < Chains; c++) begin
        int i = sample_i(word[32*c+:32]);
        int q = sample_q(word[32*c+:32]);
        line = {line, $sformatf(" %0d %0d", i, q)};
      end
      $fdisplay(fd, "%s", line);
    endfunction

    task stream_and_dump(string dir);
      int fd_in = $fopen({dir, "/cfr_in.txt"}, "w");
      int fd_out = $fopen({dir, "/cfr_out.txt"}, "w");
      longint first, last;
      if (fd_in == 0 || fd_out == 0) begin
        report_error({"cannot write the sample dumps in ", dir});
        return;
      end
      source.repeat_samples = 0;
      source.start(0);
      first = source.start_cycle;
      last  = first + source.samples.size() - 1;
      while (vif.cycle < last + Latency + 8) begin
        longint index;
        @(negedge vif.clk);
        index = source.index_at(vif.cycle);
        if (index >= 0)
          write_samples(fd_in, $sformatf("%0d %0d", vif.cycle, index), vif.s_tx_data_s);
        if (vif.cycle >= first + Latency)
          write_samples(fd_out, $sformatf("%0d", vif.cycle), vif.m_tx_data_s);
      end
      source.stop();
      $fclose(fd_in);
      $fclose(fd_out);
    endtask

    task run();
      string dir = out_dir();
      int seed = int'($urandom % 1000000);
      void'($value$plusargs("DATA_SEED=%d", seed));
      set_budget(longint'(symbols) * 13152 + 40000);
      bring_up();

      if (make_ofdm(seed, symbols, rms_dbfs, {dir, "/ofdm.txt"}) != 0) return;
      if (source.load({dir, "/ofdm.txt"}) <= 0) return;

      configure();
      stream_and_dump(dir);
      env.wait_cycles(20);
      for (int c = 0; c < Chains; c++) begin
        bit [31:0] clips, overflows;
        read(chain_reg(c, ChClip), clips);
        read(chain_reg(c, ChOvf), overflows);
        $display("chain %0d: %0d clips, %0d allocator overflows", c, clips, overflows);
        check_counters(c, "end");
      end
    endtask
  endclass

endpackage
