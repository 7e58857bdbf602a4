// =============================================================================
// test_ext_rows.svh : crossed row writes under W backpressure
// =============================================================================

// Explicit read-back of a row that was written once
task automatic ext_check_row(cou_env env, int port, bit [29:0] base, cou_axi_txn written,
                             string label);
  cou_axi_txn r = new_read(6'd7, base, 63, 6, 2'b01, 1);
  bit         ok;
  int         bad = 0;
  env.port[port].submit(r);
  ext_wait_done(env, r, 20000, ok);
  if (!ok) begin
    env.error($sformatf("%s: read-back of row 0x%08h not done within 20000 cycles", label, base));
    return;
  end
  if (r.rdata.size() != 64) begin
    env.error($sformatf("%s: read-back of row 0x%08h: expected 64 beats, seen %0d", label, base,
                        r.rdata.size()));
    return;
  end
  for (int i = 0; i < 64; i++) begin
    if (r.rdata[i] != written.data[i] && bad < 4) begin
      env.error($sformatf("%s: row 0x%08h beat %0d: expected %h, seen %h", label, base, i,
                          written.data[i], r.rdata[i]));
    end
    if (r.rdata[i] != written.data[i]) bad++;
  end
  if (bad > 0) env.error($sformatf("%s: row 0x%08h has %0d wrong beats of 64", label, base, bad));
endtask

// =============================================================================
// crossed_wr_row
// =============================================================================
task automatic test_ext_crossed_wr_row(cou_env env);
  localparam int ROUNDS = 4;
  localparam int LIMIT  = 40000;
  cou_axi_txn writes[$];
  bit [29:0]  bases[$];
  int         owners[$];
  test_begin(env, ROUNDS * 60000 + 100000);

  for (int round = 0; round < ROUNDS; round++) begin
    int row = 200 + round;
    bit ok;

    // W backpressure: long random valid gaps and a late first beat
    for (int p = 0; p < 2; p++) begin
      env.port[p].w_gap_pct = 70 + $urandom_range(22);
      env.port[p].w_delay   = $urandom_range(60);
      env.port[p].b_ready_pct = 60 + $urandom_range(40);
    end
    env.info($sformatf("round %0d: W gap %0d%% and %0d%%, first W delay %0d and %0d cycles", round,
                       env.port[0].w_gap_pct, env.port[1].w_gap_pct, env.port[0].w_delay,
                       env.port[1].w_delay));

    // Port 0: PC0 then two to PC1. Port 1: PC1 then two to PC0.
    writes.delete();
    bases.delete();
    owners.delete();
    for (int p = 0; p < 2; p++) begin
      bit first_pc = (p == 0) ? 1'b0 : 1'b1;
      bases.push_back(block_address(first_pc, 2 * p, 0, row, 0));
      bases.push_back(block_address(!first_pc, 2 * p + 1, 0, row, 0));
      bases.push_back(block_address(!first_pc, 2 * p + 4, 0, row, 0));
      for (int k = 0; k < 3; k++) owners.push_back(p);
    end
    foreach (bases[i]) begin
      writes.push_back(new_write(6'(i % 3), bases[i], 63, 6, 2'b01, 1));
    end
    foreach (writes[i]) env.port[owners[i]].submit(writes[i]);

    foreach (writes[i]) begin
      ext_wait_done(env, writes[i], LIMIT, ok);
      if (!ok) begin
        env.error($sformatf("round %0d: %s not answered within %0d cycles (port %0d outstanding %0d)",
                            round, writes[i].sprint(), LIMIT, owners[i],
                            env.port[owners[i]].outstanding()));
        return;
      end
      expect_eq(env, $sformatf("round %0d BRESP of %s", round, writes[i].sprint()), 0,
                writes[i].bresp);
    end
    env.info($sformatf("round %0d: six WR_row answered, last B at cycle %0d", round,
                       writes[writes.size() - 1].done_cycle));

    // Read back from the other ports
    for (int p = 0; p < 2; p++) quiet_knobs(env, p);
    foreach (writes[i]) ext_check_row(env, 2 + (i % 2), bases[i], writes[i], $sformatf("round %0d", round));
  end

  test_finish(env);
  expect_eq(env, "write bursts checked by the scoreboard", ROUNDS * 6, test_sb.bursts_written);
  expect_eq(env, "R beats checked by the scoreboard", ROUNDS * 6 * 64, test_sb.beats_checked);
endtask
