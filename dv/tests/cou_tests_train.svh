// =============================================================================
// cou_tests_train.svh : training and drift test dispatch
// =============================================================================

`include "test_train_lib.svh"
`include "test_train_selftest.svh"
`include "test_train.svh"
`include "test_train_drift.svh"
`include "test_train_one_vba.svh"
`include "test_train_token.svh"
`include "test_train_drift_first.svh"
`include "test_train_drift_budget.svh"
`include "test_train_drift_loss.svh"
`include "test_train_round_trace.svh"
`include "test_train_drift_vba7.svh"
`include "test_train_drift_wloss.svh"

task automatic run_test_train(cou_env env, string name, output bit found);
  found = 1;
  case (name)
`ifndef COU_SKIP_TRAIN
    "train_phy_selftest":  test_train_phy_selftest(env);
    "train_center":        test_train_center(env);
    "train_reset_traffic": test_train_reset_traffic(env);
    "train_claim_vba7":    test_train_claim_vba7(env);
    "train_claim_drift":   test_train_claim_drift(env);
    "train_error":         test_train_error(env);
    "train_drift":         test_train_drift(env);
    "train_drift_write":   test_train_drift_write(env);
    "train_drift_collide": test_train_drift_collide(env);
    "train_drift_fast":    test_train_drift_fast(env);
    "train_reset_drift":   test_train_reset_drift(env);
    "train_drift_reverse": test_train_drift_reverse(env);
    "row_one_vba_stream":  test_row_one_vba_stream(env);
    "train_reset_mid_round": test_train_reset_mid_round(env);
    "train_drift_read_stream": test_train_drift_read_stream(env);
    "train_drift_write_stream": test_train_drift_write_stream(env);
    "train_drift_turn_stream": test_train_drift_turn_stream(env);
    "train_token_drop":    test_train_token_drop(env);
    "train_drift_first":   test_train_drift_first(env);
    "train_budget_column_stream": test_train_budget_column_stream(env);
    "train_budget_column_random": test_train_budget_column_random(env);
    "train_drift_read_loss": test_train_drift_read_loss(env);
    "train_drift_read_loss_random": test_train_drift_read_loss_random(env);
    "train_drift_vba7_stream": test_train_drift_vba7_stream(env);
    "train_drift_write_loss": test_train_drift_write_loss(env);
`endif
    default:               found = 0;
  endcase
endtask
