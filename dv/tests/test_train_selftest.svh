// =============================================================================
// test_train_selftest.svh : checks of the PHY model and the pattern
// =============================================================================

// Read-pattern mode burst written afresh from the specification
function automatic bit [575:0] train_own_pattern(bit [12:0] seed);
  bit [575:0] burst;
  for (int l = 0; l < 9; l++) begin
    bit [15:0] s = {seed, 3'b001} ^ {4'(l), 12'h000};
    for (int w = 0; w < 8; w++) begin
      burst[72*w+8*l+:8] = s[7:0];
      for (int k = 0; k < 8; k++) s = {s[14:0], s[15] ^ s[13] ^ s[12] ^ s[10]};
    end
  end
  return burst;
endfunction

// A PHY_CTL register write of one PHY control update. A main tap goes to
// its shadow, so a COMMIT write follows it.
task automatic train_phy_ctl(cou_env env, bit pc, phyctl_sel_e sel, int index, int value);
  reg_write(env, cou_ref_model::REG_PHY_CTL, {8'h00, 8'(value), 5'd0, 7'(index), pc, 3'(sel)});
  if (sel inside {PHYCTL_RD_MAIN, PHYCTL_WR_MAIN}) begin
    reg_write(env, cou_ref_model::REG_PHY_CTL, {8'h00, 8'd0, 5'd0, 7'd0, pc, 3'(PHYCTL_COMMIT)});
  end
  env.wait_cycles(20);
endtask

// Errors the step expects from the model are taken back out of the count,
// and a missing one is an error
task automatic train_expect_model_errors(cou_env env, int errors_before, int expected, string what);
  int seen = env.errors() - errors_before;
  if (seen >= expected && expected > 0) begin
    tb_error_count = errors_before;
    env.info($sformatf("%s: %0d model error(s) raised as expected", what, seen));
  end else if (seen != expected) begin
    env.error($sformatf("%s: expected %0d model error(s), seen %0d", what, expected, seen));
  end
endtask

// =============================================================================
// train_phy_selftest
// =============================================================================
// Runs without training. The PHY is driven through the PHY_CTL register.
task automatic test_train_phy_selftest(cou_env env);
  cou_axi_txn   t;
  bit [29:0]    addr = block_address(0, 2, 0, 30, 5);
  cou_phy_model phy  = env.phy[0];
  int           errors_before;
  test_flag     stop = new();
  test_begin(env, 200000);

  // Read-pattern bursts of the device model against the specification
  for (int i = 0; i < 8; i++) begin
    bit [12:0] seed = (i == 0) ? 13'h0B5A : 13'($urandom);
    if (pattern_burst(seed) != train_own_pattern(seed)) begin
      env.error($sformatf("read-pattern burst of seed 0x%04h differs from the specification", seed));
    end
  end

  // A read main tap outside the eye inverts that bit of every word, which
  // SECDED corrects, and counts one client read error
  t = new_write(6'd1, addr, 0);
  env.port[0].submit(t);
  env.port[0].wait_done(t);
  env.wait_cycles(500);
  train_phy_ctl(env, 0, PHYCTL_RD_MAIN, 5, 50);
  t = new_read(6'd2, addr, 0);
  env.port[0].submit(t);
  env.port[0].wait_done(t);
  expect_eq(env, "client read errors with DQ 5 at tap 50", 1, phy.client_rd_errors);
  train_phy_ctl(env, 0, PHYCTL_RD_MAIN, 5, 32);
  t = new_read(6'd2, addr, 0);
  env.port[0].submit(t);
  env.port[0].wait_done(t);
  expect_eq(env, "client read errors with DQ 5 back at tap 32", 1, phy.client_rd_errors);

  // A probe-flagged access would use the probe taps, which clients never do
  train_phy_ctl(env, 0, PHYCTL_RD_PROBE, 7, 0);
  t = new_read(6'd2, addr, 0);
  env.port[0].submit(t);
  env.port[0].wait_done(t);
  expect_eq(env, "client read errors with a probe tap outside the eye", 1, phy.client_rd_errors);
  train_phy_ctl(env, 0, PHYCTL_RD_PROBE, 7, 32);

  // A main-tap step of three taps while tracking, which also leaves the tap
  // three taps off center
  phy.arm_tracking(env.cycle, 2.0);
  errors_before = env.errors();
  train_phy_ctl(env, 0, PHYCTL_RD_MAIN, 9, 35);
  train_expect_model_errors(env, errors_before, 2, "step of three taps, three taps off center");
  expect_eq(env, "step violations", 1, phy.step_violations);
  phy.disarm_tracking();
  train_phy_ctl(env, 0, PHYCTL_RD_MAIN, 9, 32);

  // A main-tap commit presented while a read stream runs on the pseudo-channel
  phy.arm_rules();
  stop.value = 0;
  fork
    while (!stop.value) begin
      for (int p = 0; p < 4; p++) begin
        if (env.port[p].busy() < 8) begin
          env.port[p].submit(new_read(6'(p), block_address(0, $urandom_range(7), 0, 31, $urandom_range(31)), 0));
        end
      end
      env.wait_cycles(1);
    end
  join_none
  env.wait_cycles(200);
  errors_before = env.errors();
  train_phy_ctl(env, 0, PHYCTL_WR_MAIN, 3, 33);
  stop.value = 1;
  wait_all(env);
  train_expect_model_errors(env, errors_before, 1, "main-tap commit with reads in flight");
  expect_at_least(env, "commits on a data window", 1, phy.commit_violations);
  phy.disarm_tracking();
  train_phy_ctl(env, 0, PHYCTL_WR_MAIN, 3, 32);

  // Drift: 0.5 read and 0.25 write taps per us for 10 us moves every center
  // by 5 and 2.5 taps, well inside the drift limits
  env.phy[1].set_drift(0.5, 0.25);
  env.wait_cycles(longint'(10.0 * TRAIN_CYCLES_PER_US));
  env.phy[1].set_drift(0.0, 0.0);
  for (int d = 0; d < 72; d++) begin
    real rd = env.phy[1].abs_real(env.phy[1].rd_center[d] - 32.0);
    real wr = env.phy[1].abs_real(env.phy[1].wr_center[d] - 32.0);
    if (rd < 4.95 || rd > 5.05 || wr < 2.45 || wr > 2.55) begin
      env.error($sformatf("pc 1 DQ %0d: centers moved by %.3f and %.3f taps in 10 us, expected 5 and 2.5", d, rd, wr));
      break;
    end
  end
  for (int d = 0; d < 72; d++) begin
    env.phy[1].set_read_center(d, 32);
    env.phy[1].set_write_center(d, 32);
  end
  test_finish(env);
endtask
