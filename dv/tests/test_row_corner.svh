// =============================================================================
// test_row_corner.svh : odd column spacing and a full row queue
// =============================================================================

// =============================================================================
// Commands per kind and phase
// =============================================================================
class row_phase_log;
  longint count[2][16];
  bit     stop;

  function longint of(bit phase, cmd_e kind);
    return count[phase][int'(kind)];
  endfunction

  // Sampled at the falling edge, like the PHY command monitor
  task run(cou_env env, bit pc);
    stop = 0;
    while (!stop) begin
      @(negedge env.sys.clk);
      if (env.sys.rst_n !== 1'b1) continue;
      for (int p = 0; p < 2; p++) begin
        if (env.phy[pc].vif.cmd_valid[p] === 1'b1) begin
          count[p][int'(env.phy[pc].vif.cmd_kind[p])]++;
        end
      end
    end
  endtask
endclass

// =============================================================================
// row_odd_ccds
// =============================================================================
// T_CCDS is programmed to 3 tCK before any traffic, so a column command that
// follows another by tCCDS lands in the other phase. A RD_row and a WR_row
// run alone on each pseudo-channel. Their 64 columns must go out exactly
// tCCDS apart, as the intervals allow, so the sequence spans 63 x tCCDS and
// B31 (RDA or WRA) is in the phase opposite A0. Then 8-beat column reads and
// writes, whose blocks alternate between the two bank groups of a VBA, put
// column-path RD and WR into phase 1. The device model checks every interval
// and the write-data phase, and the scoreboard every R beat.
task automatic test_row_odd_ccds(cou_env env);
  localparam int ODD_CCDS = 3;
  localparam int ROW_BASE = 2400;
  localparam int BURSTS   = 48;
  row_phase_log logs[2];
  cou_axi_txn   bursts[$];
  longint       row_rd[2];
  longint       row_wr[2];
  bit           ok;
  test_begin(env, 400000);
  wait_ready(env);
  env.program_timing("T_CCDS", ODD_CCDS);
  for (int pc = 0; pc < 2; pc++) begin
    automatic int p = pc;
    logs[pc] = new();
    fork
      logs[p].run(env, 1'(p));
    join_none
    for (int vba = 0; vba < 8; vba++) ext_preload_row(env, 1'(pc), vba, ROW_BASE);
  end

  // One RD_row and one WR_row alone on each pseudo-channel
  for (int pc = 0; pc < 2; pc++) begin
    for (int write = 0; write < 2; write++) begin
      bit [29:0]  base = block_address(1'(pc), 2 + 3 * write, 0, ROW_BASE, 0);
      string      what = $sformatf("%s_row on PC%0d at tCCDS %0d", write ? "WR" : "RD", pc, ODD_CCDS);
      cou_axi_txn t    = write ? row_write(6'(write), base) : row_read(6'(write), base);
      cou_row_seq s;
      row_delta   d;
      longint     acts;
      row_alone(env, 2 * pc + write, t, d, acts);
      row_expect_one_seq(env, what, d, 1'(pc), 1'(write), acts, base);
      if (write) row_check_device(env, base, what);
      s = row_find_seq(env, base, 1'(write));
      if (s == null) continue;
      expect_eq(env, $sformatf("%s: largest column spacing in tCK", what), ODD_CCDS, s.max_spacing);
      expect_eq(env, $sformatf("%s: first to last column in tCK", what), 63 * ODD_CCDS,
                s.last_col - s.first_col);
      expect_eq(env, $sformatf("%s: phase of B31 against A0", what), !s.first_col[0], s.last_col[0]);
    end
    row_rd[pc] = logs[pc].of(1, CMD_RD);
    row_wr[pc] = logs[pc].of(1, CMD_WR);
  end

  // Column bursts over both bank groups of every VBA
  for (int i = 0; i < BURSTS; i++) begin
    bit [29:0]  addr = block_address(1'(i % 2), (i / 2) % 8, 0, ROW_BASE, 4 * ((i / 16) % 4));
    cou_axi_txn t    = (i % 3 == 2) ? new_write(6'(i % 8), addr, 7) : new_read(6'(i % 8), addr, 7);
    bursts.push_back(t);
    env.port[i % 4].submit(t);
  end
  foreach (bursts[i]) begin
    ext_wait_done(env, bursts[i], 20000, ok);
    if (!ok) begin
      env.error($sformatf("%s not done within 20000 cycles at tCCDS %0d", bursts[i].sprint(), ODD_CCDS));
      break;
    end
  end
  test_finish(env);
  for (int pc = 0; pc < 2; pc++) logs[pc].stop = 1;

  for (int pc = 0; pc < 2; pc++) begin
    row_phase_log l = logs[pc];
    $display("ROW_ODD_CCDS PC%0d phase 0/1: RD %0d/%0d RDA %0d/%0d WR %0d/%0d WRA %0d/%0d ACT %0d/%0d, column-path RD %0d and WR %0d in phase 1",
             pc, l.of(0, CMD_RD), l.of(1, CMD_RD), l.of(0, CMD_RDA), l.of(1, CMD_RDA), l.of(0, CMD_WR),
             l.of(1, CMD_WR), l.of(0, CMD_WRA), l.of(1, CMD_WRA), l.of(0, CMD_ACT), l.of(1, CMD_ACT),
             l.of(1, CMD_RD) - row_rd[pc], l.of(1, CMD_WR) - row_wr[pc]);
    expect_at_least(env, $sformatf("PC%0d RDA in phase 1", pc), 1, l.of(1, CMD_RDA));
    expect_at_least(env, $sformatf("PC%0d WRA in phase 1", pc), 1, l.of(1, CMD_WRA));
    expect_at_least(env, $sformatf("PC%0d column-path RD in phase 1", pc), 1, l.of(1, CMD_RD) - row_rd[pc]);
    expect_at_least(env, $sformatf("PC%0d column-path WR in phase 1", pc), 1, l.of(1, CMD_WR) - row_wr[pc]);
  end
endtask

// =============================================================================
// row_queue_full
// =============================================================================
// Each port sends one WR_row to its own VBA of PC0 (port p to VBA p) and,
// once the last W beat of every write has been accepted, one RD_row of the
// same 4 KB block. A row sequence lasts about 80 cycles, so the reads arrive
// while the writes still wait. Requests to one VBA run in admission order,
// so every VBA must show its two sequences in the order in which the two
// were admitted, and the read must return the preloaded data when it was
// admitted first and the written data otherwise. The admission output of
// PC0 and the recognised sequences give the number of row requests held at
// once, which must reach all four entries of each direction.
class row_adm_entry;
  longint cycle;
  int     src;
  int     vba;
  bit     write;
endclass

class row_adm_log;
  row_adm_entry entries[$];
  bit           stop;
endclass

task automatic row_adm_watch(cou_env env, row_adm_log log);
  while (!log.stop) begin
    @(negedge env.sys.clk);
    if (tb_top.dut.i_rst_n === 1'b1 && tb_top.dut.adm_valid[0] === 1'b1
        && tb_top.dut.adm[0].req.row === 1'b1) begin
      row_adm_entry e = new();
      e.cycle = env.cycle;
      e.src   = int'(tb_top.dut.adm[0].src);
      e.vba   = int'(cou_pkg::bank_vba(tb_top.dut.adm[0].req.bank));
      e.write = tb_top.dut.adm[0].req.write;
      log.entries.push_back(e);
    end
  end
endtask

task automatic test_row_queue_full(cou_env env);
  localparam int ROW_BASE   = 2600;
  localparam int READ_STEP  = 6;
  row_adm_log   alog = new();
  cou_axi_txn   reads[4];
  cou_axi_txn   writes[4];
  bit [511:0]   old[4][64];
  longint       end_cycle[2][8];
  longint       adm_cycle[2][8];
  int           peak[2];
  longint       peak_cycle;
  int           rounds;
  bit           ok;
  test_begin(env, 200000);
  wait_ready(env);
  rounds = 0;
  fork
    row_adm_watch(env, alog);
  join_none

  for (int round = 0; round < 4; round++) begin
    int row = ROW_BASE + round;
    int first = alog.entries.size();
    for (int p = 0; p < 4; p++) begin
      for (int i = 0; i < 64; i++) begin
        old[p][i] = ext_preload(env, block_address(0, p, i % 2, row, i / 2));
      end
    end

    // Writes first, their reads once the write data is in
    for (int p = 0; p < 4; p++) begin
      writes[p] = row_write(6'(p), block_address(0, p, 0, row, 0));
      env.port[p].submit(writes[p]);
    end
    for (int p = 0; p < 4; p++) begin
      while (!writes[p].wlast_sent) env.wait_cycles(1);
    end
    env.wait_cycles(READ_STEP * round);
    for (int p = 0; p < 4; p++) begin
      reads[p] = row_read(6'(p), block_address(0, p, 0, row, 0));
      env.port[p].submit(reads[p]);
    end
    for (int p = 0; p < 4; p++) begin
      ext_wait_done(env, reads[p], 20000, ok);
      if (ok) ext_wait_done(env, writes[p], 20000, ok);
      if (!ok) env.error($sformatf("round %0d: port %0d row requests not done within 20000 cycles", round, p));
    end
    row_settle(env);

    // Admission and the end of each sequence, per VBA and direction
    for (int v = 0; v < 4; v++) begin
      for (int write = 0; write < 2; write++) begin
        cou_row_seq s = row_find_seq(env, block_address(0, v, 0, row, 0), 1'(write));
        adm_cycle[write][v] = -1;
        end_cycle[write][v] = (s == null) ? -1 : s.last_col / 2;
        for (int k = first; k < alog.entries.size(); k++) begin
          row_adm_entry e = alog.entries[k];
          if (e.vba == v && e.write == 1'(write) && adm_cycle[write][v] < 0) adm_cycle[write][v] = e.cycle;
        end
        if (adm_cycle[write][v] < 0 || end_cycle[write][v] < 0) begin
          env.error($sformatf("round %0d: %s_row of VBA %0d: admission at %0d, last column at %0d", round,
                              write ? "WR" : "RD", v, adm_cycle[write][v], end_cycle[write][v]));
        end
      end
    end

    // Same VBA in admission order, and the read's data by that order
    for (int v = 0; v < 4; v++) begin
      bit read_first = adm_cycle[0][v] < adm_cycle[1][v];
      int stale = 0;
      if ((end_cycle[0][v] < end_cycle[1][v]) != read_first) begin
        env.error($sformatf("round %0d: VBA %0d RD_row admitted at %0d and WR_row at %0d, but their sequences ended at %0d and %0d",
                            round, v, adm_cycle[0][v], adm_cycle[1][v], end_cycle[0][v], end_cycle[1][v]));
      end
      for (int i = 0; i < reads[v].rdata.size(); i++) begin
        bit [511:0] want = read_first ? old[v][i] : writes[v].data[i];
        if (reads[v].rdata[i] != want) stale++;
      end
      if (stale != 0) begin
        env.error($sformatf("round %0d: VBA %0d RD_row admitted %s the WR_row of its block: %0d of 64 beats differ from the %s data",
                            round, v, read_first ? "before" : "after", stale, read_first ? "preloaded" : "written"));
      end
    end

    // Requests held at once, from admission to the last column
    for (int dir = 0; dir < 2; dir++) begin
      for (int v = 0; v < 4; v++) begin
        int held = 0;
        for (int u = 0; u < 4; u++) begin
          if (adm_cycle[dir][u] <= adm_cycle[dir][v] && end_cycle[dir][u] >= adm_cycle[dir][v]) held++;
        end
        if (held > peak[dir]) peak[dir] = held;
      end
    end
    peak_cycle = 0;
    for (int v = 0; v < 4; v++) begin
      longint t = (adm_cycle[0][v] > adm_cycle[1][v]) ? adm_cycle[0][v] : adm_cycle[1][v];
      int     held = 0;
      for (int u = 0; u < 4; u++) begin
        for (int dir = 0; dir < 2; dir++) begin
          if (adm_cycle[dir][u] <= t && end_cycle[dir][u] >= t) held++;
        end
      end
      if (held == 8) peak_cycle = t;
    end
    $display("ROW_QUEUE_FULL round %0d: RD_row admitted at %0d %0d %0d %0d, WR_row at %0d %0d %0d %0d, eight held at cycle %0d",
             round, adm_cycle[0][0], adm_cycle[0][1], adm_cycle[0][2], adm_cycle[0][3], adm_cycle[1][0],
             adm_cycle[1][1], adm_cycle[1][2], adm_cycle[1][3], peak_cycle);
    if (peak_cycle != 0) rounds++;
  end
  alog.stop = 1;
  test_finish(env);
  $display("ROW_QUEUE_FULL most row requests held at once: %0d RD_row and %0d WR_row, all eight in %0d of 4 rounds",
           peak[0], peak[1], rounds);
  expect_eq(env, "RD_row requests held at once on PC0", 4, peak[0]);
  expect_eq(env, "WR_row requests held at once on PC0", 4, peak[1]);
  expect_at_least(env, "rounds with all eight row entries held", 1, rounds);
endtask
