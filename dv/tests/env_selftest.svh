// =============================================================================
// env_selftest.svh : bring-up of the environment and device model
// =============================================================================

function automatic bit env_selftest_contains(string s, string sub);
  if (sub.len() > s.len()) return 0;
  for (int i = 0; i + sub.len() <= s.len(); i++) begin
    if (s.substr(i, i + sub.len() - 1) == sub) return 1;
  end
  return 0;
endfunction

function automatic int env_selftest_expect(cou_dram_model dram, string label, int expect_min,
                                           string expect_text);
  int hits = 0;
  foreach (dram.captured[i]) begin
    if (expect_text == "" || env_selftest_contains(dram.captured[i], expect_text)) hits++;
  end
  if (expect_min == 0 && dram.captured.size() != 0) begin
    $display("[selftest] %s: expected no violation, saw %0d, first: %s", label, dram.captured.size(),
             dram.captured[0]);
    dram.captured.delete();
    return 1;
  end
  if (expect_min > 0 && hits < expect_min) begin
    $display("[selftest] %s: expected a violation mentioning '%s', saw %0d messages%s", label,
             expect_text, dram.captured.size(),
             dram.captured.size() ? {", first: ", dram.captured[0]} : "");
    dram.captured.delete();
    return 1;
  end
  dram.captured.delete();
  return 0;
endfunction


// =============================================================================
// Device model checker, driven directly
// =============================================================================
// Runs a legal sequence on an offline device model, then one violation per
// case, each of which must be caught.
function automatic int env_selftest_model();
  cou_dram_model d = new(0, "dram_selftest");
  bit [575:0] rd;
  bit has;
  int fails = 0;
  longint t;
  d.capture_errors = 1;
  d.refresh_check = 0;
  d.mon.ref_order_check = 0;
  d.arm(0);

  // Legal: ACT, RD at tRCDRD, WR after tRTW, data at WL, RD after tWTR, PRE
  t = 100;
  d.command(t, CMD_ACT, 4'd2, 14'd7, 5'd0, 0, rd, has);
  d.command(t + 15, CMD_RD, 4'd2, 14'd7, 5'd3, 0, rd, has);
  if (!has || rd != '0) begin
    $display("[selftest] read of fresh memory: expected zeros with data, saw has=%0b", has);
    fails++;
  end
  d.command(t + 23, CMD_WR, 4'd2, 14'd7, 5'd3, 0, rd, has);
  d.write_data(t + 33, secded_encode_burst({16{32'hDEADBEEF}}), 8'h00);
  d.command(t + 43, CMD_RD, 4'd2, 14'd7, 5'd3, 0, rd, has);
  if (burst_data(rd) != {16{32'hDEADBEEF}}) begin
    $display("[selftest] read after write: data mismatch");
    fails++;
  end
  d.command(t + 61, CMD_PRE, 4'd2, 14'd0, 5'd0, 0, rd, has);
  fails += env_selftest_expect(d, "legal sequence", 0, "");

  // Masked write keeps the old word
  t = 400;
  d.command(t, CMD_ACT, 4'd2, 14'd7, 5'd0, 0, rd, has);
  d.command(t + 11, CMD_WR, 4'd2, 14'd7, 5'd3, 0, rd, has);
  d.write_data(t + 21, '1, 8'hFE);
  if (d.peek(4'd2, 14'd7, 5'd3)[143:72] != secded_encode_burst({16{32'hDEADBEEF}})[143:72] ||
      d.peek(4'd2, 14'd7, 5'd3)[71:0] != '1) begin
    $display("[selftest] masked write: expected word 0 written and word 1 kept");
    fails++;
  end
  d.command(t + 50, CMD_PRE, 4'd2, 14'd0, 5'd0, 0, rd, has);
  fails += env_selftest_expect(d, "masked write", 0, "");

  // tRCDRD
  t = 1000;
  d.command(t, CMD_ACT, 4'd5, 14'd1, 5'd0, 0, rd, has);
  d.command(t + 14, CMD_RD, 4'd5, 14'd1, 5'd0, 0, rd, has);
  fails += env_selftest_expect(d, "tRCDRD", 1, "tRCDRD");

  // tRAS, then tRP
  d.command(t + 32, CMD_PRE, 4'd5, 14'd0, 5'd0, 0, rd, has);
  fails += env_selftest_expect(d, "tRAS", 1, "tRAS");
  d.command(t + 46, CMD_ACT, 4'd5, 14'd1, 5'd0, 0, rd, has);
  fails += env_selftest_expect(d, "tRP", 1, "tRP");
  d.command(t + 200, CMD_PRE, 4'd5, 14'd0, 5'd0, 0, rd, has);
  void'(env_selftest_expect(d, "cleanup", 0, ""));

  // tRRDS, tRRDL, tFAW
  t = 2000;
  d.command(t, CMD_ACT, 4'd0, 14'd1, 5'd0, 0, rd, has);
  d.command(t + 2, CMD_ACT, 4'd4, 14'd1, 5'd0, 0, rd, has);
  fails += env_selftest_expect(d, "tRRDS", 1, "tRRDS");
  d.command(t + 6, CMD_ACT, 4'd1, 14'd1, 5'd0, 0, rd, has);
  fails += env_selftest_expect(d, "tRRDL", 0, "");
  d.command(t + 9, CMD_ACT, 4'd2, 14'd1, 5'd0, 0, rd, has);
  fails += env_selftest_expect(d, "tRRDL", 1, "tRRDL");
  d.command(t + 13, CMD_ACT, 4'd8, 14'd1, 5'd0, 0, rd, has);
  fails += env_selftest_expect(d, "tFAW", 1, "tFAW");
  d.command(t + 100, CMD_PREA, 4'd0, 14'd0, 5'd0, 0, rd, has);
  fails += env_selftest_expect(d, "PREA", 0, "");

  // PREA inside write recovery
  t = 3000;
  d.command(t, CMD_ACT, 4'd3, 14'd9, 5'd0, 0, rd, has);
  d.command(t + 11, CMD_WR, 4'd3, 14'd9, 5'd1, 0, rd, has);
  d.write_data(t + 21, '0, 8'h00);
  d.command(t + 33, CMD_PREA, 4'd0, 14'd0, 5'd0, 0, rd, has);
  fails += env_selftest_expect(d, "PREA after WR", 1, "tWR");

  // Auto-precharge: ACT too early after RDA
  t = 4000;
  d.command(t, CMD_ACT, 4'd6, 14'd2, 5'd0, 0, rd, has);
  d.command(t + 15, CMD_RDA, 4'd6, 14'd2, 5'd0, 0, rd, has);
  d.command(t + 33 + 14, CMD_ACT, 4'd6, 14'd3, 5'd0, 0, rd, has);
  fails += env_selftest_expect(d, "RDA then ACT", 1, "tRP");
  d.command(t + 33 + 15 + 48, CMD_RD, 4'd6, 14'd3, 5'd0, 0, rd, has);
  fails += env_selftest_expect(d, "RD after re-ACT", 0, "");
  d.command(t + 200, CMD_PRE, 4'd6, 14'd0, 5'd0, 0, rd, has);

  // Column to a closed bank, wrong row, data bus and tCCDS
  t = 5000;
  d.command(t, CMD_RD, 4'd7, 14'd0, 5'd0, 0, rd, has);
  fails += env_selftest_expect(d, "RD closed bank", 1, "closed");
  d.command(t + 10, CMD_ACT, 4'd7, 14'd4, 5'd0, 0, rd, has);
  d.command(t + 30, CMD_RD, 4'd7, 14'd5, 5'd0, 0, rd, has);
  fails += env_selftest_expect(d, "RD wrong row", 1, "open row");
  d.command(t + 31, CMD_RD, 4'd7, 14'd4, 5'd1, 0, rd, has);
  fails += env_selftest_expect(d, "RD data bus", 1, "data bus");
  d.command(t + 40, CMD_WR, 4'd7, 14'd4, 5'd1, 0, rd, has);
  fails += env_selftest_expect(d, "tRTW", 0, "");
  d.write_data(t + 51, '0, 8'h00);
  fails += env_selftest_expect(d, "write data late", 1, "matches no WR");
  d.tick((t + 52) / 2, 0);
  fails += env_selftest_expect(d, "write data missing", 1, "no write data");
  d.command(t + 200, CMD_PRE, 4'd7, 14'd0, 5'd0, 0, rd, has);

  // REFPB to an open bank, tRFCpb and tRREFD
  t = 6000;
  d.command(t, CMD_REFPB, 4'd9, 14'd0, 5'd0, 0, rd, has);
  d.command(t + 5, CMD_REFPB, 4'd10, 14'd0, 5'd0, 0, rd, has);
  fails += env_selftest_expect(d, "tRREFD", 1, "tRREFD");
  d.command(t + 100, CMD_ACT, 4'd9, 14'd0, 5'd0, 0, rd, has);
  fails += env_selftest_expect(d, "tRFCpb", 1, "tRFCpb");
  d.command(t + 400, CMD_REFPB, 4'd9, 14'd0, 5'd0, 0, rd, has);
  fails += env_selftest_expect(d, "REFPB open bank", 1, "open");
  d.command(t + 800, CMD_PRE, 4'd9, 14'd0, 5'd0, 0, rd, has);

  // Read-pattern mode: seed 0x1234, lane 0 beat 0 and lane 1 beat 1
  t = 8000;
  d.command(t, CMD_MRS, 4'd15, {13'h1234, 1'b1}, 5'd0, 0, rd, has);
  d.command(t + 20, CMD_ACT, 4'd0, 14'd1, 5'd0, 0, rd, has);
  d.command(t + 40, CMD_RD, 4'd0, 14'd1, 5'd0, 0, rd, has);
  begin
    bit [15:0] s0 = {13'h1234, 3'b001};
    bit [15:0] s1 = {13'h1234, 3'b001} ^ 16'h1000;
    repeat (8) s1 = {s1[14:0], s1[15] ^ s1[13] ^ s1[12] ^ s1[10]};
    if (rd[7:0] != s0[7:0] || rd[72+15:72+8] != s1[7:0]) begin
      $display("[selftest] read pattern: expected %02h %02h, saw %02h %02h", s0[7:0], s1[7:0],
               rd[7:0], rd[72+15:72+8]);
      fails++;
    end
  end
  fails += env_selftest_expect(d, "read pattern", 0, "");
  d.command(t + 80, CMD_PRE, 4'd0, 14'd0, 5'd0, 0, rd, has);
  d.command(t + 100, CMD_MRS, 4'd15, 14'd0, 5'd0, 0, rd, has);

  // Refresh deadline
  d.refresh_check = 1;
  d.tick(70000, 0);
  fails += env_selftest_expect(d, "refresh deadline", 16, "REFPB");

  // SECDED: codeword of a single set data bit is its column plus the bit
  if (secded_check(64'h1) != 8'h07 || secded_check(64'h1 << 56) != 8'h1F ||
      secded_syndrome({secded_check(64'h55), 64'h55 ^ 64'h8}) != secded_column(3)) begin
    $display("[selftest] SECDED columns: saw %02h %02h", secded_check(64'h1), secded_check(64'h1 << 56));
    fails++;
  end
  return fails;
endfunction

// =============================================================================
// One write and read-back on port 0, and a register read
// =============================================================================
task automatic env_selftest(cou_env env);
  cou_axi_txn wr = new();
  cou_axi_txn rd = new();
  bit [31:0] id_value;
  bit slverr;
  bit [511:0] data;
  bit [29:0] addr = 30'h0004_2040;

  env.set_watchdog(20000);

  // Model checker
  begin
    int fails = env_selftest_model();
    if (fails != 0) env.error($sformatf("device model self-check: %0d cases failed", fails));
    else env.info("device model self-check passed");
  end

  // Register read
  env.apb.read(12'h000, id_value, slverr);
  if (id_value != 32'h434F_0100 || slverr) begin
    env.error($sformatf("ID register: expected 0x434F0100 PSLVERR 0, saw 0x%08h PSLVERR %0b", id_value, slverr));
  end

  // Write and read back one 64-byte block
  for (int i = 0; i < 16; i++) data[32*i+:32] = $urandom;
  wr.write = 1;
  wr.id = 6'd5;
  wr.addr = addr;
  wr.len = 0;
  wr.data.push_back(data);
  env.port[0].submit(wr);
  env.port[0].wait_done(wr);
  if (wr.abandoned || wr.bresp != RESP_OKAY) begin
    env.error($sformatf("write: expected BRESP OKAY, saw %0d (abandoned %0b)", wr.bresp, wr.abandoned));
  end

  rd.write = 0;
  rd.id = 6'd9;
  rd.addr = addr;
  rd.len = 0;
  env.port[0].submit(rd);
  env.port[0].wait_done(rd);
  if (rd.rdata.size() != 1 || rd.resp[0] != RESP_OKAY || rd.rdata[0] != data) begin
    env.error($sformatf("read: expected one OKAY beat of %0h, saw %0d beats, first %0h", data,
                        rd.rdata.size(), rd.rdata.size() ? rd.rdata[0] : '0));
  end

  // The block sits in the device at its mapped place with correct check bytes
  begin
    bit [575:0] burst = env.dram[addr_pc(addr)].peek(addr_bank(addr), addr_row(addr), addr_col(addr));
    if (burst != secded_encode_burst(data)) begin
      env.error($sformatf("device pc %0d bank %0d row %0d col %0d: expected %0h, saw %0h", addr_pc(addr),
                          addr_bank(addr), addr_row(addr), addr_col(addr), secded_encode_burst(data), burst));
    end
  end
  env.wait_cycles(100);
endtask
