// =============================================================================
// test_adm_claims.svh : 64-byte reads against queued rows of other ports
// =============================================================================

// Row streams of ports 0, 1 and 3 on PC0 with a tracker of their queued rows
function automatic void adm_claim_setup(cou_env env, int stream_row, int miss_row, int pair_pct,
                                        int depth, output ovd_tracker track,
                                        output adm_stream streams[$]);
  int ports[3] = '{0, 1, 3};
  for (int vba = 0; vba < 8; vba++) begin
    for (int r = 0; r < 8; r++) begin
      foreach (ports[i]) ext_preload_row(env, 0, vba, stream_row + 10 * i + r);
    end
    ext_preload_row(env, 0, vba, miss_row);
  end
  track = new(stream_row, stream_row + 29);
  track.streamers  = '{0, 1, 3};
  track.victim_vba = -1;
  env.add_observer(track);
  foreach (ports[i]) begin
    adm_stream s = new(ports[i], stream_row + 10 * i, track, 8 * i);
    s.rows     = 8;
    s.depth    = depth;
    s.pair_pct = pair_pct;
    streams.push_back(s);
  end
endfunction

// =============================================================================
// row_claims_four_deep
// =============================================================================
// Ports 0, 1 and 3 (weights 8, 4 and 2) stream RD_row to PC0 and pair their
// rows on a VBA. Port 2 (weight 2) waits until four VBAs of PC0 each hold two
// queued rows and then queues four 64-byte reads at once, one to each of those
// VBAs, on four IDs. Every 64-byte read must have its R beat within 600 cycles
// of ARVALID, and every streamed RD_row must start within the row start bound
// of the interface specification (Latency bounds).
task automatic test_adm_row_claims_four_deep(cou_env env);
  localparam int     READER     = 2;
  localparam int     STREAM_ROW = 1520;
  localparam int     MISS_ROW   = 1560;
  localparam longint HANG       = 20000;
  localparam longint FIND_LIMIT = 4000;
  int           weights[4] = '{8, 4, 2, 2};
  int           rounds     = 40;
  ovd_tracker   track;
  adm_stream    streams[$];
  cou_axi_txn   reads[$];
  longint       read_worst;
  int           read_over;
  longint       row_worst;
  int           row_count;
  int           row_over;
  int           done_rounds = 0;
  int           missed = 0;
  longint       row_beats = 0;
  bit           ok;
  void'($value$plusargs("ROUNDS=%d", rounds));
  test_begin(env, rounds * (FIND_LIMIT + HANG / 4) + 100000);
  wait_ready(env);
  for (int p = 0; p < 4; p++) reg_write(env, cou_ref_model::REG_QOS_WEIGHT + 12'(4 * p), weights[p]);
  adm_claim_setup(env, STREAM_ROW, MISS_ROW, 100, 4, track, streams);
  fork
    track.run(env);
  join_none
  adm_start_streams(env, streams);
  env.wait_cycles(2000);

  for (int k = 0; k < rounds && env.errors() == 0; k++) begin
    int         found[$];
    longint     start = env.cycle;
    cou_axi_txn batch[$];

    // Four VBAs with two queued rows, none just accepted
    do begin
      found.delete();
      for (int vba = 0; vba < 8; vba++) begin
        if (track.queued(vba) >= 2 && env.cycle - track.last_accept[vba] >= ovd_claimer::ADMIT_CYCLES) begin
          found.push_back(vba);
        end
      end
      if (found.size() < 4) env.wait_cycles(1);
    end while (found.size() < 4 && env.cycle - start < FIND_LIMIT);
    if (found.size() < 4) begin
      missed++;
      continue;
    end
    found.shuffle();
    for (int i = 0; i < 4; i++) begin
      bit [29:0]  addr = block_address(0, found[i], 1'($urandom_range(1)), MISS_ROW, $urandom_range(31));
      cou_axi_txn r    = new_read(6'(32 + i), addr, 0);
      track.claimers_on[found[i]]++;
      env.port[READER].submit(r);
      batch.push_back(r);
    end
    foreach (batch[i]) begin
      ext_wait_done(env, batch[i], HANG, ok);
      if (!ok) begin
        env.error($sformatf("round %0d: 64-byte read of 0x%08h without its R beat after %0d cycles", k,
                            batch[i].addr, HANG));
        break;
      end
    end
    foreach (batch[i]) begin
      track.claimers_on[batch[i].addr[15:13]]--;
      reads.push_back(batch[i]);
    end
    done_rounds++;
    env.wait_cycles($urandom_range(300));
  end

  foreach (streams[i]) streams[i].stop = 1;
  ext_wait_idle(env, 40000, ok);
  if (!ok) env.error("streams not drained within 40000 cycles of their stop");
  adm_check_reads(env, "ROW_CLAIMS_FOUR_DEEP", reads, read_worst, read_over);
  adm_check_row_starts(env, "ROW_CLAIMS_FOUR_DEEP", streams, row_worst, row_count, row_over);
  foreach (streams[i]) row_beats += 64 * streams[i].bursts;
  $display("ROW_CLAIMS_FOUR_DEEP four 64-byte reads of a weight-2 port queued at once to four PC0 VBAs with two queued rows each, %0d rounds (%0d without four such VBAs within %0d cycles): worst %0d cycles from ARVALID to the R beat, %0d of %0d reads over %0d; %0d RD_row streamed, worst %0d cycles from the AR handshake to ACT A, %0d over the row start bound %0d",
           done_rounds, missed, FIND_LIMIT, read_worst, read_over, reads.size(), ROW_READ_BOUND, row_count,
           row_worst, row_over, ADM_ROW_START_BOUND);
  if (read_over != 0) env.error($sformatf("%0d of %0d 64-byte reads over %0d cycles, worst %0d", read_over, reads.size(),
                                          ROW_READ_BOUND, read_worst));
  if (row_over != 0) env.error($sformatf("%0d of %0d RD_row over the row start bound, worst %0d", row_over, row_count,
                                         row_worst));
  test_finish(env);
  expect_at_least(env, "rounds with four claimed VBAs", rounds / 2, done_rounds);
  expect_at_least(env, "R beats checked by the scoreboard", row_beats + reads.size(), test_sb.beats_checked);
endtask

// =============================================================================
// row_aged_pattern
// =============================================================================
// Ports 0, 1 and 3 (weights 8, 4 and 1) stream RD_row to PC0, so the lighter
// ports' rows are passed by weight. Port 2 (weight 2) reads one 64-byte block
// every 70 cycles from the VBA of the youngest queued streamed row, which
// keeps putting column work ahead of the rows of a VBA just joined by a row,
// so that several rows reach their pass limit together. Every 64-byte read
// must have its R beat within 600 cycles of ARVALID and every streamed RD_row
// must start within the row start bound.
task automatic test_adm_row_aged_pattern(cou_env env);
  localparam int     READER     = 2;
  localparam int     STREAM_ROW = 1580;
  localparam int     MISS_ROW   = 1620;
  localparam int     GAP        = 70;
  localparam longint HANG       = 20000;
  int           weights[4] = '{8, 4, 2, 1};
  int           reads_wanted = 400;
  ovd_tracker   track;
  adm_stream    streams[$];
  cou_axi_txn   reads[$];
  longint       read_worst;
  int           read_over;
  longint       row_worst;
  int           row_count;
  int           row_over;
  int           to_youngest = 0;
  int           most_passes;
  int           at_limit;
  int           together;
  longint       row_beats = 0;
  bit           ok;
  void'($value$plusargs("READS=%d", reads_wanted));
  test_begin(env, reads_wanted * GAP + HANG + 100000);
  wait_ready(env);
  for (int p = 0; p < 4; p++) reg_write(env, cou_ref_model::REG_QOS_WEIGHT + 12'(4 * p), weights[p]);
  adm_claim_setup(env, STREAM_ROW, MISS_ROW, 50, 4, track, streams);
  fork
    track.run(env);
  join_none
  adm_start_streams(env, streams);
  env.wait_cycles(2000);

  for (int k = 0; k < reads_wanted && env.errors() == 0; k++) begin
    int         youngest = -1;
    longint     latest   = -1;
    bit [29:0]  addr;
    cou_axi_txn r;
    for (int vba = 0; vba < 8; vba++) begin
      if (track.queued(vba) > 0 && track.last_accept[vba] > latest) begin
        youngest = vba;
        latest   = track.last_accept[vba];
      end
    end
    if (youngest >= 0) to_youngest++;
    else youngest = $urandom_range(7);
    addr = block_address(0, youngest, 1'($urandom_range(1)), MISS_ROW, $urandom_range(31));
    r    = new_read(6'(32 + k % 8), addr, 0);
    env.port[READER].submit(r);
    reads.push_back(r);
    env.wait_cycles(GAP);
    foreach (reads[i]) begin
      if (!reads[i].done && reads[i].present_cycle >= 0 && env.cycle - reads[i].present_cycle > HANG) begin
        env.error($sformatf("64-byte read of 0x%08h without its R beat after %0d cycles", reads[i].addr, HANG));
        break;
      end
    end
  end

  foreach (streams[i]) streams[i].stop = 1;
  ext_wait_idle(env, 40000, ok);
  if (!ok) env.error("streams and reads not drained within 40000 cycles of their stop");
  adm_check_reads(env, "ROW_AGED_PATTERN", reads, read_worst, read_over);
  adm_check_row_starts(env, "ROW_AGED_PATTERN", streams, row_worst, row_count, row_over);
  foreach (streams[i]) row_beats += 64 * streams[i].bursts;
  adm_pass_figures(env, streams, most_passes, at_limit, together);
  $display("ROW_AGED_PATTERN rows passed by younger rows, counted at the PHY: at most %0d passes of one row, %0d rows passed seven times or more, at most %0d of them waiting at once",
           most_passes, at_limit, together);
  $display("ROW_AGED_PATTERN 64-byte reads of a weight-2 port every %0d cycles to the VBA of the youngest queued row (%0d of %0d reads found one) beside RD_row of weights 8, 4 and 1 on PC0: worst %0d cycles from ARVALID to the R beat, %0d over %0d; %0d RD_row streamed, worst %0d cycles from the AR handshake to ACT A, %0d over the row start bound %0d",
           GAP, to_youngest, reads.size(), read_worst, read_over, ROW_READ_BOUND, row_count, row_worst,
           row_over, ADM_ROW_START_BOUND);
  if (read_over != 0) env.error($sformatf("%0d of %0d 64-byte reads over %0d cycles, worst %0d", read_over, reads.size(),
                                          ROW_READ_BOUND, read_worst));
  if (row_over != 0) env.error($sformatf("%0d of %0d RD_row over the row start bound, worst %0d", row_over, row_count,
                                         row_worst));
  test_finish(env);
  expect_at_least(env, "reads to the VBA of the youngest queued row", reads_wanted / 2, to_youngest);
  expect_at_least(env, "R beats checked by the scoreboard", row_beats + reads.size(), test_sb.beats_checked);
endtask
