// =============================================================================
// gbk_test_cal_pkg.sv : top-level tests of the calibration
// =============================================================================

package gbk_test_cal_pkg;

  import gbk_tb_pkg::*;
  import gbk_test_pkg::*;

  // ===========================================================================
  // Test by name
  // ===========================================================================
  function automatic gbk_test create_test(string name, gbk_env env);
    case (name)
      default: return null;
    endcase
  endfunction

endpackage
