// =============================================================================
// test_ext_row_shares.svh : shares at 8/4/2/2 with random row reads
// =============================================================================

// =============================================================================
// shares_8422_rows_random, shares_8422_rows_one_id, shares_8422_mix_random,
// shares_8422_rows_spread, shares_8422_mix_spread
// =============================================================================
// Weights 8/4/2/2. Every port keeps eight reads waiting on AR beyond those
// it has accepted, RREADY always high, and the R beats of each port are
// counted over one 100,000-cycle window after 5,000 cycles. Each share must
// be within 5% (relative) of its target, 0.500, 0.250, 0.125 and 0.125
// (interface specification, Quality of service).
//
// random: RD_row (4 KB aligned, ARLEN 63, ARSIZE 6, INCR, ARUSER 1) to a
// random pseudo-channel, VBA and row, IDs random in 0 to 3.
// one_id: as random, one ID per port, rows alternating between the
// pseudo-channels.
// mix: as random, one RD_row per eight 8-beat column reads (ARLEN 7, ARSIZE
// 6, INCR, ARUSER 0) at a random 512-byte offset of a random 4 KB block, so
// half of the data is in rows.
// rows_spread: as random, with rows drawn from the whole row space.
// mix_spread: as mix, with rows drawn from the whole row space and the IDs
// of the column reads random in 0 to 7.
// cols_only: 8-beat column reads alone, as those of mix_spread.
// mix_drawn: as mix_spread, with each burst an RD_row with probability 1/9
// and every ID random in 0 to 7.
task automatic ext_row_shares(cou_env env, string label, bit one_id, int cols_per_row, bit spread = 0,
                              int col_max_id = 3, bit cols_only = 0, int row_max_id = 3, bit drawn = 0);
  localparam longint WARMUP  = 5000;
  localparam longint WINDOW  = 100000;
  int           weights[4] = '{8, 4, 2, 2};
  ext_row_feed  feeds[$];
  ext_share_log log;
  longint       all_beats = 0;
  longint       start_beats[4];
  longint       start_checked;
  string        ids;
  string        mix;
  test_begin(env, WARMUP + WINDOW + 100000);
  wait_ready(env);

  for (int p = 0; p < 4; p++) begin
    ext_row_feed f = new(p, 1600 + 4 * p);
    reg_write(env, cou_ref_model::REG_QOS_WEIGHT + 12'(4 * p), weights[p]);
    f.waiting      = 8;
    f.alternate_pc = one_id;
    f.fixed_id     = one_id ? p : -1;
    f.cols_per_row = cols_per_row;
    f.spread       = spread;
    f.col_max_id   = col_max_id;
    f.cols_only    = cols_only;
    f.max_id       = row_max_id;
    f.drawn        = drawn;
    if (!spread) f.preload(env);
    feeds.push_back(f);

    // AR stays valid whenever a read waits, and the port decides when to take it
    env.port[p].max_rd_outstanding = 2 * MAX_BURSTS;
    start_beats[p] = env.port[p].r_beats;
  end
  ids   = "random pseudo-channels";
  mix   = "RD_row only";
  if (one_id) ids = "one ID per port and rows alternating between the pseudo-channels";
  if (cols_per_row != 0) mix = $sformatf("one RD_row per %0d 8-beat column reads", cols_per_row);
  if (drawn) mix = $sformatf("each burst an RD_row with probability 1/%0d and otherwise an 8-beat column read",
                             cols_per_row + 1);
  if (cols_only) mix = "8-beat column reads only";
  if (!one_id && !cols_only) ids = {ids, $sformatf(", RD_row IDs random in 0 to %0d", row_max_id)};
  if (!one_id && (cols_only || cols_per_row != 0)) ids = {ids, $sformatf(", column read IDs random in 0 to %0d", col_max_id)};
  if (spread) mix = {mix, ", random rows of the whole row space"};
  env.info($sformatf("%s: weights 8/4/2/2, eight reads waiting on AR per port, %s, %s, one %0d-cycle window after %0d cycles",
                     label, ids, mix, WINDOW, WARMUP));
  ext_start_feeds(env, feeds);
  env.wait_cycles(WARMUP);
  start_checked = test_sb.beats_checked;

  log = new(WINDOW);
  log.run(env, 1);
  void'(ext_check_shares(env, label, log, WINDOW, weights, all_beats));
  $display("%s bandwidth: %.3f R beats per cycle over %0d cycles; RD_row bursts %0d %0d %0d %0d, column bursts %0d %0d %0d %0d (ports 0 to 3)",
           label, real'(all_beats) / real'(WINDOW), WINDOW, feeds[0].row_bursts, feeds[1].row_bursts,
           feeds[2].row_bursts, feeds[3].row_bursts, feeds[0].col_bursts, feeds[1].col_bursts,
           feeds[2].col_bursts, feeds[3].col_bursts);

  ext_stop_feeds(env, feeds, 60000);
  test_finish(env);
  expect_at_least(env, "R beats checked by the scoreboard in the window", all_beats,
                  test_sb.beats_checked - start_checked);
  for (int p = 0; p < 4; p++) begin
    expect_eq(env, $sformatf("port %0d R beats received against read beats requested", p), feeds[p].beats,
              env.port[p].r_beats - start_beats[p]);
  end
endtask

task automatic test_ext_shares_rows_random(cou_env env);
  ext_row_shares(env, "SHARES_8422_ROWS_RANDOM", 0, 0);
endtask

task automatic test_ext_shares_rows_one_id(cou_env env);
  ext_row_shares(env, "SHARES_8422_ROWS_ONE_ID", 1, 0);
endtask

task automatic test_ext_shares_mix_random(cou_env env);
  ext_row_shares(env, "SHARES_8422_MIX_RANDOM", 0, 8);
endtask

task automatic test_ext_shares_rows_spread(cou_env env);
  ext_row_shares(env, "SHARES_8422_ROWS_SPREAD", 0, 0, 1);
endtask

task automatic test_ext_shares_mix_spread(cou_env env);
  ext_row_shares(env, "SHARES_8422_MIX_SPREAD", 0, 8, 1, 7);
endtask
