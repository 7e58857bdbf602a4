// =============================================================================
// test_adm_lib.svh : helpers of the admission rule tests
// =============================================================================

// Row start bound S at the reset ROW_AGE of 512 (interface specification,
// Latency bounds, Row start)
localparam longint ADM_ROW_START_BOUND = 21128;

// Share tolerance, taken as relative (interface specification, Quality of
// service)
localparam real    ADM_SHARE_TOLERANCE = 0.05;

// =============================================================================
// Row streams on PC0 that keep a record of every burst
// =============================================================================
class adm_stream extends ovd_stream;
  cou_axi_txn sent[$];
  int         first_id;

  function new(int port, int row_base, ovd_tracker track, int first_id = 0);
    super.new(port, row_base, track);
    this.first_id = first_id;
  endfunction

  task run(cou_env env);
    stop = 0;
    while (!stop) begin
      while (env.port[port].busy() < depth) begin
        bit [29:0]  base = block_address(0, pick_vba(), 0, row_base + next_row, 0);
        cou_axi_txn t    = row_read(6'(first_id) + next_id, base);
        next_id  = 6'((next_id + 1) % 8);
        next_row = (next_row + 1) % rows;
        env.port[port].submit(t);
        sent.push_back(t);
        bursts++;
      end
      env.wait_cycles(1);
    end
  endtask
endclass

task automatic adm_start_streams(cou_env env, adm_stream streams[$]);
  foreach (streams[i]) begin
    automatic adm_stream s = streams[i];
    fork
      s.run(env);
    join_none
  end
endtask

// =============================================================================
// Row start check
// =============================================================================
// ACT A of a RD_row on the PHY, or -1. The sequence must fall between the
// burst's AR handshake and its last beat. A stream reuses a row of a VBA only
// after rows submissions, which is more than it keeps in flight, so the match
// is unique.
function automatic longint adm_act_a(cou_env env, cou_axi_txn t);
  cou_cmd_monitor m = env.dram[t.addr[12]].mon;
  foreach (m.seqs[i]) begin
    longint cycle = m.seqs[i].act_a / 2;
    if (m.seqs[i].write || m.seqs[i].vba != int'(t.addr[15:13]) || m.seqs[i].row != int'(t.addr[29:16])) continue;
    if (cycle >= t.accept_cycle && cycle <= t.done_cycle) return cycle;
  end
  return -1;
endfunction

// Every finished RD_row against the row start bound, counted from its AR
// handshake. Admission is never earlier than the handshake and the streaming
// ports keep RREADY high, so the measured wait is at least the one the bound
// covers.
function automatic void adm_check_row_starts(cou_env env, string label, adm_stream streams[$],
                                             output longint worst, output int rows,
                                             output int over);
  worst = 0;
  rows  = 0;
  over  = 0;
  foreach (streams[s]) begin
    foreach (streams[s].sent[i]) begin
      cou_axi_txn t = streams[s].sent[i];
      longint     act;
      if (!t.done || t.abandoned) continue;
      act = adm_act_a(env, t);
      rows++;
      if (act < 0) begin
        env.error($sformatf("%s: no RD_row sequence of %s seen between its AR handshake and its last beat",
                            label, t.sprint()));
        continue;
      end
      if (act - t.accept_cycle > worst) worst = act - t.accept_cycle;
      if (act - t.accept_cycle > ADM_ROW_START_BOUND) begin
        if (over < 10) begin
          env.error($sformatf("%s: %s expected its ACT A within %0d cycles of its AR handshake, seen %0d",
                              label, t.sprint(), ADM_ROW_START_BOUND, act - t.accept_cycle));
        end
        over++;
      end
    end
  end
endfunction

// Every finished 64-byte read against the 600-cycle target, ARVALID to the
// first R beat
function automatic void adm_check_reads(cou_env env, string label, cou_axi_txn reads[$],
                                        output longint worst, output int over);
  worst = 0;
  over  = 0;
  foreach (reads[i]) begin
    longint wait_cycles;
    if (!reads[i].done || reads[i].abandoned) continue;
    wait_cycles = row_read_wait(reads[i]);
    if (wait_cycles > worst) worst = wait_cycles;
    if (wait_cycles > ROW_READ_BOUND) begin
      if (over < 10) begin
        env.error($sformatf("%s: 64-byte read of 0x%08h on port %0d expected its R beat within %0d cycles of ARVALID, seen %0d (AR handshake at +%0d)",
                            label, reads[i].addr, reads[i].port, ROW_READ_BOUND, wait_cycles,
                            reads[i].accept_cycle - reads[i].present_cycle));
      end
      over++;
    end
  end
endfunction

// =============================================================================
// Shares among a subset of the ports
// =============================================================================
// Every window of a share log, with the shares of the ports in the set taken
// among themselves and held to the capped target shares of the set, every
// port of which only reads
function automatic int adm_check_shares(cou_env env, string label, ext_share_log log, longint window,
                                        int weights[4], bit in_set[4], output real worst_error);
  int  length = int'(window / log.step);
  int  failed = 0;
  real targets[4];
  real target_sum = 0.0;
  worst_error = 0.0;
  ext_target_shares(weights, in_set, in_set, targets);
  for (int p = 0; p < 4; p++) begin
    if (!in_set[p]) continue;
    target_sum += targets[p];
    if (targets[p] == 0.0) begin
      env.error($sformatf("%s: port %0d has a target share of 0, against which no relative error is defined", label, p));
      return 1;
    end
  end
  $display("%s target shares among the ports in the set: port0 %.4f port1 %.4f port2 %.4f port3 %.4f", label,
           targets[0], targets[1], targets[2], targets[3]);
  if (target_sum < 1.0 - 1e-9) begin
    env.error($sformatf("%s: target shares of the set sum to %.4f, so shares taken among the set cannot meet them",
                        label, target_sum));
    failed++;
  end
  for (int k = 0; k < log.windows(length); k++) begin
    longint counts[4];
    longint total = 0;
    real    share[4];
    string  line = "";
    log.window(k, length, counts);
    for (int p = 0; p < 4; p++) if (in_set[p]) total += counts[p];
    for (int p = 0; p < 4; p++) share[p] = (total == 0 || !in_set[p]) ? 0.0 : real'(counts[p]) / real'(total);
    $display("%s window %0d (cycles %0d to %0d): port0 %.4f port1 %.4f port2 %.4f port3 %.4f among the ports in the set, %0d R beats of the set, %.3f beats per cycle",
             label, k, log.points[k], log.points[k + length] - 1, share[0], share[1], share[2], share[3],
             total, real'(total) / real'(window));
    if (total == 0) begin
      env.error($sformatf("%s window %0d: expected R beats, seen none", label, k));
      failed++;
      continue;
    end
    for (int p = 0; p < 4; p++) begin
      real relative;
      if (!in_set[p]) continue;
      relative = (share[p] - targets[p]) / targets[p];
      if (relative < 0.0 && -relative > worst_error) worst_error = -relative;
      if (relative > worst_error) worst_error = relative;
      if (relative > ADM_SHARE_TOLERANCE || relative < -ADM_SHARE_TOLERANCE) begin
        line = {line, $sformatf(" port %0d %.4f against %.4f", p, share[p], targets[p])};
      end
    end
    if (line != "") begin
      env.error($sformatf("%s window %0d: shares outside 5%% of the target shares:%s", label, k, line));
      failed++;
    end
  end
  for (int p = 0; p < 4; p++) begin
    if (in_set[p] && log.idle[p] != 0) begin
      env.error($sformatf("%s: port %0d had no read to present on AR in %0d of %0d cycles, so it was not backlogged",
                          label, p, log.idle[p], log.cycles));
      failed++;
    end
  end
  return failed;
endfunction

// =============================================================================
// Passes of queued rows
// =============================================================================
// A row is passed when a row accepted after it has its ACT A first. The count
// is taken at the PHY whether or not the passed row could have started, so it
// is an upper estimate of the passes that the specification counts. together
// is the largest number of rows waiting at one time after their seventh pass.
function automatic void adm_pass_figures(cou_env env, adm_stream streams[$], output int most,
                                         output int at_limit, output int together);
  localparam int PASS_LIMIT = 7;
  cou_axi_txn rows[$];
  longint     act[$];
  longint     reached[$];
  longint     ended[$];
  most     = 0;
  at_limit = 0;
  together = 0;
  foreach (streams[s]) begin
    foreach (streams[s].sent[i]) begin
      longint a;
      if (!streams[s].sent[i].done || streams[s].sent[i].abandoned) continue;
      a = adm_act_a(env, streams[s].sent[i]);
      if (a < 0) continue;
      rows.push_back(streams[s].sent[i]);
      act.push_back(a);
    end
  end
  foreach (rows[r]) begin
    longint passes[$];
    foreach (rows[o]) begin
      if (rows[o].accept_cycle > rows[r].accept_cycle && act[o] < act[r]) passes.push_back(act[o]);
    end
    if (passes.size() > most) most = passes.size();
    if (passes.size() >= PASS_LIMIT) begin
      passes.sort();
      at_limit++;
      reached.push_back(passes[PASS_LIMIT - 1]);
      ended.push_back(act[r]);
    end
  end
  foreach (reached[i]) begin
    int n = 0;
    foreach (reached[j]) if (reached[j] <= reached[i] && ended[j] > reached[i]) n++;
    if (n > together) together = n;
  end
endfunction
