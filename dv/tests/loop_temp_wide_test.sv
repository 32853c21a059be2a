`timescale 1ns / 1ps
`include "gd_defs.vh"

package loop_temp_wide_pkg;
  import gd_tb_pkg::*;
  import gd_top_tests_pkg::*;
  import gd_plant_pkg::*;
  import loop_pkg::*;
  import loop_case_pkg::*;
  import loop_temp_pkg::*;

  // the temperature revisit case with readings moving 4 degrees C at a time between 8 and 40
  // degrees C and the guard margin at its reset value
  class loop_temp_wide_test extends loop_temp_test;
    function new(gd_env env, gd_sample_source source, gd_plant_link plant);
      super.new(env, source, plant);
      name = "loop_temp_wide";
      case_name = "revisit";
    endfunction

    task wander_wide();
      int step;
      while (watching) begin
        for (int c = 0; c < Chains && watching; c++) begin
          env.wait_cycles($urandom_range(1000, 2000));
          step = $urandom_range(0, 64) - 32;
          if (temperature[c] + step < 8 * 8 || temperature[c] + step > 40 * 8) step = -step;
          move_temperature(c, temperature[c] + step);
        end
      end
    endtask

    task run();
      gd_coef_set set = new;
      bit [31:0] temp, tstat;
      $display("case %s, readings 8 to 40 degrees C", case_name);
      set.identity();
      set_up();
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
      read(RegGuardMargin, temp);
      if (temp != 32'h60) fail($sformatf("GUARD_MARGIN 0x%08h, expected the reset value", temp));

      move_all(24 * 8);
      watching = 1;
      fork
        wander_wide();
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
      void'(gd_plant_finish());
    endtask
  endclass

endpackage
