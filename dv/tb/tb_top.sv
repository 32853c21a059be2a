`include "gd_defs.vh"

module tb_top;
  import gd_tb_pkg::*;
  import gd_top_tests_pkg::*;
  import gd_safety_tests_pkg::*;
  import gd_corner_tests_pkg::*;
  import gd_stress_tests_pkg::*;
  import gd_reset_leak_tests_pkg::*;
  import gd_outcome_tests_pkg::*;
  import gd_temp_tests_pkg::*;
  import gd_sched_tests_pkg::*;
  import gd_agree_tests_pkg::*;
  import gd_guard_tests_pkg::*;
  import gd_recheck_tests_pkg::*;
  import gd_shape_tests_pkg::*;
  import gd_reset_tests_pkg::*;

  gd_tb_if tb_if ();

  initial tb_if.clk = 1'b0;
  always #1 tb_if.clk = ~tb_if.clk;

  gd_tb_dut dut (.tb_if(tb_if));

  initial begin
    gd_env  env;
    gd_test test;
    string  name;
    if (!$value$plusargs("TEST=%s", name)) name = "bypass_datapath";
    env  = new(tb_if);
    test = gd_make_test(name, env);
    if (test == null) test = gd_make_safety_test(name, env);
    if (test == null) test = gd_make_corner_test(name, env);
    if (test == null) test = gd_make_stress_test(name, env);
    if (test == null) test = gd_make_reset_leak_test(name, env);
    if (test == null) test = gd_make_outcome_test(name, env);
    if (test == null) test = gd_make_temp_test(name, env);
    if (test == null) test = gd_make_sched_test(name, env);
    if (test == null) test = gd_make_agree_test(name, env);
    if (test == null) test = gd_make_guard_test(name, env);
    if (test == null) test = gd_make_recheck_test(name, env);
    if (test == null) test = gd_make_shape_test(name, env);
    if (test == null) test = gd_make_reset_test(name, env);
    if (test == null) $fatal(1, "no test named %s", name);
    env.start();
    test.run();
    test.finish();
  end
endmodule
