// =============================================================================
// cou_tests.svh : top-level test dispatch
// =============================================================================

`include "cou_ref_model.sv"
`include "cou_scoreboard.sv"
`include "env_selftest.svh"
`include "test_lib.svh"
`include "test_basic.svh"
`include "test_random.svh"
`include "test_firewall.svh"
`include "test_reset.svh"
`include "test_regs.svh"
`include "test_ecc.svh"
`include "test_withheld.svh"
`include "cou_tests_ext.svh"

task automatic run_test(cou_env env, string name);
  bit found;
  case (name)
`ifndef COU_SKIP_CORE
    "env_selftest":          env_selftest(env);
    "smoke":                 test_smoke(env);
    "column_random":         test_column_random(env);
    "narrow_wrap_fixed":     test_narrow_wrap_fixed(env);
    "row_hint":              test_row_hint(env);
    "firewall":              test_firewall(env);
    "backpressure":          test_backpressure(env);
    "core_reset_traffic":    test_core_reset_traffic(env);
    "core_reset_after_b":    test_core_reset_after_b(env);
    "apb_reset_traffic":     test_apb_reset_traffic(env);
    "regs_reset_values":     test_regs_reset_values(env);
    "write_then_read":       test_write_then_read(env);
    "read_latency_idle":     test_read_latency_idle(env);
    "partial_write_ecc_off": test_partial_write_ecc_off(env);
    "ecc_inject":            test_ecc_inject(env);
    "poison":                test_poison(env);
    "withheld_w":            test_withheld_w(env);
`endif
    default: begin
      run_test_ext(env, name, found);
      if (!found) env.error($sformatf("unknown test '%s'", name));
    end
  endcase
endtask
