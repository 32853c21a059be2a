module gd_model_selftest;
  import "DPI-C" function int gd_model_self_test();

  initial begin
    if (gd_model_self_test() != 0) $fatal(1, "reference model self-test failed");
    $display("PASS");
    $finish;
  end
endmodule
