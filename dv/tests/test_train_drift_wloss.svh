// =============================================================================
// test_train_drift_wloss.svh : drift round cost beside client write streams
// =============================================================================

// =============================================================================
// Block writer
// =============================================================================
// One port writes whole 4 KB blocks without the row hint (AWLEN 63, AWSIZE 6,
// INCR, AWUSER 0, every strobe set), row after row of one VBA, back to row 0
// at row_limit, and keeps a fixed number of bursts waiting on AW beyond
// those the port has accepted. held counts the cycles in which AWVALID is
// high and AWREADY low, so the port waits on the controller.
class train_block_writer;
  int       port;
  bit       pc;
  int       vba;
  int       row;
  int       waiting   = 4;
  int       ids       = 4;
  int       row_limit = 16000;
  bit       stop;
  bit [5:0] next_id;
  longint   bursts;
  longint   held;

  function new(int port, bit pc, int vba, int first_row);
    this.port = port;
    this.pc   = pc;
    this.vba  = vba;
    this.row  = first_row;
  endfunction

  function cou_axi_txn next();
    cou_axi_txn t = new_write(next_id, block_address(pc, vba, 0, row, 0), 63);
    row     = (row + 1 >= row_limit) ? 0 : row + 1;
    next_id = 6'((next_id + 1) % ids);
    bursts++;
    return t;
  endfunction

  function int on_aw(cou_env env);
    return env.port[port].aw_pend.size() + int'(env.port[port].aw_busy);
  endfunction

  task run(cou_env env);
    stop = 0;
    while (!stop) begin
      while (on_aw(env) < waiting) env.port[port].submit(next());
      env.wait_cycles(1);
      if (env.port[port].vif.awvalid === 1'b1 && env.port[port].vif.awready !== 1'b1) held++;
    end
  endtask
endclass

// Client write bursts at the PHY (one data cycle each) and tracking bursts
// of both pseudo-channels, and the cycles each port waited on AW, over one
// window
task automatic train_write_window(cou_env env, train_block_writer writers[4], longint cycles,
                                  output longint writes[2], output longint bursts[2], output longint held[4]);
  longint writes_from[2];
  longint bursts_from[2];
  longint held_from[4];
  for (int pc = 0; pc < 2; pc++) begin
    writes_from[pc] = env.phy[pc].client_writes;
    bursts_from[pc] = env.phy[pc].tracking_bursts;
  end
  for (int p = 0; p < 4; p++) held_from[p] = writers[p].held;
  env.wait_cycles(cycles);
  for (int pc = 0; pc < 2; pc++) begin
    writes[pc] = env.phy[pc].client_writes - writes_from[pc];
    bursts[pc] = env.phy[pc].tracking_bursts - bursts_from[pc];
  end
  for (int p = 0; p < 4; p++) held[p] = writers[p].held - held_from[p];
endtask

// =============================================================================
// train_drift_write_loss
// =============================================================================
// Eyes that hold still. After training, ports 0 and 2 write whole 4 KB
// blocks through consecutive rows of two different random VBAs of 0 to 6 of
// PC0, and ports 1 and 3 do the same on PC1, from random rows below 16000.
// Every port keeps four bursts waiting on AW. No client touches VBA 7, so
// the maintenance row stays open in banks 11 and 15 except where refresh
// closes it.
//
// Windows of twelve refresh intervals (12 x T_REFIPB) with DRIFT_PERIOD 0
// and 1400 (or +WLOSS_PERIOD) take turns, six of each unless +WLOSS_PAIRS
// says otherwise. Window starts are sixteen intervals apart, two whole
// turns of the eight VBAs, so every window holds the same refresh batches.
// DRIFT_PERIOD is written 0 just after a window with tracking and 2800
// cycles before a window with tracking, so each of those windows starts
// after 2800 cycles of tracking. The data cycles a round takes from its
// pseudo-channel are the client write bursts at the PHY lost with tracking
// on, over the rounds of that pseudo-channel in the window, counted from
// the period or from the tracking bursts at the PHY (twelve a round) when
// fewer ran. At the reset period of 2800 the loss must be at most 1% of the
// pseudo-channel's data cycles (28) and at most the charge of a round (27),
// from the interface specification, Bandwidth budget. The spread of the
// windows with tracking off, in the same units, is printed as the noise.
// The loss is measured only against streams that wait on the controller,
// so in every window with tracking off each port must find its AW held
// (AWVALID high, AWREADY low) in at least half the cycles.
//
// Every complete round of the command trace is checked as well.
//
// * Turns. A round forces at most one read-to-write and one write-to-read
//   turn among client bursts of either direction (Bandwidth budget). The
//   turns are counted over the column commands from the one before the
//   round's first access to the one after its last, which are client
//   writes here, so every turn counted is one the round forces. The count
//   from the first access to the last is printed beside it.
// * Write run. The specification says that a write group issued on the
//   open maintenance row goes out in one run, and that a group of four
//   takes four data cycles in a row. This is read as no column command of
//   the pseudo-channel, client or maintenance, between the round's first
//   and last probe write, and the four writes within four consecutive
//   cycles. A group that opens the row itself (an activate of row 16383
//   after the maintenance access before the group) may take five, for the
//   idle data cycle that the Round sequence allows it.
// * Activates. Row 16383 is activated at most once in each of banks 11 and
//   15 after the bank's first access of the round. The Round sequence lets
//   a client miss close the row before the write group, which then opens
//   it again. An activate after a REFPB of the bank, with no client row
//   opened in the bank between, is not counted.
task automatic test_train_drift_write_loss(cou_env env);
  localparam int     INTERVALS    = 12;
  localparam int     SPACING      = 16;
  localparam int     ROW_LIMIT    = 16000;
  localparam longint LEAD         = 2800;
  localparam longint WRITE_SLACK  = 64;
  localparam real    ROUND_CHARGE = 27.0;
  localparam real    HELD_MIN     = 0.5;
  string             label = "TRAIN_DRIFT_WRITE_LOSS";
  train_block_writer writers[4];
  train_round_trace  trace;
  int                vbas[4];
  int                first_rows[4];
  bit                ok;
  longint            cycles;
  longint            interval;
  longint            window;
  longint            next_start;
  int                pairs = 6;
  longint            period = 1400;
  real               rounds;
  longint            off_writes[2][$];
  longint            on_writes[2][$];
  real               phy_rounds[2][$];
  void'($value$plusargs("WLOSS_PAIRS=%d", pairs));
  void'($value$plusargs("WLOSS_PERIOD=%d", period));
  if (pairs < 2) begin
    env.error($sformatf("+WLOSS_PAIRS=%0d: two pairs at least are needed to state the noise", pairs));
    return;
  end

  // Placement
  for (int pc = 0; pc < 2; pc++) begin
    vbas[pc]     = $urandom_range(6);
    vbas[pc + 2] = (vbas[pc] + 1 + $urandom_range(5)) % 7;
  end
  for (int p = 0; p < 4; p++) first_rows[p] = $urandom_range(ROW_LIMIT - 1);

  test_begin(env, 2 * TRAIN_MAX_CYCLES + (2 * pairs + 1) * SPACING * 4157 + 200000);
  env.set_progress_timeout(2 * TRAIN_MAX_CYCLES);
  train_random_board(env);
  train_and_track(env, 2 * TRAIN_MAX_CYCLES, 2.0, ok, cycles);
  if (!ok) return;
  train_check_centers(env, $sformatf("%s, after training", label));
  interval = longint'(env.dram[0].get_timing("T_REFIPB"));
  window   = INTERVALS * interval;
  rounds   = real'(window) / real'(period);
  if (period < TRAIN_QUIET_CYCLES || period > window) begin
    env.error($sformatf("+WLOSS_PERIOD=%0d: expected %0d to %0d", period, TRAIN_QUIET_CYCLES, window));
    return;
  end

  // Streams and the command trace
  trace = new(env, label);
  fork
    trace.run();
  join_none
  for (int p = 0; p < 4; p++) begin
    automatic int q = p;
    writers[p]           = new(p, 1'(p % 2), vbas[p], first_rows[p]);
    writers[p].row_limit = ROW_LIMIT;
    fork
      writers[q].run(env);
    join_none
  end
  env.info($sformatf("%s: ports 0 to 3 write whole 4 KB blocks without the row hint through consecutive rows of PC0 VBA %0d, PC1 VBA %0d, PC0 VBA %0d and PC1 VBA %0d from rows %0d %0d %0d %0d, four bursts waiting on AW, %0d pairs of windows of %0d cycles",
                     label, vbas[0], vbas[1], vbas[2], vbas[3], first_rows[0], first_rows[1], first_rows[2],
                     first_rows[3], pairs, window));

  // Tracker off and on in turn
  reg_write(env, cou_ref_model::REG_DRIFT_PERIOD, 32'd0);
  next_start = env.cycle + SPACING * interval;
  for (int k = 0; k < 2 * pairs; k++) begin
    bit     on = (k % 2 == 1);
    longint writes[2];
    longint bursts[2];
    longint held[4];
    longint lead = 0;
    if (on) begin
      if (next_start - env.cycle < LEAD + WRITE_SLACK) begin
        env.error($sformatf("window %0d: only %0d cycles before its start", k, next_start - env.cycle));
      end
      env.wait_cycles(next_start - LEAD - WRITE_SLACK - env.cycle);
      for (int pc = 0; pc < 2; pc++) env.phy[pc].round_clear_progress();
      reg_write(env, cou_ref_model::REG_DRIFT_PERIOD, 32'(period));
      lead = next_start - env.cycle;
      if (lead < LEAD) begin
        env.error($sformatf("window %0d: tracking on %0d cycles before the window, expected %0d", k, lead, LEAD));
      end
    end else begin
      if (next_start - env.cycle < 2 * TRAIN_QUIET_CYCLES) begin
        env.error($sformatf("window %0d: only %0d cycles to settle before its start", k, next_start - env.cycle));
      end
      env.wait_cycles(TRAIN_QUIET_CYCLES);
      trace.close();
    end
    env.wait_cycles(next_start - env.cycle);
    train_write_window(env, writers, window, writes, bursts, held);
    next_start += SPACING * interval;
    if (on) reg_write(env, cou_ref_model::REG_DRIFT_PERIOD, 32'd0);

    for (int pc = 0; pc < 2; pc++) begin
      real seen = real'(bursts[pc]) / real'(TRAIN_ROUND_BURSTS);
      $display("%s window %0d PC%0d, DRIFT_PERIOD %0d%s: %0d client writes at the PHY, %.4f per cycle, %.2f rounds at the PHY, AW held in %.3f and %.3f of the cycles of ports %0d and %0d",
               label, k, pc, on ? period : 0, on ? $sformatf(" from %0d cycles before", lead) : string'(""),
               writes[pc], real'(writes[pc]) / real'(window), seen, real'(held[pc]) / real'(window),
               real'(held[pc + 2]) / real'(window), pc, pc + 2);
      for (int p = pc; p < 4 && !on; p += 2) begin
        if (real'(held[p]) < HELD_MIN * real'(window)) begin
          env.error($sformatf("%s window %0d: port %0d had its AW held in %.3f of the cycles with the tracker off, below %.1f, so the stream does not wait on the controller and the loss is not measured",
                              label, k, p, real'(held[p]) / real'(window), HELD_MIN));
        end
      end
      if (on) begin
        on_writes[pc].push_back(writes[pc]);
        phy_rounds[pc].push_back(seen);
        if (seen < 1.0) begin
          env.error($sformatf("%s window %0d PC%0d: %.2f rounds at the PHY with DRIFT_PERIOD %0d, expected %.2f",
                              label, k, pc, seen, period, rounds));
        end
      end else begin
        off_writes[pc].push_back(writes[pc]);
        if (bursts[pc] != 0) begin
          env.error($sformatf("%s window %0d PC%0d: %0d tracking bursts with DRIFT_PERIOD 0, expected none", label,
                              k, pc, bursts[pc]));
        end
      end
    end
  end

  for (int p = 0; p < 4; p++) writers[p].stop = 1;
  test_finish(env);
  train_quiesce(env);
  trace.close();
  trace.stop = 1;

  // Loss per round of each pseudo-channel, and the noise
  for (int pc = 0; pc < 2; pc++) begin
    real    off_mean = 0.0;
    real    on_mean = 0.0;
    real    seen_mean = 0.0;
    real    counted;
    real    loss;
    real    noise_off;
    real    noise_on;
    real    share;
    longint off_low = off_writes[pc][0];
    longint off_high = off_writes[pc][0];
    longint on_low = on_writes[pc][0];
    longint on_high = on_writes[pc][0];
    for (int i = 0; i < pairs; i++) begin
      off_mean  += real'(off_writes[pc][i]) / real'(pairs);
      on_mean   += real'(on_writes[pc][i]) / real'(pairs);
      seen_mean += phy_rounds[pc][i] / real'(pairs);
      if (off_writes[pc][i] < off_low) off_low = off_writes[pc][i];
      if (off_writes[pc][i] > off_high) off_high = off_writes[pc][i];
      if (on_writes[pc][i] < on_low) on_low = on_writes[pc][i];
      if (on_writes[pc][i] > on_high) on_high = on_writes[pc][i];
    end
    counted   = (seen_mean < rounds) ? seen_mean : rounds;
    loss      = (off_mean - on_mean) / counted;
    noise_off = real'(off_high - off_low) / counted;
    noise_on  = real'(on_high - on_low) / counted;
    share     = loss / real'(TRAIN_DRIFT_PERIOD);
    $display("%s PC%0d: %.1f data cycles per round (%.3f%% at DRIFT_PERIOD %0d) over %.2f rounds per window, %.2f from the period (%.1f data cycles per round) and %.2f at the PHY, %.4f client writes per cycle off and %.4f on at DRIFT_PERIOD %0d, noise %.1f data cycles per round (%.3f%%) between windows off and %.1f (%.3f%%) between windows on, limit %.0f, charge %.0f",
             label, pc, loss, 100.0 * share, TRAIN_DRIFT_PERIOD, counted, rounds, (off_mean - on_mean) / rounds,
             seen_mean, off_mean / real'(window), on_mean / real'(window), period, noise_off,
             100.0 * noise_off / real'(TRAIN_DRIFT_PERIOD), noise_on, 100.0 * noise_on / real'(TRAIN_DRIFT_PERIOD),
             TRAIN_SHARE_MAX * TRAIN_DRIFT_PERIOD, ROUND_CHARGE);
    if (share > TRAIN_SHARE_MAX) begin
      env.error($sformatf("%s PC%0d: a round takes %.1f data cycles, %.3f%% of DRIFT_PERIOD %0d, above %.0f%%", label,
                          pc, loss, 100.0 * share, TRAIN_DRIFT_PERIOD, 100.0 * TRAIN_SHARE_MAX));
    end
    if (loss > ROUND_CHARGE) begin
      env.error($sformatf("%s PC%0d: a round takes %.1f data cycles, above its charge of %.0f", label, pc, loss,
                          ROUND_CHARGE));
    end
    if (env.phy[pc].client_errors() != 0) begin
      env.error($sformatf("%s PC%0d: %0d client data errors, first at %s", label, pc, env.phy[pc].client_errors(),
                          env.phy[pc].first_client_error));
    end
  end
  trace.report();
  for (int p = 0; p < 4; p++) expect_at_least(env, $sformatf("port %0d bursts written", p), 1, writers[p].bursts);
endtask
