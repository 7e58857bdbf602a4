// =============================================================================
// test_row_random.svh : random row and column traffic on every port
// =============================================================================

// Column bursts of every size and type from test_traffic, and 4 KB bursts
// with the row hint over the same rows, so row and column requests overlap
// across ports and between the two paths
class row_traffic extends test_traffic;
  int        row_pct     = 25;
  int        demote_pct  = 20;
  int        near_pct    = 20;
  int        overlap_pct = 25;
  bit [29:0] row_bases[$];

  // Row requests as the specification classifies them
  int        rd_rows;
  int        wr_rows;
  int        demoted;
  int        near_kinds[8];

  function new(int hot_blocks);
    super.new(hot_blocks);
  endfunction

  // 4 KB block of a row burst: one already used, the block of a hot column
  // address, or a new one
  function bit [29:0] row_base();
    bit [29:0] a;
    bit        seen = 0;
    int        pick = $urandom_range(99);
    if (pick < 30 && row_bases.size() > 0) return row_bases[$urandom_range(row_bases.size() - 1)];
    if (pick < 60 && hot.size() > 0) a = hot[$urandom_range(hot.size() - 1)] & ~30'hFFF;
    else a = block_address($urandom_range(1), $urandom_range(7), 0, $urandom_range(rows - 1), 0);
    foreach (row_bases[i]) if (row_bases[i] == a) seen = 1;
    if (!seen) row_bases.push_back(a);
    return a;
  endfunction

  // Column bursts also land inside the blocks that row bursts use
  virtual function bit [29:0] base_block();
    if (row_bases.size() > 0 && $urandom_range(99) < overlap_pct) begin
      return row_bases[$urandom_range(row_bases.size() - 1)] + 30'(64 * $urandom_range(63));
    end
    return super.base_block();
  endfunction

  // A row write with a partially strobed 64-bit word is demoted
  static function bit has_partial_word(cou_axi_txn t);
    foreach (t.strb[i]) begin
      for (int w = 0; w < 8; w++) begin
        if (t.strb[i][8*w +: 8] != 8'h00 && t.strb[i][8*w +: 8] != 8'hFF) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Row hint on a burst that is not a row request
  function cou_axi_txn near_row(bit write, bit [5:0] id, bit [29:0] base);
    int kind = $urandom_range(7);
    near_kinds[kind]++;
    case (kind)
      0: return write ? new_write(id, base, 31, 6, 2'b01, 1) : new_read(id, base, 31, 6, 2'b01, 1);
      1: return write ? new_write(id, base, 63, 5, 2'b01, 1) : new_read(id, base, 63, 5, 2'b01, 1);
      2: return write ? new_write(id, base + 30'h40, 62, 6, 2'b01, 1)
                      : new_read(id, base + 30'h40, 62, 6, 2'b01, 1);
      3: begin
        // Unaligned start inside the first block, 64 beats, still inside 4 KB
        bit [29:0] a = base + 30'($urandom_range(1, 63));
        return write ? new_write(id, a, 63, 6, 2'b01, 1) : new_read(id, a, 63, 6, 2'b01, 1);
      end
      4: return write ? new_write(id, base, 15, 6, 2'b10, 1) : new_read(id, base, 15, 6, 2'b10, 1);
      5: return write ? new_write(id, base + 30'(64 * $urandom_range(63)), 15, 6, 2'b00, 1)
                      : new_read(id, base + 30'(64 * $urandom_range(63)), 15, 6, 2'b00, 1);
      6: return write ? new_write(id, base, 63, 6, 2'b01, 0) : new_read(id, base, 63, 6, 2'b01, 0);
      default: begin
        // 64 beats from the second block cross the 4 KB boundary: illegal
        bit [29:0] a = base + 30'(64 * $urandom_range(1, 63));
        return write ? new_write(id, a, 63, 6, 2'b01, 1) : new_read(id, a, 63, 6, 2'b01, 1);
      end
    endcase
  endfunction

  virtual function cou_axi_txn next();
    cou_axi_txn t;
    bit         write;
    bit [5:0]   id;
    if ($urandom_range(99) >= row_pct) return super.next();
    write = ($urandom_range(99) < write_pct);
    id    = 6'($urandom_range(max_id));
    if ($urandom_range(99) < near_pct) return near_row(write, id, row_base());
    if (!write) begin
      rd_rows++;
      return row_read(id, row_base());
    end

    // Row writes: partial words demote, unstrobed words and beats do not
    t = row_write(id, row_base());
    if ($urandom_range(99) < demote_pct) begin
      int beat = ($urandom_range(3) == 0) ? 63 * $urandom_range(1) : $urandom_range(63);
      t.strb[beat] = random_bytes();
    end else begin
      case ($urandom_range(3))
        0: for (int i = 0; i < 64; i++) if ($urandom_range(7) == 0) t.strb[i] = 64'hFFFF_0000_FF00_00FF;
        1: for (int i = 0; i < 64; i++) if ($urandom_range(7) == 0) t.strb[i] = '0;
        2: if ($urandom_range(7) == 0) foreach (t.strb[i]) t.strb[i] = '0;
        default: ;
      endcase
    end
    if (has_partial_word(t)) demoted++;
    else wr_rows++;
    return t;
  endfunction
endclass

// =============================================================================
// row_random
// =============================================================================
// Random weights are drawn per seed, so the weighted choice of the next row
// sequence is exercised as well as the default equal weights.
task automatic test_row_random(cou_env env);
  row_traffic gen;
  int         per_port = 200;
  int         final_reads;
  int         weights[4];
  row_snap    a;
  row_delta   d;
  void'($value$plusargs("BURSTS=%d", per_port));
  test_begin(env, 1500000);
  wait_ready(env);

  for (int p = 0; p < 4; p++) begin
    weights[p] = $urandom_range(1, 8);
    reg_write(env, cou_ref_model::REG_QOS_WEIGHT + 12'(4 * p), weights[p]);
    random_knobs(env, p, 30, 40);
  end
  gen = new(12);
  gen.illegal_pct = 3;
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
  env.info($sformatf("weights %0d/%0d/%0d/%0d, row-hinted bursts that are not row requests by kind %p, %0d illegal column bursts",
                     weights[0], weights[1], weights[2], weights[3], gen.near_kinds, gen.illegal));
  $display("ROW_RANDOM: %0d bursts on 4 ports, %0d 4 KB row-hinted blocks touched, RD_row sequences %0d (expected %0d), WR_row sequences %0d (expected %0d), %0d row writes demoted, %0d R beats checked",
           4 * per_port + final_reads, gen.row_bases.size(), d.seqs_rd[0] + d.seqs_rd[1],
           gen.rd_rows + gen.row_bases.size(), d.seqs_wr[0] + d.seqs_wr[1], gen.wr_rows,
           gen.demoted, test_sb.beats_checked);
  expect_eq(env, "bursts answered", 4 * per_port + final_reads,
            test_sb.bursts_read + test_sb.bursts_written);
  expect_eq(env, "RD_row sequences at the PHY, one per row read", gen.rd_rows + gen.row_bases.size(),
            d.seqs_rd[0] + d.seqs_rd[1]);
  expect_eq(env, "WR_row sequences at the PHY, one per row write without a partially strobed word",
            gen.wr_rows, d.seqs_wr[0] + d.seqs_wr[1]);
endtask
