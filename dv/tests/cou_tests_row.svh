// =============================================================================
// cou_tests_row.svh : row path and refresh test dispatch
// =============================================================================

task automatic run_test_row(cou_env env, string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask
