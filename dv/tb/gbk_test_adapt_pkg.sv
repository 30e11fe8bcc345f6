// =============================================================================
// gbk_test_adapt_pkg.sv : top-level tests of the adaptation
// =============================================================================

package gbk_test_adapt_pkg;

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
