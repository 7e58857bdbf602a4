// =============================================================================
// test_adm_rewrite.svh : weight rewrite with one ID's rows and reads queued
// =============================================================================

// One port, one AXI ID, alternating RD_row and 64-byte reads over both
// pseudo-channels. Its R beats can only come back in AR order, and a row of
// 64 beats next to a read of one makes any other order show as a wrong RLAST.
class adm_mixed_id;
  int         port;
  int         row_base;
  bit [5:0]   id;
  int         depth = 8;
  int         rows  = 2;
  bit         stop;
  bit         next_kind;
  int         next_block;
  longint     beats;
  cou_axi_txn sent[$];

  function new(int port, int row_base, bit [5:0] id);
    this.port     = port;
    this.row_base = row_base;
    this.id       = id;
  endfunction

  function void preload(cou_env env);
    for (int r = 0; r < rows; r++) begin
      for (int pc = 0; pc < 2; pc++) begin
        for (int vba = 0; vba < 8; vba++) ext_preload_row(env, 1'(pc), vba, row_base + r);
      end
    end
  endfunction

  // Rows rotate over the 4 KB blocks, and the reads between them go to
  // random blocks, so both kinds meet on both pseudo-channels
  function cou_axi_txn next();
    cou_axi_txn t;
    if (next_kind == 0) begin
      t = row_read(id, row_block(row_base, next_block));
      next_block = (next_block + 1) % (16 * rows);
    end else begin
      t = new_read(id, block_address(1'($urandom_range(1)), $urandom_range(7), 1'($urandom_range(1)),
                                     row_base + $urandom_range(rows - 1), $urandom_range(31)), 0);
    end
    next_kind = !next_kind;
    beats += t.num_beats();
    sent.push_back(t);
    return t;
  endfunction

  // Rows and 64-byte reads of the ID submitted and not yet finished
  function void queued(output int row_count, output int read_count);
    row_count  = 0;
    read_count = 0;
    foreach (sent[i]) begin
      if (sent[i].done) continue;
      if (sent[i].num_beats() == 64) row_count++;
      else read_count++;
    end
  endfunction

  task run(cou_env env);
    stop = 0;
    while (!stop) begin
      while (env.port[port].busy() < depth) env.port[port].submit(next());
      env.wait_cycles(1);
    end
  endtask
endclass

// =============================================================================
// weight_rewrite_rows_mixed_id
// =============================================================================
// Ports 0, 2 and 3 stream RD_row over both pseudo-channels, and port 1 runs
// the one-ID alternation, all at weight 1. QOS_WEIGHT1 is then rewritten to 8
// while port 1 has rows and 64-byte reads of its ID queued. Every burst must
// finish with no stall of the ports, with R in ID order and the data checked
// by the scoreboard, and the shares must move toward the new weights: port 1
// gains and the summed distance of the four shares to their target shares
// at 1/8/1/1 shrinks. Port 1 only reads, so its target is capped at one half
// and the other three get one sixth each.
task automatic test_adm_weight_rewrite_mixed_id(cou_env env);
  localparam longint WARMUP    = 3000;
  localparam longint WINDOW    = 20000;
  localparam longint HANG      = 40000;
  localparam int     MIXED     = 1;
  localparam int     NEW_WEIGHT = 8;
  row_stream   streams[$];
  adm_mixed_id mixed;
  longint      beats[4];
  longint      start_beats[4];
  real         earlier[4];
  real         later[4];
  real         target[4];
  int          new_weights[4] = '{1, NEW_WEIGHT, 1, 1};
  bit          every_port[4] = '{default: 1'b1};
  real         distance_before = 0.0;
  real         distance_after = 0.0;
  longint      total;
  int          rows_before;
  int          reads_before;
  int          rows_after;
  int          reads_after;
  int          unfinished = 0;
  bit          ok;
  test_begin(env, WARMUP + 2 * WINDOW + HANG + 40000);
  wait_ready(env);
  ext_target_shares(new_weights, every_port, every_port, target);

  for (int p = 0; p < 4; p++) begin
    reg_write(env, cou_ref_model::REG_QOS_WEIGHT + 12'(4 * p), 32'd1);
    start_beats[p] = env.port[p].r_beats;
    if (p == MIXED) continue;
    begin
      row_stream s = new(p, 1440 + 4 * p);
      s.depth = 16;
      s.preload(env);
      streams.push_back(s);
    end
  end
  mixed = new(MIXED, 1460, 6'd5);
  mixed.preload(env);
  row_start_streams(env, streams);
  fork
    mixed.run(env);
  join_none
  env.wait_cycles(WARMUP);

  ext_window(env, WINDOW, beats);
  ext_shares(beats, earlier, total);
  $display("WEIGHT_REWRITE_ROWS_MIXED_ID weights 1/1/1/1 (%0d cycles): port0 %.4f port1 %.4f port2 %.4f port3 %.4f, %.3f beats per cycle",
           WINDOW, earlier[0], earlier[1], earlier[2], earlier[3], real'(total) / real'(WINDOW));

  // Rewrite with rows and 64-byte reads of port 1's ID queued
  while (1) begin
    mixed.queued(rows_before, reads_before);
    if (rows_before != 0 && reads_before != 0) break;
    env.wait_cycles(1);
  end
  reg_write(env, cou_ref_model::REG_QOS_WEIGHT + 12'(4 * MIXED), NEW_WEIGHT);
  mixed.queued(rows_after, reads_after);
  env.info($sformatf("QOS_WEIGHT1 rewritten to %0d with %0d RD_row and %0d 64-byte reads of ID 5 unfinished before the APB write and %0d and %0d after",
                     NEW_WEIGHT, rows_before, reads_before, rows_after, reads_after));
  if (rows_after == 0 || reads_after == 0) begin
    env.error($sformatf("port 1 across the weight rewrite: expected rows and 64-byte reads of its ID queued after the write, seen %0d and %0d",
                        rows_after, reads_after));
  end

  ext_window(env, WINDOW, beats);
  ext_shares(beats, later, total);
  for (int p = 0; p < 4; p++) begin
    distance_before += (earlier[p] > target[p]) ? earlier[p] - target[p] : target[p] - earlier[p];
    distance_after  += (later[p] > target[p]) ? later[p] - target[p] : target[p] - later[p];
  end
  $display("WEIGHT_REWRITE_ROWS_MIXED_ID weights 1/8/1/1 (%0d cycles): port0 %.4f port1 %.4f port2 %.4f port3 %.4f, %.3f beats per cycle, port 1 share %.4f before and %.4f after (target shares 0.2500 and %.4f), summed distance to the new target shares %.4f before and %.4f after",
           WINDOW, later[0], later[1], later[2], later[3], real'(total) / real'(WINDOW), earlier[MIXED],
           later[MIXED], target[MIXED], distance_before, distance_after);
  if (!(later[MIXED] > earlier[MIXED])) begin
    env.error($sformatf("port 1 share after its weight rose from 1 to %0d: expected above %.4f, seen %.4f",
                        NEW_WEIGHT, earlier[MIXED], later[MIXED]));
  end
  if (!(distance_after < distance_before)) begin
    env.error($sformatf("shares after the rewrite: expected closer to the new target shares than %.4f, seen %.4f",
                        distance_before, distance_after));
  end

  // Drain, with a limit
  foreach (streams[i]) streams[i].stop = 1;
  mixed.stop = 1;
  ext_wait_idle(env, HANG, ok);
  if (!ok) env.error($sformatf("bursts not drained within %0d cycles of the streams' stop", HANG));
  foreach (mixed.sent[i]) if (!mixed.sent[i].done || mixed.sent[i].abandoned) unfinished++;
  $display("WEIGHT_REWRITE_ROWS_MIXED_ID port 1 ID 5: %0d bursts (%0d beats), %0d unfinished",
           mixed.sent.size(), mixed.beats, unfinished);
  expect_eq(env, "port 1 bursts of ID 5 unfinished", 0, unfinished);
  test_finish(env);
  expect_eq(env, "port 1 R beats received against read beats requested", mixed.beats,
            env.port[MIXED].r_beats - start_beats[MIXED]);
  foreach (streams[i]) begin
    expect_eq(env, $sformatf("port %0d R beats received against read beats requested", streams[i].port),
              streams[i].beats, env.port[streams[i].port].r_beats - start_beats[streams[i].port]);
  end
endtask
