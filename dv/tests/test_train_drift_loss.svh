// =============================================================================
// test_train_drift_loss.svh : data cycles of a drift round under a read stream
// =============================================================================

// =============================================================================
// Limits (interface specification, Bandwidth budget)
// =============================================================================
// Charge of one round at the reset timings, in data cycles of its
// pseudo-channel, and the 1% of the reset DRIFT_PERIOD
localparam real    TRAIN_ROUND_CHARGE = 27.0;
localparam real    TRAIN_ROUND_LIMIT  = TRAIN_SHARE_MAX * TRAIN_DRIFT_PERIOD;

// Windows of twelve refresh batch intervals (2 x tREFIpb, 4157 cycles), so
// that every window holds the same refresh work
localparam longint TRAIN_LOSS_WINDOW  = 12 * 4157;
localparam longint TRAIN_LOSS_PERIOD  = 1400;
localparam longint TRAIN_LOSS_SETTLE  = 3000;

// =============================================================================
// Block reader
// =============================================================================
// One port reading whole 4 KB blocks as 64 column reads (no row hint)
// through consecutive rows of one VBA, with a fixed number of bursts
// waiting on AR.
class train_block_reader;
  int       port;
  bit       pc;
  int       vba;
  int       row_base;
  int       rows;
  int       waiting = 4;
  int       next_row;
  bit [5:0] next_id;
  bit       stop;

  function new(int port, bit pc, int vba, int row_base, int rows);
    this.port     = port;
    this.pc       = pc;
    this.vba      = vba;
    this.row_base = row_base;
    this.rows     = rows;
  endfunction

  function void preload(cou_env env);
    for (int r = 0; r < rows; r++) ext_preload_row(env, pc, vba, row_base + r);
  endfunction

  task run(cou_env env);
    stop = 0;
    while (!stop) begin
      while (env.port[port].ar_pend.size() < waiting) begin
        env.port[port].submit(new_read(next_id, block_address(pc, vba, 0, row_base + next_row, 0), 63, 6, 2'b01, 0));
        next_row = (next_row + 1) % rows;
        next_id  = 6'((next_id + 1) % 8);
      end
      env.wait_cycles(1);
    end
  endtask
endclass

// R beats of all four ports over one window, and the drift rounds of both
// pseudo-channels, counted by their probe writes at the PHY. A round can
// outlast a short period, so rounds are counted rather than taken from the
// period.
task automatic train_loss_window(cou_env env, output longint beats, output real rounds);
  longint start = 0;
  longint writes = 0;
  for (int p = 0; p < 4; p++) start += env.port[p].r_beats;
  for (int pc = 0; pc < 2; pc++) writes -= env.phy[pc].probe_writes;
  env.wait_cycles(TRAIN_LOSS_WINDOW);
  beats = -start;
  for (int p = 0; p < 4; p++) beats += env.port[p].r_beats;
  for (int pc = 0; pc < 2; pc++) writes += env.phy[pc].probe_writes;
  rounds = real'(writes) / real'(NUM_PROBE_SETS);
endtask

// Probe write groups at the PHY. The streams only read, so every WR is a
// probe write, and the writes of one round lie within a few hundred cycles
// of each other while rounds are at least a period apart. A group whose four
// writes alternate between banks 11 and 15 and issue as one run takes four
// consecutive cycles.
function automatic void train_loss_write_groups(ext_cmd_log log, int pc, output int groups, output int spread,
                                                output longint first_spread);
  longint start = -1;
  longint last = -1;
  int     writes = 0;
  groups       = 0;
  spread       = 0;
  first_spread = -1;
  for (int i = 0; i <= log.cmds.size(); i++) begin
    bit is_write = 0;
    if (i < log.cmds.size()) begin
      is_write = (log.cmds[i].pc == pc) && (log.cmds[i].kind inside {CMD_WR, CMD_WRA});
      if (!is_write) continue;
    end
    if (i == log.cmds.size() || (last >= 0 && log.cmds[i].cycle - last > TRAIN_LOSS_PERIOD / 2)) begin
      if (writes == NUM_PROBE_SETS) begin
        groups++;
        if (last - start != NUM_PROBE_SETS - 1) begin
          spread++;
          if (first_spread < 0) first_spread = start;
        end
      end
      writes = 0;
      start  = -1;
    end
    if (i == log.cmds.size()) break;
    if (start < 0) start = log.cmds[i].cycle;
    last = log.cmds[i].cycle;
    writes++;
  end
endfunction

// =============================================================================
// train_drift_read_loss
// =============================================================================
// Eyes that hold still, and ports 0 and 2 reading blocks of VBAs 2 and 5 of
// PC0 while ports 1 and 3 do the same on PC1. In train_drift_read_loss_random
// each port takes a random VBA and first row instead, the two ports of a
// pseudo-channel on different VBAs. The R beats of windows with
// DRIFT_PERIOD 0 and 1400 are compared, and the difference is scaled to the
// data cycles that one round takes from its pseudo-channel, over the rounds
// that both pseudo-channels made in the windows with tracking on. That loss
// must meet 1% of the reset DRIFT_PERIOD and the charge of a round. With
// VBAs 2 and 5 no client touches the banks of VBA 7, so every probe write
// group must also take four consecutive cycles.
task automatic train_drift_read_loss_run(cou_env env, string what, bit random_vbas);
  train_block_reader readers[4];
  ext_cmd_log        log;
  bit                ok;
  longint            cycles;
  longint            off_beats;
  longint            on_beats;
  longint            off_total = 0;
  longint            on_total = 0;
  real               off_rounds;
  real               on_rounds;
  real               rounds_total = 0;
  int                pairs = 2;
  int                vbas[4] = '{2, 2, 5, 5};
  int                row_bases[4] = '{300, 316, 332, 348};
  real               loss;
  void'($value$plusargs("LOSS_PAIRS=%d", pairs));
  if (random_vbas) begin
    for (int p = 0; p < 2; p++) begin
      vbas[p]     = $urandom_range(7);
      vbas[p + 2] = (vbas[p] + 1 + $urandom_range(6)) % 8;
    end
    for (int p = 0; p < 4; p++) row_bases[p] = 20 * p + $urandom_range(16000 - 80);
  end
  env.info($sformatf("%s: PC0 ports 0 and 2 on VBAs %0d and %0d, PC1 ports 1 and 3 on VBAs %0d and %0d, first rows %0d %0d %0d %0d",
                     what, vbas[0], vbas[2], vbas[1], vbas[3], row_bases[0], row_bases[1], row_bases[2], row_bases[3]));
  test_begin(env, 400000 + 2 * pairs * (TRAIN_LOSS_WINDOW + TRAIN_LOSS_SETTLE));
  train_random_board(env);
  train_and_track(env, 2 * TRAIN_MAX_CYCLES, 2.0, ok, cycles);
  if (!ok) return;

  for (int p = 0; p < 4; p++) begin
    readers[p] = new(p, 1'(p % 2), vbas[p], row_bases[p], 16);
    readers[p].preload(env);
  end
  log        = new(env);
  log.record = 0;
  fork
    readers[0].run(env);
    readers[1].run(env);
    readers[2].run(env);
    readers[3].run(env);
    log.run();
  join_none

  // Windows off and on in turn
  for (int i = 0; i < pairs; i++) begin
    reg_write(env, cou_ref_model::REG_DRIFT_PERIOD, 32'd0);
    env.wait_cycles(TRAIN_LOSS_SETTLE);
    train_loss_window(env, off_beats, off_rounds);
    reg_write(env, cou_ref_model::REG_DRIFT_PERIOD, 32'(TRAIN_LOSS_PERIOD));
    env.wait_cycles(TRAIN_LOSS_SETTLE);
    log.record = 1;
    train_loss_window(env, on_beats, on_rounds);
    log.record = 0;
    env.info($sformatf("%s pair %0d: %0d R beats with tracking off, %0d with DRIFT_PERIOD %0d and %.2f rounds on the two pseudo-channels, over %0d cycles",
                       what, i, off_beats, on_beats, TRAIN_LOSS_PERIOD, on_rounds, TRAIN_LOSS_WINDOW));
    if (off_rounds != 0) env.error($sformatf("pair %0d: %.2f drift rounds with DRIFT_PERIOD 0", i, off_rounds));
    off_total += off_beats;
    on_total += on_beats;
    rounds_total += on_rounds;
  end
  for (int p = 0; p < 4; p++) readers[p].stop = 1;

  // Beats lost over the rounds of both pseudo-channels
  if (rounds_total < 1.0) begin
    env.error("no drift round in the windows with tracking on, so the loss cannot be measured");
    rounds_total = 1.0;
  end
  loss = real'(off_total - on_total) / rounds_total;
  $display("TRAIN_DRIFT_READ_LOSS %s: %.1f data cycles per round, %.3f%% of each pseudo-channel at DRIFT_PERIOD %0d, %.2f rounds per pseudo-channel in %0d cycles, tracking off %.4f R beats per cycle, on %.4f, charge %.0f, limit %.0f",
           what, loss, 100.0 * loss / real'(TRAIN_DRIFT_PERIOD), TRAIN_DRIFT_PERIOD, rounds_total / 2.0,
           pairs * TRAIN_LOSS_WINDOW,
           real'(off_total) / real'(pairs * TRAIN_LOSS_WINDOW), real'(on_total) / real'(pairs * TRAIN_LOSS_WINDOW),
           TRAIN_ROUND_CHARGE, TRAIN_ROUND_LIMIT);
  if (real'(off_total) < 1.9 * real'(pairs * TRAIN_LOSS_WINDOW)) begin
    env.error($sformatf("tracking off: %.4f R beats per cycle, so the stream does not saturate both pseudo-channels",
                        real'(off_total) / real'(pairs * TRAIN_LOSS_WINDOW)));
  end
  if (loss > TRAIN_ROUND_LIMIT) begin
    env.error($sformatf("a round takes %.1f data cycles, %.3f%% of DRIFT_PERIOD %0d, above 1%%", loss,
                        100.0 * loss / real'(TRAIN_DRIFT_PERIOD), TRAIN_DRIFT_PERIOD));
  end
  if (loss > TRAIN_ROUND_CHARGE + 1.0) begin
    env.error($sformatf("a round takes %.1f data cycles, more than its charge of %.0f and one cycle of measurement",
                        loss, TRAIN_ROUND_CHARGE));
  end
  for (int pc = 0; pc < 2; pc++) begin
    int     groups;
    int     spread;
    longint first_spread;
    train_loss_write_groups(log, pc, groups, spread, first_spread);
    $display("TRAIN_DRIFT_READ_LOSS %s pc %0d: %0d probe write groups of four, %0d not in four consecutive cycles (first at cycle %0d)",
             what, pc, groups, spread, first_spread);
    if (groups == 0) env.error($sformatf("pc %0d: no probe write group seen", pc));
    if (!random_vbas && spread != 0) begin
      env.error($sformatf("pc %0d: %0d of %0d probe write groups not in four consecutive cycles, first starting at cycle %0d",
                          pc, spread, groups, first_spread));
    end
    if (env.phy[pc].client_errors() != 0) begin
      env.error($sformatf("pc %0d: %0d client data errors, first at %s", pc, env.phy[pc].client_errors(),
                          env.phy[pc].first_client_error));
    end
    if (env.phy[pc].probe_reads == 0 || env.phy[pc].probe_writes == 0) begin
      env.error($sformatf("pc %0d: no probe reads or writes in the windows with tracking on", pc));
    end
  end
  test_finish(env);
  train_quiesce(env);
endtask

task automatic test_train_drift_read_loss(cou_env env);
  train_drift_read_loss_run(env, "train_drift_read_loss", 0);
endtask

task automatic test_train_drift_read_loss_random(cou_env env);
  train_drift_read_loss_run(env, "train_drift_read_loss_random", 1);
endtask
