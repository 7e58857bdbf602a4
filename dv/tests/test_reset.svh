// =============================================================================
// test_reset.svh : core and APB resets in mid-traffic
// =============================================================================

// Sample the core reset between clock edges
task automatic wait_rst_n(cou_env env, bit level);
  do @(negedge env.sys.clk); while (env.sys.rst_n !== level);
endtask

// Random traffic on ports 1 to 3 until stopped
task automatic background_traffic(cou_env env, test_traffic gen, test_flag stop);
  while (!stop.value) begin
    for (int p = 1; p < 4; p++) begin
      if (env.port[p].busy() < 8) env.port[p].submit(gen.next());
    end
    env.wait_cycles(1);
  end
endtask

// Core reset of the given length with a read and a write queued for its first cycle
task automatic reset_with_first_access(cou_env env, int cycles, bit [29:0] read_addr,
                                       bit [29:0] write_addr);
  cou_axi_txn first_read;
  cou_axi_txn first_write;
  longint     first_cycle;
  bit [31:0]  status;

  fork
    env.core_reset(cycles);
  join_none
  wait_rst_n(env, 1'b0);
  env.info($sformatf("core reset asserted for %0d cycles", cycles));
  first_read  = new_read(6'd1, read_addr, 0);
  first_write = new_write(6'd2, write_addr, 0);
  env.port[0].submit(first_read);
  env.port[0].submit(first_write);
  wait_rst_n(env, 1'b1);
  first_cycle = env.cycle;

  // Recovery is still running, so ready must read 0. The wait lets the APB side see the
  // end of the reset through its synchronizer.
  env.wait_cycles(60);
  reg_read(env, cou_ref_model::REG_STATUS, status);
  if (status[1] !== 1'b0) begin
    env.error($sformatf("STATUS.ready right after a core reset: expected 0, seen STATUS 0x%08h",
                        status));
  end

  env.port[0].wait_done(first_read);
  env.port[0].wait_done(first_write);
  expect_eq(env, "AR accepted in the first cycle after the core reset", first_cycle,
            first_read.accept_cycle);
  expect_eq(env, "AW accepted in the first cycle after the core reset", first_cycle,
            first_write.accept_cycle);
  wait_ready(env);
endtask

// =============================================================================
// core_reset_traffic
// =============================================================================
task automatic test_core_reset_traffic(cou_env env);
  bit [29:0]   saved[$];
  cou_axi_txn  t;
  test_traffic gen;
  test_flag    stop = new();
  int          cases[2] = '{2, 20};
  test_begin(env, 800000);

  // Settled data and a narrowed partition before the first reset
  for (int i = 0; i < 16; i++) begin
    saved.push_back(block_address(i % 2, i % 8, (i / 8) % 2, 80, i));
    t = new_write(6'(i % 4), saved[i], 0);
    env.port[i % 4].submit(t);
  end
  wait_all(env);
  reg_write(env, cou_ref_model::REG_PARTITION + 12'hC, cou_ref_model::partition_word(2'b01, 0, 15));

  foreach (cases[c]) begin
    gen = new(16);
    stop.value = 0;
    for (int p = 1; p < 4; p++) random_knobs(env, p, 20, 60);
    fork
      background_traffic(env, gen, stop);
    join_none
    for (int i = 0; i < 8; i++) env.port[0].submit(gen.next());
    env.wait_cycles(800 + $urandom_range(400));
    reset_with_first_access(env, cases[c], saved[c], block_address(1, 3, 1, 81, c));
    env.wait_cycles(1500);
    stop.value = 1;
    test_finish(env);

    // Settled data survives, and the partition is back to its default
    foreach (saved[i]) env.port[i % 4].submit(new_read(6'd3, saved[i], 0));
    foreach (gen.hot[i]) env.port[i % 4].submit(new_read(6'd4, gen.hot[i], 0));
    t = new_read(6'd5, block_address(1, 2, 0, 82, 7), 0);
    env.port[3].submit(t);
    test_finish(env);
    expect_eq(env, "RRESP of a port 3 read of pseudo-channel 1 after the reset restored its partition",
              0, (t.resp.size() > 0) ? t.resp[0] : 2'b11);
  end
  expect_at_least(env, "R beats checked by the scoreboard", 80, test_sb.beats_checked);
endtask

// =============================================================================
// apb_reset_traffic
// =============================================================================
task automatic test_apb_reset_traffic(cou_env env);
  test_traffic gen;
  test_flag    stop = new();
  bit [31:0]   data;
  bit          slverr;
  bit [31:0]   partition = cou_ref_model::partition_word(2'b11, 0, 13);
  bit [31:0]   phy_ctl;
  test_begin(env, 600000);

  reg_write(env, cou_ref_model::REG_PARTITION + 12'h8, partition);
  reg_write(env, cou_ref_model::REG_QOS_WEIGHT + 12'h4, 32'd5);

  // APB reset with a transfer in flight and traffic running
  gen = new(16);
  for (int p = 1; p < 4; p++) random_knobs(env, p, 20, 60);
  fork
    background_traffic(env, gen, stop);
  join_none
  for (int i = 0; i < 8; i++) env.port[0].submit(gen.next());
  env.wait_cycles(600);
  fork
    begin
      bit [31:0] unused;
      bit        unused_err;
      env.apb.read(cou_ref_model::REG_ID, unused, unused_err);
    end
  join_none
  env.wait_cycles(8);
  env.apb_reset(3);

  // First transfer after the reset
  reg_expect(env, cou_ref_model::REG_PARTITION + 12'h8, partition,
             "PARTITION2 read first after an APB reset");
  reg_expect(env, cou_ref_model::REG_QOS_WEIGHT + 12'h4, 32'd5, "QOS_WEIGHT1 after an APB reset");
  env.wait_cycles(1000);
  stop.value = 1;
  test_finish(env);
  foreach (gen.hot[i]) env.port[i % 4].submit(new_read(6'd4, gen.hot[i], 0));
  test_finish(env);

  // APB transfers during a core reset: PSLVERR, zero data and no effect
  fork
    env.core_reset(400);
  join_none
  wait_rst_n(env, 1'b0);
  env.wait_cycles(80);
  phy_ctl = {8'h00, 8'd5, 5'd0, 7'd3, 1'b0, 3'd0};
  env.apb.write(cou_ref_model::REG_PHY_CTL, phy_ctl, slverr);
  expect_eq(env, "PSLVERR of a PHY_CTL write during a core reset", 1, slverr);
  env.apb.write(cou_ref_model::REG_PARTITION, cou_ref_model::partition_word(2'b01, 4, 5), slverr);
  expect_eq(env, "PSLVERR of a PARTITION0 write during a core reset", 1, slverr);
  env.apb.read(cou_ref_model::REG_ID, data, slverr);
  expect_eq(env, "PSLVERR of an ID read during a core reset", 1, slverr);
  expect_eq(env, "PRDATA of an ID read during a core reset", 0, data);
  wait_rst_n(env, 1'b1);
  wait_ready(env);
  expect_eq(env, "PHY gate of lane 3 after a PHY_CTL write during core reset", 0, env.phy[0].gate[3]);
  reg_expect(env, cou_ref_model::REG_PARTITION, 32'h0000_F003, "PARTITION0 after core reset");
  reg_expect(env, cou_ref_model::REG_ID, 32'h434F_0100, "ID after core reset");
  test_finish(env);
endtask

// =============================================================================
// core_reset_after_b
// =============================================================================
// Writes answered with B while reads keep the write queue from draining may be
// lost by a core reset that follows at once; the scoreboard accepts old or new
// data for them. Writes answered with B before traffic stopped for the drain
// window must survive a core reset exactly.
task automatic test_core_reset_after_b(cou_env env);
  test_traffic load;
  test_flag    stop = new();
  bit [29:0]   addr[$];
  bit [29:0]   kept[$];
  test_begin(env, 200000);

  // Durable writes, then quiet
  for (int i = 0; i < 8; i++) begin
    kept.push_back(block_address(i % 2, i, 1, 83, 2 * i));
    env.port[1].submit(new_write(6'(i), kept[i], 0));
  end
  env.port[1].wait_idle();
  env.wait_cycles(int'(test_sb.drain_window));

  // Writes answered under read load, reset at once
  load = new(0);
  load.write_pct = 0;
  fork
    background_traffic(env, load, stop);
  join_none
  env.wait_cycles(400);
  for (int i = 0; i < 8; i++) begin
    cou_axi_txn w;
    addr.push_back(block_address(i % 2, i, 0, 84, 2 * i));
    w = new_write(6'(i), addr[i], 0);
    env.port[0].submit(w);
  end
  env.port[0].wait_idle();
  env.info($sformatf("last B of port 0 at cycle %0d, core reset follows", env.cycle));
  stop.value = 1;
  reset_with_first_access(env, 2, addr[0], block_address(1, 7, 1, 85, 0));
  test_finish(env);
  foreach (addr[i]) env.port[i % 4].submit(new_read(6'd3, addr[i], 0));
  foreach (kept[i]) env.port[(i + 1) % 4].submit(new_read(6'd4, kept[i], 0));
  test_finish(env);
  expect_at_least(env, "R beats checked by the scoreboard", 17, test_sb.beats_checked);
endtask
