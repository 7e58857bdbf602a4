// =============================================================================
// test_row_basic.svh : row requests at the PHY and row and column mixes
// =============================================================================

// One burst alone on an idle channel, with the commands it caused
task automatic row_alone(cou_env env, int port, cou_axi_txn t, output row_delta d,
                         output longint acts);
  row_snap a;
  longint  act0 = env.dram[0].count_of(CMD_ACT) + env.dram[1].count_of(CMD_ACT);
  row_settle(env);
  a = new(env);
  env.port[port].submit(t);
  row_settle(env, 1000);
  begin
    row_snap b = new(env);
    d = new(a, b);
  end
  acts = env.dram[0].count_of(CMD_ACT) + env.dram[1].count_of(CMD_ACT) - act0;
endtask

// Exactly one row sequence of a direction on one pseudo-channel and nothing else
function automatic void row_expect_one_seq(cou_env env, string label, row_delta d, bit pc,
                                           bit write, longint acts, bit [29:0] base);
  cou_row_seq s;
  int         vba = base[15:13];
  int         row = base[29:16];
  env.info($sformatf("%s: %s", label, d.text(pc)));
  expect_eq(env, $sformatf("%s: %s_row sequences on PC%0d", label, write ? "WR" : "RD", pc), 1,
            write ? d.seqs_wr[pc] : d.seqs_rd[pc]);
  expect_eq(env, $sformatf("%s: %s_row sequences on PC%0d", label, write ? "RD" : "WR", pc), 0,
            write ? d.seqs_rd[pc] : d.seqs_wr[pc]);
  expect_eq(env, $sformatf("%s: column commands on PC%0d", label, pc), 64, d.col_cmds[pc]);
  expect_eq(env, $sformatf("%s: columns outside the sequence", label), 0, d.loose[pc]);
  expect_eq(env, $sformatf("%s: column commands on PC%0d", label, !pc), 0, d.col_cmds[!pc]);
  expect_eq(env, $sformatf("%s: ACT commands", label), 2, acts);
  expect_eq(env, $sformatf("%s: sequences with a column spacing above tCCDS", label), 0,
            d.spaced[pc]);
  if (env.dram[pc].mon.seqs.size() == 0) return;
  s = env.dram[pc].mon.seqs[$];
  env.info($sformatf("%s: %s", label, s.sprint()));
  expect_eq(env, $sformatf("%s: VBA of the sequence", label), vba, s.vba);
  expect_eq(env, $sformatf("%s: row of the sequence", label), row, s.row);
  expect_at_least(env, $sformatf("%s: ACT A to ACT B in tCK (tRRDS)", label),
                  env.dram[pc].get_timing("T_RRDS"), s.act_b - s.act_a);
endfunction

// Column commands of one direction only, the given count on one pseudo-channel
function automatic void row_expect_columns(cou_env env, string label, row_delta d, bit pc,
                                           longint reads, longint writes);
  env.info($sformatf("%s: %s, %0d RD_row and %0d WR_row sequences recognised", label, d.text(pc),
                     d.seqs_rd[pc], d.seqs_wr[pc]));
  expect_eq(env, $sformatf("%s: read column commands on PC%0d", label, pc), reads, d.rd_cmds[pc]);
  expect_eq(env, $sformatf("%s: write column commands on PC%0d", label, pc), writes, d.wr_cmds[pc]);
  expect_eq(env, $sformatf("%s: column commands on PC%0d", label, !pc), 0, d.col_cmds[!pc]);
endfunction

// =============================================================================
// row_ar_example
// =============================================================================
task automatic test_row_ar_example(cou_env env);
  bit [29:0]  base = 30'h0004_2000;
  bit [29:0]  base1 = 30'h0004_3000;
  cou_axi_txn t;
  row_delta   d;
  longint     acts;
  int         seqs = 0;
  test_begin(env, 100000);
  wait_ready(env);
  for (int pc = 0; pc < 2; pc++) ext_preload_row(env, 1'(pc), 1, 4);

  // The requirement's example: one RD_row on PC0 VBA 1 row 4
  t = row_read(6'd1, base);
  row_alone(env, 0, t, d, acts);
  row_expect_one_seq(env, "AR 0x00042000 len 63 size 64 B ARUSER.row 1", d, 0, 0, acts, base);
  seqs += d.seqs_rd[0];
  expect_eq(env, "RRESP SLVERR beats of the row read", 0, t.resp.sum() with (int'(item == 2'b10)));

  // The same on PC1
  t = row_read(6'd2, base1);
  row_alone(env, 1, t, d, acts);
  row_expect_one_seq(env, "AR 0x00043000 row hint", d, 1, 0, acts, base1);
  seqs += d.seqs_rd[1];

  // Hint clear: 64 column reads
  t = new_read(6'd3, base, 63, 6, 2'b01, 0);
  row_alone(env, 2, t, d, acts);
  row_expect_columns(env, "AR 0x00042000 len 63 hint clear", d, 0, 64, 0);

  // Unaligned inside the block: 64 pieces, 64 column reads
  t = new_read(6'd4, 30'h0004_2020, 63, 6, 2'b01, 1);
  expect_eq(env, "pieces of AR 0x00042020 len 63", 64, row_pieces(t));
  row_alone(env, 3, t, d, acts);
  row_expect_columns(env, "AR 0x00042020 len 63 row hint (unaligned)", d, 0, 64, 0);

  // Unaligned across the 4 KB boundary: illegal, SLVERR and no command
  t = new_read(6'd5, 30'h0004_2040, 63, 6, 2'b01, 1);
  row_alone(env, 0, t, d, acts);
  expect_eq(env, "column commands of AR 0x00042040 len 63 (crosses 4 KB)", 0,
            d.col_cmds[0] + d.col_cmds[1]);
  expect_eq(env, "ACT commands of AR 0x00042040 len 63 (crosses 4 KB)", 0, acts);
  expect_eq(env, "SLVERR beats of AR 0x00042040 len 63", 64, t.resp.sum() with (int'(item == 2'b10)));

  test_finish(env);
  $display("ROW_AR_EXAMPLE: %0d RD_row sequences for 2 row-hinted aligned reads, 64 column reads each for the hint clear and the unaligned read, SLVERR for the read across 4 KB",
           seqs);
  expect_eq(env, "R beats checked by the scoreboard", 5 * 64, test_sb.beats_checked);
endtask

// =============================================================================
// row_aw_example
// =============================================================================
task automatic test_row_aw_example(cou_env env);
  bit [29:0]  base = 30'h0004_2000;
  cou_axi_txn t;
  row_delta   d;
  longint     acts;
  int         seqs = 0;
  int         partial;
  test_begin(env, 150000);
  wait_ready(env);
  ext_preload_row(env, 0, 1, 4);
  ext_preload_row(env, 0, 1, 5);

  // Full strobes: one WR_row
  t = row_write(6'd1, base);
  row_alone(env, 0, t, d, acts);
  row_expect_one_seq(env, "AW 0x00042000 len 63 AWUSER.row 1", d, 0, 1, acts, base);
  seqs += d.seqs_wr[0];
  row_check_device(env, base, "WR_row");

  // Whole words unstrobed only: still a WR_row, masked words keep old data
  t = row_write(6'd2, base);
  for (int i = 0; i < 64; i++) if (i % 3 == 0) t.strb[i] = 64'hFF00_FFFF_0000_FF00;
  expect_eq(env, "partially strobed pieces of the masked WR_row", 0, row_partial_pieces(t));
  row_alone(env, 1, t, d, acts);
  row_expect_one_seq(env, "WR_row with unstrobed words", d, 0, 1, acts, base);
  seqs += d.seqs_wr[0];
  row_check_device(env, base, "WR_row with unstrobed words");

  // A partially strobed word: demoted to 64 column writes with read-modify-write
  t = row_write(6'd3, base);
  t.strb[5]  = 64'h0000_0000_0000_000F;
  t.strb[40] = 64'hFF00_00FF_0F0F_00F0;
  partial = row_partial_pieces(t);
  row_alone(env, 2, t, d, acts);
  row_expect_columns(env, "WR_row with partially strobed words (demoted)", d, 0, partial, 64);
  row_check_device(env, base, "demoted WR_row");

  // Hint clear: 64 column writes
  t = new_write(6'd4, base + 30'h1_0000, 63);
  row_alone(env, 3, t, d, acts);
  row_expect_columns(env, "AW 0x00052000 len 63 hint clear", d, 0, 0, 64);
  row_check_device(env, base + 30'h1_0000, "4 KB column write");

  // Unaligned inside the block: 64 pieces, the first one part of a block
  t = new_write(6'd5, 30'h0004_2020, 63, 6, 2'b01, 1);
  partial = row_partial_pieces(t);
  row_alone(env, 0, t, d, acts);
  row_expect_columns(env, "AW 0x00042020 len 63 row hint (unaligned)", d, 0, partial, 64);
  row_check_device(env, base, "unaligned row-hinted write");

  // Read back through the scoreboard
  for (int i = 0; i < 2; i++) env.port[i].submit(row_read(6'(8 + i), base + 30'(i * 32'h1_0000)));
  test_finish(env);
  $display("ROW_AW_EXAMPLE: %0d WR_row sequences for 2 row-hinted aligned writes, 64 column writes each for the demoted, hint clear and unaligned writes",
           seqs);
  expect_eq(env, "write bursts checked by the scoreboard", 5, test_sb.bursts_written);
  expect_eq(env, "R beats checked by the scoreboard", 128, test_sb.beats_checked);
endtask

// =============================================================================
// row_col_mix
// =============================================================================
// Every pair of a row and a column request to one VBA, and to one block,
// submitted together from two ports so that their admission order is free.
// The scoreboard accepts either order and nothing else. A final read of every
// touched block after the last B must see the value of one admission order.
task automatic test_row_col_mix(cou_env env);
  localparam int ROUNDS = 3;
  row_snap    a;
  row_delta   d;
  int         checked = 0;
  test_begin(env, 400000);
  wait_ready(env);

  for (int round = 0; round < ROUNDS; round++) begin
    for (int kind = 0; kind < 8; kind++) begin
      bit         pc   = 1'((round + kind) % 2);
      int         vba  = (kind + 3 * round) % 7;
      int         row  = 300 + round;
      bit [29:0]  base = block_address(pc, vba, 0, row, 0);
      bit [29:0]  blk  = base + 30'(64 * $urandom_range(63));
      bit [29:0]  other = block_address(pc, vba, 1'($urandom_range(1)), row + 10, $urandom_range(31));
      bit [29:0]  target = (kind % 2 == 0) ? blk : other;
      cou_axi_txn row_t;
      cou_axi_txn col_t;
      string      what;
      ext_preload_row(env, pc, vba, row);
      void'(ext_preload(env, other));

      // kind: 0-1 RD_row then column WR, 2-3 WR_row then column RD,
      // 4-5 WR_row then column WR, 6-7 column WR then RD_row; even kinds
      // meet on one block, odd ones only on the VBA
      case (kind / 2)
        0: begin
          row_t = row_read(6'd1, base);
          col_t = new_write(6'd2, target, 0);
          what  = "RD_row, column write";
        end
        1: begin
          row_t = row_write(6'd1, base);
          col_t = new_read(6'd2, target, 0);
          what  = "WR_row, column read";
        end
        2: begin
          row_t = row_write(6'd1, base);
          col_t = new_write(6'd2, target, 0, 6, 2'b01, 0, 50);
          what  = "WR_row, column write";
        end
        default: begin
          row_t = row_read(6'd1, base);
          col_t = new_write(6'd2, target, 0, 6, 2'b01, 0, 50);
          what  = "column write, RD_row";
        end
      endcase
      a = new(env);
      if (kind / 2 == 3) begin
        env.port[1].submit(col_t);
        env.wait_cycles($urandom_range(3));
        env.port[0].submit(row_t);
      end else begin
        env.port[0].submit(row_t);
        env.wait_cycles($urandom_range(3));
        env.port[1].submit(col_t);
      end
      row_settle(env, 400);
      begin
        row_snap b = new(env);
        d = new(a, b);
      end
      env.info($sformatf("round %0d %s, %s: %s", round, what, (kind % 2 == 0) ? "same block" : "same VBA",
                         d.text(pc)));
      expect_eq(env, $sformatf("round %0d %s: row sequences on PC%0d", round, what, pc), 1,
                d.seqs_rd[pc] + d.seqs_wr[pc]);

      // Row read after the B of a column write sees it, and the reverse
      if (row_t.write) begin
        env.port[2].submit(new_read(6'd3, target, 0));
      end else begin
        env.port[2].submit(row_read(6'd3, base));
      end
      env.port[3].submit(new_read(6'd4, blk, 0));
      row_settle(env, 100);
      checked++;
    end
  end

  test_finish(env);
  $display("ROW_COL_MIX: %0d row and column pairs on one VBA or one block, every outcome one admission order, %0d R beats checked",
           checked, test_sb.beats_checked);
  expect_eq(env, "pairs run", ROUNDS * 8, checked);
endtask
