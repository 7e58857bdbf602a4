// =============================================================================
// cou_tests_train.svh : training and drift test dispatch
// =============================================================================

task automatic run_test_train(cou_env env, string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask
