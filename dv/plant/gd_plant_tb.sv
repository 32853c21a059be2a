`timescale 1ns / 1ps
`include "gd_defs.vh"

module gd_plant_tb;
  import gd_tb_pkg::*;
  import gd_top_tests_pkg::*;
  import gd_plant_pkg::*;
  import cfr_target_pkg::*;
  import cfr_carriers_pkg::*;
  import loop_pkg::*;
  import loop_case_pkg::*;
  import loop_temp_pkg::*;
  import loop_temp_wide_pkg::*;

  gd_tb_if tb_if ();

  initial tb_if.clk = 1'b0;
  always #1.356 tb_if.clk = ~tb_if.clk;

  gd_tb_dut dut (.tb_if(tb_if));

  initial begin
    gd_env env;
    gd_sample_source source;
    gd_plant_link plant;
    gd_test test;
    cfr_target_test cfr;
    cfr_carriers_test carriers;
    loop_test loop;
    loop_case_test loop_case;
    loop_temp_test loop_temp;
    loop_temp_wide_test loop_temp_wide;
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "cfr_target";
    env = new(tb_if);
    source = new(tb_if);
    plant = new(tb_if, source);
    case (name)
      "cfr_target": begin
        cfr  = new(env, source, plant);
        test = cfr;
      end
      "cfr_carriers": begin
        carriers = new(env, source, plant);
        test = carriers;
      end
      "loop": begin
        loop = new(env, source, plant);
        test = loop;
      end
      "loop_case": begin
        loop_case = new(env, source, plant);
        test = loop_case;
      end
      "loop_temp": begin
        loop_temp = new(env, source, plant);
        test = loop_temp;
      end
      "loop_temp_wide": begin
        loop_temp_wide = new(env, source, plant);
        test = loop_temp_wide;
      end
      default: $fatal(1, "no test named %s", name);
    endcase
    start_env(env, source, plant);
    test.run();
    test.finish();
  end
endmodule
