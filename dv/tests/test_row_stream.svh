// =============================================================================
// test_row_stream.svh : row streaming utilization and refresh overhead
// =============================================================================

// Four ports read consecutive 4 KB blocks with the row hint, so both
// pseudo-channels and every VBA are streamed
task automatic row_stream_start(cou_env env, ref row_stream streams[$]);
  for (int p = 0; p < 4; p++) begin
    row_stream s = new(p, 400 + 4 * p);
    s.preload(env);
    streams.push_back(s);
  end
  row_start_streams(env, streams);
endtask

// Utilization over a window, with the row sequences it held
task automatic row_stream_window(cou_env env, string label, longint cycles, output row_delta d);
  row_snap a = new(env);
  row_snap b;
  env.wait_cycles(cycles);
  b = new(env);
  d = new(a, b);
  for (int pc = 0; pc < 2; pc++) env.info($sformatf("%s: %s", label, d.text(pc)));
endtask

// Sequences must be back to back at tCCDS and the stream made of sequences
function automatic void row_stream_shape(cou_env env, string label, row_delta d);
  for (int pc = 0; pc < 2; pc++) begin
    expect_at_least(env, $sformatf("%s: RD_row sequences on PC%0d", label, pc), 1, d.seqs_rd[pc]);
    expect_eq(env, $sformatf("%s: PC%0d sequences with a column spacing above tCCDS", label, pc), 0,
              d.spaced[pc]);
    expect_eq(env, $sformatf("%s: PC%0d incomplete sequences", label, pc), 0, d.broken[pc]);
  end
endfunction

function automatic void row_expect_util(cou_env env, string label, real util);
  if (util < ROW_UTIL_TARGET) begin
    env.error($sformatf("%s: data-bus utilization expected at least %.1f%%, seen %.2f%%", label,
                        100.0 * ROW_UTIL_TARGET, 100.0 * util));
  end
endfunction

// =============================================================================
// row_stream_util: reset timings, refresh off
// =============================================================================
task automatic test_row_stream_util(cou_env env);
  localparam longint WARMUP = 5000;
  localparam longint WINDOW = 40000;
  row_stream streams[$];
  row_delta  d;
  test_begin(env, WARMUP + WINDOW + 60000);
  wait_ready(env);

  // Refresh off keeps the whole test inside the device's refresh deadline
  row_refresh_enable(env, 0);
  row_stream_start(env, streams);
  env.wait_cycles(WARMUP);
  row_stream_window(env, "reset timings, refresh off", WINDOW, d);
  $display("ROW_STREAM_UTIL reset timings, refresh off: data-bus utilization %.2f%% over %0d cycles (%0d + %0d column commands, %0d RD_row sequences), target at least %.0f%%",
           100.0 * d.utilization(), WINDOW, d.col_cmds[0], d.col_cmds[1], d.seqs_rd[0] + d.seqs_rd[1],
           100.0 * ROW_UTIL_TARGET);
  row_stream_shape(env, "reset timings, refresh off", d);
  row_expect_util(env, "reset timings, refresh off", d.utilization());
  expect_eq(env, "REFPB with refresh off", 0, d.refs[0] + d.refs[1]);
  row_stop_streams(env, streams);
  test_finish(env);
endtask

// =============================================================================
// row_stream_odd: odd tRRDS, tRCDRD and tRREFD, refresh on
// =============================================================================
task automatic test_row_stream_odd(cou_env env);
  localparam longint WARMUP = 5000;
  localparam longint WINDOW = 40000;
  row_stream streams[$];
  row_delta  d;
  int        rrds  = 5;
  int        rcdrd = 17;
  int        rrefd = 11;
  test_begin(env, WARMUP + WINDOW + 60000);
  wait_ready(env);
  env.program_timing("T_RRDS", rrds);
  env.program_timing("T_RCDRD", rcdrd);
  env.program_timing("T_RREFD", rrefd);

  row_stream_start(env, streams);
  env.wait_cycles(WARMUP);
  row_stream_window(env, "odd timings, refresh on", WINDOW, d);
  $display("ROW_STREAM_ODD tRRDS %0d tRCDRD %0d tRREFD %0d tCK, refresh on: data-bus utilization %.2f%% over %0d cycles, %0d RD_row sequences, %0d with a column gap, %0d REFPB",
           rrds, rcdrd, rrefd, 100.0 * d.utilization(), WINDOW, d.seqs_rd[0] + d.seqs_rd[1],
           d.spaced[0] + d.spaced[1], d.refs[0] + d.refs[1]);
  row_stream_shape(env, "odd timings", d);
  for (int pc = 0; pc < 2; pc++) begin
    expect_at_least(env, $sformatf("REFPB on PC%0d over %0d cycles with refresh on", pc, WINDOW), 2,
                    d.refs[pc]);
  end
  row_stop_streams(env, streams);
  test_finish(env);
endtask

// =============================================================================
// row_stream_refresh: 90% with refresh on, and the refresh overhead
// =============================================================================
// Overhead is the share of data-bus cycles lost with refresh on against the
// same stream with refresh off: 1 - U(on) / U(off). The refresh-off window
// comes last and is kept short, so every bank stays inside the device's
// refresh deadline without refresh.
task automatic test_row_stream_refresh(cou_env env);
  localparam longint WARMUP     = 5000;
  localparam longint ON_WINDOW  = 100000;
  localparam longint SETTLE     = 2000;
  localparam longint OFF_WINDOW = 24000;
  row_stream streams[$];
  row_delta  on;
  row_delta  off;
  real       overhead;
  longint    refipb;
  test_begin(env, WARMUP + ON_WINDOW + SETTLE + OFF_WINDOW + 60000);
  wait_ready(env);
  refipb = env.dram[0].get_timing("T_REFIPB");

  row_stream_start(env, streams);
  env.wait_cycles(WARMUP);
  row_stream_window(env, "refresh on", ON_WINDOW, on);
  row_refresh_enable(env, 0);
  env.wait_cycles(SETTLE);
  row_stream_window(env, "refresh off", OFF_WINDOW, off);
  overhead = (off.utilization() == 0.0) ? 1.0 : 1.0 - on.utilization() / off.utilization();

  $display("ROW_STREAM_REFRESH refresh on: data-bus utilization %.2f%% over %0d cycles (%.1f x tREFIpb, %0d REFPB), target at least %.0f%%",
           100.0 * on.utilization(), ON_WINDOW, 2.0 * real'(ON_WINDOW) / real'(refipb),
           on.refs[0] + on.refs[1], 100.0 * ROW_UTIL_TARGET);
  $display("ROW_STREAM_REFRESH refresh overhead: %.2f%% of data-bus cycles lost (%.2f%% with refresh on over %0d cycles, %.2f%% with refresh off over %0d cycles), target at most %.1f%%",
           100.0 * overhead, 100.0 * on.utilization(), ON_WINDOW, 100.0 * off.utilization(), OFF_WINDOW,
           100.0 * ROW_OVERHEAD_TARGET);
  row_stream_shape(env, "refresh on", on);
  row_expect_util(env, "refresh on", on.utilization());
  if (overhead > ROW_OVERHEAD_TARGET) begin
    env.error($sformatf("refresh overhead: expected at most %.1f%%, seen %.2f%%", 100.0 * ROW_OVERHEAD_TARGET,
                        100.0 * overhead));
  end

  // Batches every 2 x tREFIpb per pseudo-channel, two REFPB each
  for (int pc = 0; pc < 2; pc++) begin
    longint batches = ON_WINDOW / refipb;
    expect_at_least(env, $sformatf("REFPB on PC%0d over the refresh-on window", pc), 2 * (batches - 1),
                    on.refs[pc]);
  end
  expect_eq(env, "REFPB in the refresh-off window", 0, off.refs[0] + off.refs[1]);
  row_stop_streams(env, streams);
  test_finish(env);
endtask
