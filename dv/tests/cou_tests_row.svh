// =============================================================================
// cou_tests_row.svh : row path and refresh test dispatch
// =============================================================================

`include "test_row_basic.svh"
`include "test_row_qos.svh"
`include "test_row_latency.svh"
`include "test_row_random.svh"
`include "test_row_refresh.svh"
`include "test_row_refresh_batch.svh"
`include "test_row_overdue.svh"
`include "test_row_adm.svh"
`include "test_adm_lib.svh"
`include "test_adm_stall.svh"
`include "test_adm_bypass.svh"
`include "test_adm_rewrite.svh"
`include "test_adm_reset.svh"
`include "test_adm_claims.svh"
`include "test_row_corner.svh"
`include "test_cov_space_training.svh"
`include "test_row_choice.svh"

task automatic run_test_row(cou_env env, string name, output bit found);
  found = 1;
  case (name)
`ifndef COU_SKIP_ROW
    "row_ar_example":               test_row_ar_example(env);
    "row_aw_example":               test_row_aw_example(env);
    "row_col_mix":                  test_row_col_mix(env);
    "row_stream_util":              test_row_stream_util(env);
    "row_stream_odd":               test_row_stream_odd(env);
    "row_stream_refresh":           test_row_stream_refresh(env);
    "row_read_latency":             test_row_read_latency(env);
    "row_read_latency_forced":      test_row_read_latency_forced(env);
    "row_read_latency_passes":      test_row_read_latency_passes(env);
    "row_overdue_claims":           test_row_overdue_claims(env);
    "row_starve_mirror":            test_row_starve_mirror(env);
    "shares_8422_rows":             test_row_shares_rows(env);
    "shares_8422_mix":              test_row_shares_mix(env);
    "weight_rewrite_rows":          test_row_weight_rewrite(env);
    "row_random":                   test_row_random(env);
    "row_wr_refresh_due":           test_row_wr_refresh_due(env);
    "row_wr_refresh_batch":         test_row_wr_refresh_batch(env);
    "refresh_cap_hits":             test_refresh_cap_hits(env);
    "refresh_core_reset":           test_refresh_core_reset(env);
    "row_adm_crossed":              test_row_adm_crossed(env);
    "row_adm_stall_vba":            test_row_adm_stall_vba(env);
    "row_adm_stall_token":          test_row_adm_stall_token(env);
    "rready_stall_rows":            test_adm_rready_stall_rows(env);
    "rready_stall_others":          test_adm_rready_stall_others(env);
    "row_then_col_read":            test_adm_row_then_col_read(env);
    "weight_rewrite_rows_mixed_id": test_adm_weight_rewrite_mixed_id(env);
    "reset_mid_row_stream":         test_adm_reset_mid_row_stream(env);
    "row_claims_four_deep":         test_adm_row_claims_four_deep(env);
    "row_aged_pattern":             test_adm_row_aged_pattern(env);
    "row_odd_ccds":                 test_row_odd_ccds(env);
    "row_queue_full":               test_row_queue_full(env);
    "train_short_of_entries":       test_train_short_of_entries(env);
    "row_choice_return":            test_row_choice_return(env);
`endif
    default: found = 0;
  endcase
endtask
