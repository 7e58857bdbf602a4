// =============================================================================
// test_basic.svh : directed data-path tests
// =============================================================================

// =============================================================================
// smoke
// =============================================================================
task automatic test_smoke(cou_env env);
  test_begin(env, 40000);
  for (int p = 0; p < 4; p++) begin
    bit [29:0]  addr = block_address(p % 2, p, p / 2, 5 + p, 3 * p);
    cou_axi_txn w    = new_write(6'(p), addr, 0);
    cou_axi_txn r    = new_read(6'(p), addr, 0);
    env.port[p].submit(w);
    env.port[p].wait_done(w);
    expect_eq(env, $sformatf("port %0d BRESP", p), 0, w.bresp);
    env.port[p].submit(r);
    env.port[p].wait_done(r);
    if (r.rdata.size() != 1 || r.rdata[0] != w.data[0]) begin
      env.error($sformatf("port %0d read-back of 0x%08h: expected %h, seen %h", p, addr, w.data[0],
                          r.rdata.size() > 0 ? r.rdata[0] : '0));
    end
  end
  test_finish(env);
  expect_eq(env, "R beats checked by the scoreboard", 4, test_sb.beats_checked);
  expect_eq(env, "write bursts checked by the scoreboard", 4, test_sb.bursts_written);
endtask

// =============================================================================
// read_latency_idle
// =============================================================================
// Each read goes to a bank of its own that no request has opened, so every
// read pays its activate, and the next read starts only after a quiet gap.
// The first one waits for the refresh sweep after reset to end.
task automatic test_read_latency_idle(cou_env env);
  // Interface specification, Read data: lone 64-byte read to a closed bank
  localparam longint LONE_READ = 43;
  localparam int READS = 20;
  localparam int GAP = 200;
  longint shortest = -1;
  longint longest = 0;
  test_begin(env, 100000);
  wait_ready(env);

  for (int i = 0; i < READS; i++) begin
    bit [29:0]  addr = block_address(i % 2, (i / 2) % 8, i / 16, 100 + i, i);
    cou_axi_txn r = new_read(6'(i % 8), addr, 0);
    longint     latency;
    env.wait_cycles(GAP);
    env.port[i % 4].submit(r);
    env.port[i % 4].wait_done(r);
    latency = r.done_cycle - r.accept_cycle;
    if (shortest < 0 || latency < shortest) shortest = latency;
    if (latency > longest) longest = latency;
  end
  test_finish(env);

  env.info($sformatf("lone 64-byte reads to closed banks: AR handshake to R beat %0d to %0d cycles",
                     shortest, longest));
  expect_eq(env, "shortest lone read, AR handshake to R beat", LONE_READ, shortest);
  expect_eq(env, "R beats checked by the scoreboard", READS, test_sb.beats_checked);
endtask

// =============================================================================
// narrow_wrap_fixed
// =============================================================================
task automatic narrow_case(cou_env env, int port, bit [29:0] addr, int len, int size,
                           bit [1:0] burst, ref int count);
  cou_axi_txn w = new_write(6'(count % 8), addr, len, size, burst, 0, 25);
  cou_axi_txn r = new_read(6'(count % 8), addr, len, size, burst);
  cou_axi_txn f = new_read(6'(count % 8), addr & ~30'h3F, 0);
  env.port[port].submit(w);
  env.port[port].wait_done(w);
  env.port[port].submit(r);
  env.port[port].submit(f);
  env.port[port].wait_done(r);
  env.port[port].wait_done(f);
  expect_eq(env, $sformatf("beats of read 0x%08h len %0d size %0d burst %0d", addr, len, size,
                           burst), len + 1, r.rdata.size());
  count++;
endtask

task automatic test_narrow_wrap_fixed(cou_env env);
  int count = 0;
  int lens[4] = '{1, 3, 7, 15};
  test_begin(env, 400000);

  // INCR of every size from an unaligned start
  for (int size = 0; size <= 6; size++) begin
    bit [29:0] base = block_address(size % 2, size, 0, 20, 4 + size);
    narrow_case(env, size % 4, base + 30'd13, 5, size, 2'b01, count);
    narrow_case(env, size % 4, base + 30'((1 << size) * 3), 9, size, 2'b01, count);
  end

  // WRAP 2, 4, 8, 16 with every start inside the wrap
  for (int size = 0; size <= 6; size++) begin
    foreach (lens[i]) begin
      int        wrap  = (1 << size) * (lens[i] + 1);
      bit [29:0] base  = block_address(i % 2, (size + i) % 8, 0, 21, 8 + 2 * i);
      int        start = $urandom_range(lens[i]);
      narrow_case(env, (size + i) % 4, base + 30'(start << size), lens[i], size, 2'b10, count);
      if (wrap > 64) begin
        narrow_case(env, (size + i + 1) % 4, base + 30'(wrap - (1 << size)), lens[i], size, 2'b10,
                    count);
      end
    end
  end

  // FIXED of every size, up to 16 beats
  for (int size = 0; size <= 6; size++) begin
    bit [29:0] base = block_address(1, 7 - size, 1, 22, 2 * size);
    narrow_case(env, 3 - size % 4, base + 30'($urandom_range(63) & ~((1 << size) - 1)), 15, size,
                2'b00, count);
    narrow_case(env, size % 4, base + 30'($urandom_range(63)), $urandom_range(7), size, 2'b00,
                count);
  end

  test_finish(env);
  env.info($sformatf("%0d directed narrow, WRAP and FIXED cases", count));
  expect_at_least(env, "R beats checked by the scoreboard", count * 2, test_sb.beats_checked);
endtask

// =============================================================================
// row_hint
// =============================================================================
task automatic test_row_hint(cou_env env);
  cou_axi_txn w;
  cou_axi_txn r;
  cou_axi_txn partial;
  bit [29:0]  row_a = block_address(0, 2, 0, 40, 0);
  bit [29:0]  row_b = block_address(1, 5, 0, 41, 0);
  test_begin(env, 200000);

  // Full 4 KB write and read on each pseudo-channel
  w = new_write(6'd1, row_a, 63, 6, 2'b01, 1);
  env.port[0].submit(w);
  env.port[0].wait_done(w);
  r = new_read(6'd1, row_a, 63, 6, 2'b01, 1);
  env.port[1].submit(r);
  env.port[1].wait_done(r);
  w = new_write(6'd2, row_b, 63, 6, 2'b01, 1);
  env.port[2].submit(w);
  env.port[2].wait_done(w);
  r = new_read(6'd2, row_b, 63, 6, 2'b01, 1);
  env.port[3].submit(r);
  env.port[3].wait_done(r);

  // Row-hinted write with partly strobed and fully unstrobed words
  partial = new_write(6'd3, row_a, 63, 6, 2'b01, 1);
  for (int i = 0; i < 64; i++) begin
    case (i % 4)
      0: partial.strb[i] = 64'hFFFF_FFFF_FFFF_FFFF;
      1: partial.strb[i] = 64'h0000_0000_0000_000F;
      2: partial.strb[i] = 64'hFF00_00FF_0F0F_00F0;
      default: partial.strb[i] = 64'h0000_FFFF_0000_0000;
    endcase
  end
  env.port[0].submit(partial);
  env.port[0].wait_done(partial);
  r = new_read(6'd3, row_a, 63, 6, 2'b01, 1);
  env.port[1].submit(r);
  r = new_read(6'd4, row_a, 63, 6, 2'b01, 0);
  env.port[2].submit(r);
  test_finish(env);

  for (int i = 0; i < 64; i++) begin
    check_device_block(env, row_a + 30'(64 * i), "row write with partial strobes");
    check_device_block(env, row_b + 30'(64 * i), "full row write");
  end
  expect_eq(env, "R beats checked by the scoreboard", 4 * 64, test_sb.beats_checked);
endtask

// =============================================================================
// write_then_read
// =============================================================================
task automatic write_then_read_once(cou_env env, bit [29:0] addr, ref longint worst,
                                    input string label);
  cou_axi_txn w = new_write(6'd9, addr, 0);
  cou_axi_txn r = new_read(6'd9, addr, 0);
  longint     latency;
  env.port[0].submit(w);
  env.port[0].wait_done(w);
  env.port[0].submit(r);
  env.port[0].wait_done(r);
  latency = r.done_cycle - r.accept_cycle;
  if (latency > worst) worst = latency;
  if (r.rdata.size() == 1 && r.rdata[0] != w.data[0]) begin
    env.error($sformatf("%s: read after B of 0x%08h: expected %h, seen %h", label, addr, w.data[0],
                        r.rdata[0]));
  end
endtask

task automatic test_write_then_read(cou_env env);
  // The specification's bound on a 64-byte read, in cycles
  localparam int READ_BOUND = 600;
  longint        alone = 0;
  longint        loaded = 0;
  test_flag      stop = new();
  test_traffic   load;
  test_begin(env, 400000);

  for (int i = 0; i < 8; i++) begin
    write_then_read_once(env, block_address(i % 2, i, i % 2, 60, i), alone, "alone");
  end

  // Read load from the other ports on both pseudo-channels
  load = new(0);
  load.write_pct = 0;
  fork
    begin
      while (!stop.value) begin
        for (int p = 1; p < 4; p++) begin
          if (env.port[p].busy() < 12) env.port[p].submit(load.next());
        end
        env.wait_cycles(1);
      end
    end
  join_none
  env.wait_cycles(200);
  for (int i = 0; i < 16; i++) begin
    write_then_read_once(env, block_address(i % 2, (i + 3) % 8, 0, 61, i), loaded, "loaded");
  end
  stop.value = 1;
  test_finish(env);

  env.info($sformatf("write then read: worst read latency %0d cycles alone, %0d under read load",
                     alone, loaded));
  if (alone > READ_BOUND || loaded > READ_BOUND) begin
    env.error($sformatf("read after write latency: expected at most %0d cycles, seen %0d alone and %0d under load",
                        READ_BOUND, alone, loaded));
  end
  expect_at_least(env, "R beats checked by the scoreboard", 24, test_sb.beats_checked);
endtask

// =============================================================================
// partial_write_ecc_off
// =============================================================================
task automatic test_partial_write_ecc_off(cou_env env);
  bit [63:0] masks[4] = '{64'h0F, 64'hF0, 64'h0F00_0000_0000_0000, 64'h0000_00F0_0000_000F};
  test_begin(env, 200000);
  reg_write(env, cou_ref_model::REG_CTRL, 32'h2);

  for (int i = 0; i < 16; i++) begin
    bit [29:0]  addr = block_address(i % 2, i % 8, i / 8, 70, i);
    cou_axi_txn full = new_write(6'd0, addr, 0);
    cou_axi_txn part = new_write(6'd0, addr, 0);
    cou_axi_txn r    = new_read(6'd0, addr, 0);
    bit [511:0] expected = full.data[0];
    part.strb[0] = masks[i % 4] << (64 * 0);
    if (i >= 4) part.strb[0] = (masks[i % 4] << (8 * (i % 8))) | masks[i % 4];
    for (int k = 0; k < 64; k++) begin
      if (part.strb[0][k]) expected[8*k +: 8] = part.data[0][8*k +: 8];
    end
    env.port[i % 4].submit(full);
    env.port[i % 4].wait_done(full);
    env.port[i % 4].submit(part);
    env.port[i % 4].wait_done(part);
    env.port[i % 4].submit(r);
    env.port[i % 4].wait_done(r);
    if (r.rdata.size() == 1 && r.rdata[0] != expected) begin
      env.error($sformatf("partial write 0x%08h strobes 0x%016h with ECC off: expected %h, seen %h",
                          addr, part.strb[0], expected, r.rdata[0]));
    end
    check_device_block(env, addr, "partial write with ECC off");
  end

  reg_write(env, cou_ref_model::REG_CTRL, 32'h3);
  test_finish(env);
  expect_eq(env, "R beats checked by the scoreboard", 16, test_sb.beats_checked);
endtask
