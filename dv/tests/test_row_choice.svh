// =============================================================================
// test_row_choice.svh : column reads of one ID behind a row choice
// =============================================================================

// =============================================================================
// PC0 command log
// =============================================================================
class choice_cmd;
  longint    t;
  cmd_e      kind;
  bit [3:0]  bank;
  bit [13:0] row;
  bit [4:0]  col;
endclass

// Every ACT, column command and REFPB of PC0 with its time in tCK, the row
// of a column command taken from the last ACT to its bank
class choice_log;
  cou_env    env;
  bit [13:0] act_row[16];
  choice_cmd cmds[$];

  function new(cou_env env);
    this.env = env;
  endfunction

  task run();
    forever begin
      @(negedge env.sys.clk);
      for (int p = 0; p < 2; p++) begin
        choice_cmd c;
        if (env.phy[0].vif.cmd_valid[p] !== 1'b1) continue;
        if (!(env.phy[0].vif.cmd_kind[p] inside {CMD_ACT, CMD_RD, CMD_RDA, CMD_WR, CMD_WRA, CMD_REFPB})) continue;
        c      = new();
        c.t    = 2 * env.cycle + p;
        c.kind = env.phy[0].vif.cmd_kind[p];
        c.bank = env.phy[0].vif.cmd_bank[p];
        c.col  = env.phy[0].vif.cmd_col[p];
        if (c.kind == CMD_ACT) act_row[c.bank] = env.phy[0].vif.cmd_row[p];
        c.row = act_row[c.bank];
        cmds.push_back(c);
      end
    end
  endtask
endclass

// =============================================================================
// Figures of the rounds
// =============================================================================
class choice_stats;
  int rounds;
  int shared_rounds;
  int refresh_rounds;
  int early;
  int early_refresh;
  int before_act;
  int column_exposed;
  int refresh_exposed;
  int unmatched;
endclass

// A column command at time t belongs to a recognised sequence of PC0 when it
// lies in that sequence's column window, because the monitor accepts no other
// column command of the pseudo-channel inside it
function automatic bit choice_in_seq(cou_env env, longint t);
  cou_cmd_monitor m = env.dram[0].mon;
  for (int i = m.seqs.size() - 1; i >= 0; i--) begin
    if (m.seqs[i].last_col < t) return 1'b0;
    if (m.seqs[i].first_col <= t) return 1'b1;
  end
  return 1'b0;
endfunction

// RD_row sequences of one row of a VBA of PC0 with ACT A at or after a cycle
function automatic void choice_row_seqs(cou_env env, int vba, int row, longint from,
                                        ref cou_row_seq found[$]);
  cou_cmd_monitor m = env.dram[0].mon;
  foreach (m.seqs[i]) begin
    if (m.seqs[i].write || m.seqs[i].vba != vba || m.seqs[i].row != row) continue;
    if (m.seqs[i].act_a / 2 >= from) found.push_back(m.seqs[i]);
  end
endfunction

// =============================================================================
// One round
// =============================================================================
// The order check of a round. X1 and X2 are the two RD_row of port 0 and
// ID 1 and Z the column read of ID 1 behind them. X1 is chosen first, so the
// sequence of X2 is the second RD_row sequence of the row after X1's AR
// handshake or a later one when other ports read the row too. Z may not be
// admitted before X2 has started, and once X2 has started the row path owns
// the VBA, so Z's first column RD must follow the last column command of
// the second sequence.
function automatic void choice_check(cou_env env, choice_log log, int first, cou_axi_txn x1,
                                     cou_axi_txn z, bit shared, bit refresh, choice_stats st);
  int         vba    = x1.addr[15:13];
  int         row    = x1.addr[29:16];
  bit [3:0]   bank_a = cou_ref_model::vba_bank_a(3'(vba));
  bit [3:0]   bank_b = bank_a + 4'd4;
  cou_row_seq seqs[$];
  longint     z_t    = -1;
  bit [8:0]   z_keys[$];
  int         columns = 0;
  int         refs    = 0;

  choice_row_seqs(env, vba, row, x1.accept_cycle, seqs);
  if (seqs.size() < 2) begin
    env.error($sformatf("round with X1 %s: expected two RD_row sequences of PC0 VBA %0d row %0d after its AR handshake, seen %0d",
                        x1.sprint(), vba, row, seqs.size()));
    st.unmatched++;
    return;
  end

  // First column RD of Z outside the sequences
  for (int b = 0; b <= z.len; b++) begin
    bit [29:0] a = cou_ref_model::beat_address(z.addr, z.len, z.size, z.burst, b);
    z_keys.push_back({cou_ref_model::addr_bank(a), cou_ref_model::addr_col(a)});
  end
  for (int i = first; i < log.cmds.size(); i++) begin
    choice_cmd c   = log.cmds[i];
    bit        hit = 1'b0;
    if (!(c.kind inside {CMD_RD, CMD_RDA}) || c.row != row) continue;
    foreach (z_keys[j]) if (z_keys[j] == {c.bank, c.col}) hit = 1'b1;
    if (!hit) continue;
    if (choice_in_seq(env, c.t)) continue;
    z_t = c.t;
    break;
  end
  if (z_t < 0) begin
    env.error($sformatf("round with X1 %s: no column RD of Z (%s) seen outside the row sequences",
                        x1.sprint(), z.sprint()));
    st.unmatched++;
    return;
  end

  // Order of Z against the second sequence
  if (z_t < seqs[1].act_a) st.before_act++;
  if (z_t < seqs[1].last_col) begin
    st.early++;
    if (refresh) st.early_refresh++;
    env.error($sformatf("%s of ID 1 behind two RD_row of ID 1 to PC0 VBA %0d row %0d: expected its first RD after the last column command of the second RD_row sequence at tck %0d (cycle %0d), seen at tck %0d (cycle %0d), %0d tCK before that sequence's ACT A; X1 AR handshake at cycle %0d%s",
                        z.sprint(), vba, row, seqs[1].last_col, seqs[1].last_col / 2, z_t, z_t / 2,
                        seqs[1].act_a - z_t, x1.accept_cycle,
                        shared ? ", ports 1 and 2 reading the row too" : ""));
  end

  // Causes of a returned choice met while X2 waited: column commands of the
  // column path to the VBA's banks and REFPB to them, from the first
  // sequence's ACT A to the second's
  for (int i = first; i < log.cmds.size(); i++) begin
    choice_cmd c = log.cmds[i];
    if (c.t < seqs[0].act_a) continue;
    if (c.t >= seqs[1].act_a) break;
    if (c.bank != bank_a && c.bank != bank_b) continue;
    if (c.kind == CMD_REFPB) refs++;
    else if (c.kind != CMD_ACT && !choice_in_seq(env, c.t)) columns++;
  end
  if (columns > 0) st.column_exposed++;
  if (refs > 0) st.refresh_exposed++;
endfunction

// Column reads of one port to other rows of the VBA, with one RD_row among
// them
task automatic choice_other(cou_env env, int port, bit [29:0] base, int vba, int other_base,
                            int column_reads, bit shared);
  int at_row = $urandom_range(column_reads);
  for (int i = 0; i <= column_reads; i++) begin
    env.wait_cycles($urandom_range(30));
    if (i == at_row) begin
      bit [29:0] r = shared ? base : block_address(0, vba, 0, other_base + port, 0);
      env.port[port].submit(row_read(6'($urandom_range(3)), r));
    end else begin
      env.port[port].submit(new_read(6'($urandom_range(3)),
                                     block_address(0, vba, $urandom_range(1), other_base + $urandom_range(3),
                                                   $urandom_range(31)), $urandom_range(1)));
    end
  end
endtask

// Port 0 sends two RD_row of block B with ID 1 and, after a random delay, a
// short column read Z of ID 1 into B. Port 3 writes into Z's blocks and
// sends a WR_row of B at a random point. Ports 1 and 2 send column reads to
// other rows of B's VBA and a RD_row each, of B in a shared round and of
// another row of the VBA otherwise.
task automatic choice_round(cou_env env, choice_log log, int vba, int row, int other_base,
                            int column_reads, bit shared, bit refresh, choice_stats st);
  bit [29:0]  base  = block_address(0, vba, 0, row, 0);
  int         first = log.cmds.size();
  bit [29:0]  z_addr;
  int         z_len = $urandom_range(2);
  cou_axi_txn x1;
  cou_axi_txn x2;
  cou_axi_txn z;
  bit         ok;

  ext_preload_row(env, 0, vba, row);
  z_addr = base + 30'(64 * $urandom_range(61));
  x1     = row_read(6'd1, base);
  x2     = row_read(6'd1, base);
  z      = new_read(6'd1, z_addr, z_len);

  fork
    begin
      env.port[0].submit(x1);
      env.port[0].submit(x2);
      env.wait_cycles($urandom_range(200));
      env.port[0].submit(z);
    end
    begin
      int writes = 2 + $urandom_range(3);
      int at_row = $urandom_range(writes);
      for (int i = 0; i <= writes; i++) begin
        env.wait_cycles(10 + $urandom_range(90));
        if (i == at_row) env.port[3].submit(row_write(6'($urandom_range(3)), base));
        else env.port[3].submit(new_write(6'($urandom_range(3)), z_addr + 30'(64 * $urandom_range(z_len)), 0));
      end
    end
    choice_other(env, 1, base, vba, other_base, column_reads, shared);
    choice_other(env, 2, base, vba, other_base, column_reads, shared);
  join
  ext_wait_idle(env, 40000, ok);
  if (!ok) begin
    env.error($sformatf("round on PC0 VBA %0d row %0d not drained within 40000 cycles", vba, row));
    return;
  end
  st.rounds++;
  if (shared) st.shared_rounds++;
  choice_check(env, log, first, x1, z, shared, refresh, st);
endtask

// =============================================================================
// row_choice_return
// =============================================================================
// Port 0 repeats two RD_row of one 4 KB block with ID 1 followed by a column
// read of ID 1 into the block, beside column reads of ports 1 and 2 to the
// same VBA, RD_row of ports 1 and 2, and column writes and a WR_row of port 3
// to the block. The first half of the rounds runs at the reset refresh
// settings with the column reads of other ports as the cause of a returned
// row choice. The second half lowers T_REFIPB and REF_CTRL.cap to 0, so a
// forced batch of the round's VBA can close it between the choice of the
// second row and its ACT A. The column read must never return data older
// than the earlier row read of its ID, which the scoreboard checks, and its
// first RD must follow the second row sequence at the PHY. +CHOICE_ROUNDS=n
// sets the number of rounds.
task automatic test_row_choice_return(cou_env env);
  localparam int ROW_BASE   = 2400;
  localparam int OTHER_BASE = 2380;
  choice_log     log = new(env);
  choice_stats   st  = new();
  int            rounds = 120;
  int            refipb = 0;
  longint        start;
  void'($value$plusargs("CHOICE_ROUNDS=%d", rounds));
  test_begin(env, 200000 + 6000 * rounds);
  wait_ready(env);
  fork
    log.run();
  join_none
  quiet_knobs(env, 0);
  for (int p = 1; p < 4; p++) random_knobs(env, p, 20, 70);
  for (int r = 0; r < 6; r++) begin
    for (int vba = 0; vba < 8; vba++) ext_preload_row(env, 0, vba, OTHER_BASE + r);
  end

  start = env.cycle;
  for (int k = 0; k < rounds; k++) begin
    bit refresh = (k >= rounds / 2);
    bit shared  = (k % 4 == 3);
    int vba     = $urandom_range(7);
    if (k == rounds / 2) begin
      // Batches become owed every refipb cycles and are forced at once. The
      // interval running at the write keeps its old length, and the model's
      // deadline takes the new interval once every VBA has had a batch at it.
      int old_refipb = env.dram[0].get_timing("T_REFIPB");
      refipb = 240 + $urandom_range(160);
      reg_write(env, ROW_REG_REF_CTRL, 32'd0);
      reg_write(env, cou_ref_model::REG_TIMING + 12'(4 * 18), refipb);
      env.wait_cycles(old_refipb + 10 * refipb);
      env.set_timing("T_REFIPB", refipb);
      env.info($sformatf("row_choice_return: T_REFIPB %0d, REF_CTRL.cap 0 from round %0d", refipb, k));
    end
    if (refresh) begin
      vba = env.dram[0].mon.ref_next_vba;
      st.refresh_rounds++;
      env.wait_cycles($urandom_range(refipb));
    end
    choice_round(env, log, vba, ROW_BASE + k, OTHER_BASE, refresh ? $urandom_range(4) : 4 + $urandom_range(8),
                 shared, refresh, st);
    env.wait_cycles($urandom_range(100));
  end
  test_finish(env);

  $display("ROW_CHOICE_RETURN %0d rounds in %0d cycles (%0d with ports 1 and 2 reading the row, %0d at T_REFIPB %0d and cap 0): column read of ID 1 before the end of the second RD_row sequence in %0d rounds (%0d of them at the short T_REFIPB), before its ACT A in %0d; while the second row waited, column commands to its VBA in %0d rounds and REFPB to it in %0d; %0d rounds unmatched",
           st.rounds, env.cycle - start, st.shared_rounds, st.refresh_rounds, refipb, st.early,
           st.early_refresh, st.before_act, st.column_exposed, st.refresh_exposed, st.unmatched);
  $display("ROW_CHOICE_RETURN scoreboard: %0d R beats checked, %0d blocks checked read by read after too many outcomes",
           test_sb.beats_checked, test_sb.fallen_back);
  expect_eq(env, "rounds completed", rounds, st.rounds);
  expect_at_least(env, "rounds in which column commands met the waiting second row", rounds / 4, st.column_exposed);
  expect_at_least(env, "rounds in which a REFPB met the waiting second row", 1, st.refresh_exposed);
endtask
