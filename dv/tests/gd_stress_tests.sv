package gd_stress_tests_pkg;
  import gd_tb_pkg::*;
  import gd_top_tests_pkg::*;

  function automatic gd_test gd_make_stress_test(string name, gd_env env);
    case (name)
      default: return null;
    endcase
  endfunction

endpackage
