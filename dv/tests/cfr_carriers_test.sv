`timescale 1ns / 1ps
package cfr_carriers_pkg;
  import gd_tb_pkg::*;
  import gd_top_tests_pkg::*;
  import gd_plant_pkg::*;
  import cfr_target_pkg::*;

  // two 40 MHz carriers at -60 and +60 MHz through noise-shaped pulses, samples dumped
  class cfr_carriers_test extends cfr_target_test;
    // offsets of -60 and +60 MHz; weights of 1/3 and 2/3 in both stages give the first
    // carrier a quarter of the second one's noise power
    bit [23:0] offset[2] = '{24'hd65555, 24'h29aaab};
    bit [31:0] weight[2] = '{32'h2aab_2aab, 32'h5555_5555};

    function new(gd_env env, gd_sample_source source, gd_plant_link plant);
      super.new(env, source, plant);
      name = "cfr_carriers";

      // thresholds 8.6 and 8.0 dB and clip level 7.4 dB above the rms of the signal
      threshold1 = 16'h3d44;
      threshold2 = 16'h392d;
      clip_level = 16'h355c;
      pulse_file = "dv/tests/cases/pulse_nr40.hex";
    endfunction

    // carriers and CFR_SHAPE first, so the COMMIT of the inherited set-up is held until
    // the synthesis of the last pulse tap is done
    task configure();
      for (int k = 0; k < 2; k++) begin
        write_expect(RegCarCtrl + 16'(CarStride * k), 32'h1, 0, "CAR_CTRL");
        write_expect(RegCarFreq + 16'(CarStride * k), {8'd0, offset[k]}, 0, "CAR_FREQ");
        write_expect(RegCarWeight + 16'(CarStride * k), weight[k], 0, "CAR_WEIGHT");
      end
      write_expect(RegCfrShape, 1, 0, "CFR_SHAPE");
      super.configure();
    endtask

    function void write_settings(string path);
      int fd = $fopen(path, "w");
      if (fd == 0) begin
        report_error({"cannot write ", path});
        return;
      end
      $fdisplay(fd, "{\"weights\": [%0d, %0d], \"offsets\": [%0d, %0d]}", weight[0], weight[1],
                offset[0], offset[1]);
      $fclose(fd);
    endfunction

    task run();
      string dir = out_dir();
      int seed = int'($urandom % 1000000);
      string options;
      void'($value$plusargs("DATA_SEED=%d", seed));
      set_budget(longint'(symbols) * 13152 + 40000);
      bring_up();

      options = $sformatf(" --seed %0d --symbols %0d --chains %0d --signal nr40x2", seed, symbols,
                          Chains);
      options = {options, $sformatf(" --rms-dbfs %.1f --out %s/ofdm.txt", rms_dbfs, dir)};
      if (run_python("dv/py/ofdm.py", options) != 0) return;
      if (source.load({dir, "/ofdm.txt"}) <= 0) return;
      write_settings({dir, "/carriers.json"});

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
