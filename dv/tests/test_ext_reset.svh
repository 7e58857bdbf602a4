// =============================================================================
// test_ext_reset.svh : recovery after a core reset alone
// =============================================================================

// Core reset level, sampled between clock edges
task automatic ext_wait_rst_n(cou_env env, bit level);
  do @(negedge env.sys.clk); while (env.sys.rst_n !== level);
endtask

function automatic bit [511:0] ext_device_data(cou_env env, bit [29:0] a);
  return env.dram[cou_ref_model::addr_pc(a)].peek_data(cou_ref_model::addr_bank(a),
                                                      cou_ref_model::addr_row(a),
                                                      cou_ref_model::addr_col(a));
endfunction

function automatic bit ext_in_device(cou_env env, cou_axi_txn w);
  bit [29:0] a = w.addr;
  return env.dram[cou_ref_model::addr_pc(a)].peek_data(cou_ref_model::addr_bank(a),
                                                      cou_ref_model::addr_row(a),
                                                      cou_ref_model::addr_col(a)) == w.data[0];
endfunction

// =============================================================================
// reset_recovery
// =============================================================================
task automatic test_ext_reset_recovery(cou_env env);
  localparam int RESET_CYCLES = 4;
  ext_cmd_log log;
  cou_axi_txn settled[$];
  cou_axi_txn burst_writes[$];
  cou_axi_txn answered[$];
  bit         landed[$];
  bit [511:0] prior[$];
  int         abandoned = 0;
  longint     reset_cycle;
  longint     release_cycle;
  test_begin(env, 200000);
  log = new(env);
  log.record = 0;
  fork
    log.run();
  join_none

  // Writes that reach the device well before the reset
  for (int i = 0; i < 16; i++) begin
    cou_axi_txn w = new_write(6'(i % 4), block_address(i % 2, i % 8, (i / 8) % 2, 600, i), 0);
    settled.push_back(w);
    env.port[i % 4].submit(w);
  end
  wait_all(env);
  foreach (settled[i]) wait_device_block(env, settled[i].addr);

  // Burst of writes and reads on every port, then the reset as the first B arrive
  for (int p = 0; p < 4; p++) begin
    for (int i = 0; i < 8; i++) begin
      cou_axi_txn w = new_write(6'(i % 4), block_address((p + i) % 2, (2 * p + i) % 8, i % 2, 601,
                                                         8 * p + i), 0);
      burst_writes.push_back(w);
      env.port[p].submit(w);
      env.port[p].submit(new_read(6'(4 + i % 4), settled[(4 * p + i) % 16].addr, 0));
    end
  end
  begin
    longint start = env.cycle;
    int     answered_count;
    do begin
      env.wait_cycles(1);
      answered_count = 0;
      foreach (burst_writes[i]) if (burst_writes[i].done) answered_count++;
    end while (answered_count < 6 && env.cycle - start < 2000);
  end

  // Record what had B, and whether its data was already in the device
  foreach (burst_writes[i]) begin
    if (burst_writes[i].done && !burst_writes[i].abandoned) begin
      answered.push_back(burst_writes[i]);
      landed.push_back(ext_in_device(env, burst_writes[i]));
      prior.push_back(ext_device_data(env, burst_writes[i].addr));
    end
  end
  fork
    env.core_reset(RESET_CYCLES);
  join_none
  ext_wait_rst_n(env, 1'b0);
  reset_cycle = env.cycle;
  ext_wait_rst_n(env, 1'b1);
  release_cycle = env.cycle;
  foreach (burst_writes[i]) if (burst_writes[i].abandoned) abandoned++;
  begin
    int in_device = 0;
    foreach (landed[i]) in_device += landed[i];
    env.info($sformatf("core reset cycles %0d to %0d: %0d burst writes had B (%0d of them already in the device), %0d bursts abandoned",
                       reset_cycle, release_cycle - 1, answered.size(), in_device, abandoned));
  end
  if (abandoned == 0) env.error("reset under traffic: expected bursts in flight at the reset, seen none");

  // Quiet window and PREA first, from the command outputs
  wait_ready(env);
  expect_eq(env, "first cycle after the reset seen by the command log", release_cycle, log.release_cycle);
  if (log.early.size() != 0) begin
    env.error($sformatf("expected no command in cycles %0d to %0d after the reset, seen %0d, first %s",
                        release_cycle, release_cycle + EXT_QUIET_CYCLES - 1, log.early.size(),
                        ext_cmd_log::text(log.early[0])));
  end
  for (int pc = 0; pc < 2; pc++) begin
    ext_cmd c = log.first_after[pc];
    if (c == null) begin
      env.error($sformatf("pc %0d: expected PREA after the reset once STATUS.ready is set, seen no command",
                          pc));
      continue;
    end
    env.info($sformatf("pc %0d: first command after the reset is %s, %0d cycles after it ended", pc,
                       ext_cmd_log::text(c), c.cycle - release_cycle));
    if (c.kind != CMD_PREA) begin
      env.error($sformatf("pc %0d first command after the reset: expected PREA, seen %s", pc,
                          ext_cmd_log::text(c)));
    end
    if (c.cycle < release_cycle + EXT_QUIET_CYCLES) begin
      env.error($sformatf("pc %0d first command after the reset: expected at cycle %0d or later, seen cycle %0d",
                          pc, release_cycle + EXT_QUIET_CYCLES, c.cycle));
    end
  end

  // Data with B before the reset survives
  foreach (settled[i]) begin
    cou_axi_txn r;
    bit         ok;
    ext_read_once(env, (i + 1) % 4, 6'd8, settled[i].addr, 20000, r, ok);
    if (!ok || r.rdata[0] != settled[i].data[0]) begin
      env.error($sformatf("settled write 0x%08h read after the reset: expected %h, seen %h",
                          settled[i].addr, settled[i].data[0], ok ? r.rdata[0] : '0));
    end
  end
  // A write with B that had not reached the DRAM may be lost, word by word
  foreach (answered[i]) begin
    cou_axi_txn r;
    bit         ok;
    bit         word_ok = 1'b1;
    ext_read_once(env, (i + 2) % 4, 6'd8, answered[i].addr, 20000, r, ok);
    for (int w = 0; w < 8 && ok; w++) begin
      if (r.rdata[0][64*w+:64] != answered[i].data[0][64*w+:64]
          && (landed[i] || r.rdata[0][64*w+:64] != prior[i][64*w+:64])) word_ok = 1'b0;
    end
    if (!ok || !word_ok) begin
      env.error($sformatf("write 0x%08h answered before the reset (%s at the reset) read after it: expected %h%s, seen %h",
                          answered[i].addr, landed[i] ? "in the device" : "not yet in the device",
                          answered[i].data[0],
                          landed[i] ? "" : $sformatf(" or, word by word, the old %h", prior[i]),
                          ok ? r.rdata[0] : '0));
    end
  end
  test_finish(env);
  expect_at_least(env, "R beats checked by the scoreboard", 16 + answered.size(),
                  test_sb.beats_checked);
endtask
