// =============================================================================
// cou_tests_ext.svh : scheduling and ordering test dispatch
// =============================================================================

`include "test_ext_lib.svh"
`include "test_ext_qos.svh"
`include "test_ext_rows.svh"
`include "test_ext_queues.svh"
`include "test_ext_sched.svh"
`include "test_ext_reset.svh"
`include "test_ext_stream.svh"
`include "test_row_lib.svh"
`include "test_row_stream.svh"
`include "cou_tests_train.svh"
`include "cou_tests_row.svh"
`include "test_ext_stop.svh"
`include "test_ext_apb_reset.svh"
`include "test_ext_live.svh"
`include "test_ext_row_shares.svh"
`include "test_ext_share_spread.svh"

task automatic run_test_ext(cou_env env, string name, output bit found);
  found = 1;
  case (name)
`ifndef COU_SKIP_EXT
    "shares_8422":              test_ext_shares_8422(env);
    "weight_rewrite":           test_ext_weight_rewrite(env);
    "weight_rewrite_zero":      test_ext_weight_rewrite_zero(env);
    "crossed_wr_row":           test_ext_crossed_wr_row(env);
    "hot_page":                 test_ext_hot_page(env);
    "full_queues":              test_ext_full_queues(env);
    "sched_c1":                 test_ext_sched_c1(env);
    "sched_c2":                 test_ext_sched_c2(env);
    "sched_c3":                 test_ext_sched_c3(env);
    "reset_recovery":           test_ext_reset_recovery(env);
    "write_read_load":          test_ext_write_read_load(env);
    "read_behind_write_stream": test_ext_read_behind_write_stream(env);
    "read_stream_bw":           test_ext_read_stream_bw(env);
    "background_stop":          test_ext_background_stop(env);
    "background_stop_quiet":    test_ext_background_stop_quiet(env);
    "reserve_full_queue":       test_ext_reserve_full_queue(env);
    "reserve_full_train":       test_ext_reserve_full_train(env);
    "apb_core_reset_read":      test_apb_core_reset_read(env);
    "apb_core_reset_write":     test_apb_core_reset_write(env);
    "timing_rewrite_live":      test_ext_timing_rewrite(env);
    "weight_lower_rows":        test_ext_weight_lower_rows(env);
    "shares_8422_rows_random":  test_ext_shares_rows_random(env);
    "shares_8422_rows_one_id":  test_ext_shares_rows_one_id(env);
    "shares_8422_mix_random":   test_ext_shares_mix_random(env);
    "shares_8422_rows_spread":  test_ext_shares_rows_spread(env);
    "shares_8422_mix_spread":   test_ext_shares_mix_spread(env);
    "shares_8422_col_spread":   test_ext_shares_col_spread(env);
    "shares_8422_mix_drawn":    test_ext_shares_mix_drawn(env);
`endif
    default: begin
      run_test_row(env, name, found);
      if (!found) run_test_train(env, name, found);
    end
  endcase
endtask
