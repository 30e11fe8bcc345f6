// =============================================================================
// gbk_test_mlse_pkg.sv : top-level tests of the MLSE detector
// =============================================================================

package gbk_test_mlse_pkg;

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
