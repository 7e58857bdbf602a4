// =============================================================================
// test_row_random.svh : random row and column traffic on every port
// =============================================================================

// Column bursts of every size and type from test_traffic, and 4 KB bursts
// with the row hint over the same rows, so row and column requests overlap
class row_traffic extends test_traffic;
  int        row_pct     = 25;
  int        demote_pct  = 20;
  int        near_pct    = 10;
  bit [29:0] row_bases[$];

  function new(int hot_blocks);
    super.new(hot_blocks);
  endfunction

  function bit [29:0] row_base();
    bit [29:0] a = block_address($urandom_range(1), $urandom_range(7), 0, $urandom_range(rows - 1), 0);
    bit        seen = 0;
    foreach (row_bases[i]) if (row_bases[i] == a) seen = 1;
    if (!seen) row_bases.push_back(a);
    return a;
  endfunction

  virtual function cou_axi_txn next();
    cou_axi_txn t;
    bit         write;
    bit [5:0]   id;
    if ($urandom_range(99) >= row_pct) return super.next();
    write = ($urandom_range(99) < write_pct);
    id    = 6'($urandom_range(max_id));
    if ($urandom_range(99) < near_pct) begin
      // Row hint on a burst that is not a row request
      int kind = $urandom_range(2);
      bit [29:0] base = row_base();
      case (kind)
        0: t = write ? new_write(id, base, 31, 6, 2'b01, 1) : new_read(id, base, 31, 6, 2'b01, 1);
        1: t = write ? new_write(id, base, 63, 5, 2'b01, 1) : new_read(id, base, 63, 5, 2'b01, 1);
        default: t = write ? new_write(id, base + 30'h40, 62, 6, 2'b01, 1)
                           : new_read(id, base + 30'h40, 62, 6, 2'b01, 1);
      endcase
      return t;
    end
    if (!write) return row_read(id, row_base());
    t = row_write(id, row_base());
    if ($urandom_range(99) < demote_pct) begin
      t.strb[$urandom_range(63)] = random_bytes();
    end else if ($urandom_range(1) == 1) begin
      for (int i = 0; i < 64; i++) if ($urandom_range(7) == 0) t.strb[i] = 64'hFFFF_0000_FF00_00FF;
    end
    return t;
  endfunction
endclass

// =============================================================================
// row_random
// =============================================================================
task automatic test_row_random(cou_env env);
  row_traffic gen;
  int         per_port = 120;
  int         final_reads;
  row_snap    a;
  row_delta   d;
  void'($value$plusargs("BURSTS=%d", per_port));
  test_begin(env, 900000);
  wait_ready(env);

  for (int p = 0; p < 4; p++) random_knobs(env, p, 30, 40);
  gen = new(12);
  a = new(env);
  drive_traffic(env, gen, per_port, 8);
  test_finish(env);

  // Every block and row touched is read once more when quiet
  for (int p = 0; p < 4; p++) quiet_knobs(env, p);
  for (int i = 0; i < gen.hot.size(); i++) env.port[i % 4].submit(new_read(6'd7, gen.hot[i], 0));
  foreach (gen.row_bases[i]) env.port[i % 4].submit(row_read(6'd8, gen.row_bases[i]));
  final_reads = gen.hot.size() + gen.row_bases.size();
  test_finish(env);
  begin
    row_snap b = new(env);
    d = new(a, b);
  end
  for (int pc = 0; pc < 2; pc++) env.info(d.text(pc));
  $display("ROW_RANDOM: %0d bursts on 4 ports, %0d 4 KB row-hinted blocks touched, %0d RD_row and %0d WR_row sequences, %0d R beats checked",
           4 * per_port + final_reads, gen.row_bases.size(), d.seqs_rd[0] + d.seqs_rd[1],
           d.seqs_wr[0] + d.seqs_wr[1], test_sb.beats_checked);
  expect_eq(env, "bursts answered", 4 * per_port + final_reads,
            test_sb.bursts_read + test_sb.bursts_written);
  expect_at_least(env, "RD_row sequences, at least the final read of every row", gen.row_bases.size(),
                  d.seqs_rd[0] + d.seqs_rd[1]);
endtask
