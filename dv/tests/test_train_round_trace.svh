// =============================================================================
// test_train_round_trace.svh : command checks of each drift round
// =============================================================================

// =============================================================================
// Limits (interface specification, Round sequence and Bandwidth budget)
// =============================================================================
// Maintenance row and its banks, and the accesses of one round
localparam int     TRACE_MAINT_ROW     = 16383;
localparam int     TRACE_BANK_A        = 11;
localparam int     TRACE_BANK_B        = 15;
localparam int     TRACE_ROUND_WRITES  = 4;
localparam int     TRACE_ROUND_READS   = 8;

// Turns of each direction that one round may force
localparam int     TRACE_TURNS_MAX     = 1;

// Activates of row 16383 in one bank after the bank's first access of the
// round. The first group opens the row in each bank, and a client miss can
// close it before the write group, which then opens it again. An activate
// after a REFPB of the bank, with no client row opened in the bank since
// the maintenance row was last open, is not counted, because a forced
// refresh batch precharges the bank whatever hits are queued.
localparam int     TRACE_ACTS_MAX      = 1;

// Cycles from the first to the last write of a group issued on the open row
// (four data cycles in a row), and one idle data cycle more when the group
// opens the row itself
localparam longint TRACE_GROUP_SPAN    = 3;
localparam longint TRACE_OPENED_SPAN   = 4;

// A round whose accesses stop for this long was abandoned by DRIFT_PERIOD = 0
// or began before the trace did, and is dropped
localparam longint TRACE_ROUND_GAP     = 700;

// Failures printed per check and pseudo-channel, and commands kept per round
// for the printout
localparam int     TRACE_REPORTS       = 6;
localparam int     TRACE_SHOWN         = 64;

// =============================================================================
// Events of one round
// =============================================================================
class train_trace_event;
  longint cycle;
  int     phase;
  cmd_e   kind;
  int     bank;
  int     row;
  int     col;
  bit     maint;

  function bit column();
    return kind inside {CMD_RD, CMD_RDA, CMD_WR, CMD_WRA};
  endfunction

  function bit write();
    return kind inside {CMD_WR, CMD_WRA};
  endfunction

  function string text();
    string what = maint ? "maintenance" : "client";
    if (kind == CMD_ACT) return $sformatf("%0d %s ACT bank %0d row %0d", cycle, what, bank, row);
    if (kind == CMD_REFPB) return $sformatf("%0d REFPB bank %0d", cycle, bank);
    return $sformatf("%0d %s %s bank %0d col %0d", cycle, what, kind.name(), bank, col);
  endfunction
endclass

// =============================================================================
// Round trace of both pseudo-channels
// =============================================================================
// Sampled mid-cycle, as the PHY command log is. A column command is a
// maintenance access when it goes to bank 11 or 15 with row 16383 open,
// which the device model holds for the cycles before this one. Client rows
// of these tests stay below 16000, so no client access is counted as one.
// A round is twelve accesses, and its events run from the column command
// before its first access to the column command after its last. Activates
// and REFPB to banks 11 and 15 are kept among them.
class train_round_trace;
  cou_env                env;
  virtual cou_phy_bus_if vif[2];
  string                 label;
  bit                    stop;

  train_trace_event      events[2][$];
  train_trace_event      previous[2];
  int                    accesses[2];
  longint                last_access[2];
  bit                    waiting_after[2];
  bit                    act_since_access[2];
  bit                    opened_before[2];
  train_trace_event      last_act[2];

  // Figures
  longint                rounds[2];
  longint                failed[2];
  longint                dropped[2];
  longint                turn_fails[2];
  longint                run_fails[2];
  longint                act_fails[2];
  longint                count_fails[2];
  int                    worst_turns[2];
  int                    worst_acts[2];
  longint                refresh_opens[2];
  longint                worst_span[2];

  function new(cou_env env, string label);
    this.env   = env;
    this.label = label;
    vif[0]     = env.phy[0].vif;
    vif[1]     = env.phy[1].vif;
  endfunction

  task run();
    stop = 0;
    while (!stop) begin
      @(negedge vif[0].clk);
      for (int pc = 0; pc < 2; pc++) sample(pc, env.cycle);
    end
  endtask

  function bit maint_bank(int bank);
    return bank == TRACE_BANK_A || bank == TRACE_BANK_B;
  endfunction

  // ---------------------------------------------------------------------------
  // Sampling
  // ---------------------------------------------------------------------------
  function void sample(int pc, longint cycle);
    for (int p = 0; p < 2; p++) begin
      train_trace_event e;
      if (vif[pc].cmd_valid[p] !== 1'b1) continue;
      e       = new();
      e.cycle = cycle;
      e.phase = p;
      e.kind  = vif[pc].cmd_kind[p];
      e.bank  = vif[pc].cmd_bank[p];
      e.row   = vif[pc].cmd_row[p];
      e.col   = vif[pc].cmd_col[p];
      if (e.kind == CMD_ACT && maint_bank(e.bank) && e.row == TRACE_MAINT_ROW) begin
        e.maint              = 1;
        act_since_access[pc] = 1;
        last_act[pc]         = e;
        if (accesses[pc] != 0 && !waiting_after[pc]) events[pc].push_back(e);
        continue;
      end
      if (e.kind inside {CMD_ACT, CMD_REFPB} && maint_bank(e.bank)) begin
        if (accesses[pc] != 0 && !waiting_after[pc]) events[pc].push_back(e);
        continue;
      end
      if (!e.column()) continue;
      e.maint = maint_bank(e.bank) && env.phy[pc].dram.open[e.bank] &&
                env.phy[pc].dram.open_row[e.bank] == TRACE_MAINT_ROW;
      column(pc, e);
    end
  endfunction

  function void column(int pc, train_trace_event e);
    if (waiting_after[pc]) begin
      events[pc].push_back(e);
      finish(pc, 1);
    end
    if (e.maint && accesses[pc] != 0 && e.cycle - last_access[pc] > TRACE_ROUND_GAP) drop(pc);
    if (e.maint) begin
      if (accesses[pc] == 0) begin
        events[pc].delete();
        if (previous[pc] != null) events[pc].push_back(previous[pc]);
        if (last_act[pc] != null && last_act[pc].cycle == e.cycle) events[pc].push_back(last_act[pc]);
        opened_before[pc] = act_since_access[pc];
      end
      events[pc].push_back(e);
      accesses[pc]++;
      last_access[pc]      = e.cycle;
      act_since_access[pc] = 0;
      if (accesses[pc] == TRACE_ROUND_WRITES + TRACE_ROUND_READS) waiting_after[pc] = 1;
    end else if (accesses[pc] != 0) begin
      events[pc].push_back(e);
    end
    previous[pc] = e;
  endfunction

  function void drop(int pc);
    if (accesses[pc] != 0) dropped[pc]++;
    accesses[pc]      = 0;
    waiting_after[pc] = 0;
    events[pc].delete();
  endfunction

  // Rounds still open once the tracker has been stopped: a round with all
  // its accesses is checked without the command after it, and a partial
  // round was abandoned
  function void close();
    for (int pc = 0; pc < 2; pc++) begin
      if (waiting_after[pc]) finish(pc, 0);
      else drop(pc);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Checks of one round
  // ---------------------------------------------------------------------------
  function void finish(int pc, bit has_after);
    train_trace_event first = null;
    train_trace_event last = null;
    bit               dir_valid = 0;
    bit               dir_write = 0;
    int               turns_rw = 0;
    int               turns_wr = 0;
    int               inner_rw = 0;
    int               inner_wr = 0;
    int               acts[2] = '{0, 0};
    int               refresh_acts[2] = '{0, 0};
    bit               bank_used[2] = '{0, 0};
    bit               refreshed[2] = '{0, 0};
    bit               client_row[2] = '{0, 0};
    string            act_at = "";
    int               writes = 0;
    int               reads = 0;
    longint           write_first = -1;
    longint           write_last = -1;
    bit               opened = 0;
    bit               act_pending = 0;
    int               others = 0;
    string            other_at = "";
    longint           span;
    longint           span_max;
    bit               bad = 0;
    string            where;

    foreach (events[pc][i]) begin
      train_trace_event e = events[pc][i];
      if (!e.maint || e.kind == CMD_ACT) continue;
      if (first == null) first = e;
      last = e;
    end
    rounds[pc]++;
    where = $sformatf("%s PC%0d round of cycles %0d to %0d", label, pc, first.cycle, last.cycle);

    // Turns, over the whole span and from first to last access
    act_pending = opened_before[pc];
    foreach (events[pc][i]) begin
      train_trace_event e = events[pc][i];
      int               b = (e.bank == TRACE_BANK_B);
      if (e.kind == CMD_REFPB) begin
        refreshed[b] = 1;
        continue;
      end
      if (e.kind == CMD_ACT && !e.maint) begin
        client_row[b] = 1;
        continue;
      end
      if (e.kind == CMD_ACT) begin
        act_pending = 1;
        if (bank_used[b] && refreshed[b] && !client_row[b]) begin
          refresh_acts[b]++;
        end else if (bank_used[b]) begin
          acts[b]++;
          act_at = {act_at, $sformatf(" %0d (bank %0d)", e.cycle, e.bank)};
        end
        refreshed[b]  = 0;
        client_row[b] = 0;
        continue;
      end
      if (dir_valid && e.write() != dir_write) begin
        bit in_round = (e.cycle > first.cycle && e.cycle <= last.cycle);
        if (e.write()) turns_rw++;
        else turns_wr++;
        if (in_round && e.write()) inner_rw++;
        if (in_round && !e.write()) inner_wr++;
      end
      dir_valid = 1;
      dir_write = e.write();

      // Write group
      if (e.maint && e.write()) begin
        writes++;
        if (write_first < 0) begin
          write_first = e.cycle;
          opened = act_pending;
        end else begin
          opened |= act_pending;
        end
        write_last = e.cycle;
      end else if (e.maint) begin
        reads++;
      end
      if (e.maint) begin
        act_pending   = 0;
        bank_used[b]  = 1;
        refreshed[b]  = 0;
        client_row[b] = 0;
      end
    end
    foreach (events[pc][i]) begin
      train_trace_event e = events[pc][i];
      if (!e.column() || write_first < 0) continue;
      if (e.cycle > write_first && e.cycle < write_last && !(e.maint && e.write())) begin
        others++;
        if (others <= 4) other_at = {other_at, $sformatf(" %0d (%s bank %0d)", e.cycle, e.kind.name(), e.bank)};
      end
    end
    span     = write_last - write_first;
    span_max = opened ? TRACE_OPENED_SPAN : TRACE_GROUP_SPAN;

    // Figures
    if (turns_rw > worst_turns[pc]) worst_turns[pc] = turns_rw;
    if (turns_wr > worst_turns[pc]) worst_turns[pc] = turns_wr;
    if (acts[0] > worst_acts[pc]) worst_acts[pc] = acts[0];
    if (acts[1] > worst_acts[pc]) worst_acts[pc] = acts[1];
    refresh_opens[pc] += refresh_acts[0] + refresh_acts[1];
    if (span > worst_span[pc]) worst_span[pc] = span;

    // Verdicts
    if (writes != TRACE_ROUND_WRITES || reads != TRACE_ROUND_READS) begin
      count_fails[pc]++;
      bad = 1;
      if (count_fails[pc] <= TRACE_REPORTS) begin
        env.error($sformatf("%s: %0d maintenance writes and %0d reads, expected %0d and %0d", where, writes, reads,
                            TRACE_ROUND_WRITES, TRACE_ROUND_READS));
      end
    end
    if (turns_rw > TRACE_TURNS_MAX || turns_wr > TRACE_TURNS_MAX) begin
      turn_fails[pc]++;
      bad = 1;
      if (turn_fails[pc] <= TRACE_REPORTS) begin
        env.error($sformatf("%s: %0d read-to-write and %0d write-to-read turns among the column commands from cycle %0d to %s (%0d and %0d from the first access to the last), expected at most %0d of each",
                            where, turns_rw, turns_wr, events[pc][0].cycle,
                            has_after ? $sformatf("cycle %0d", events[pc][$].cycle) : "the end of tracking",
                            inner_rw, inner_wr, TRACE_TURNS_MAX));
      end
    end
    if (others != 0 || span > span_max) begin
      run_fails[pc]++;
      bad = 1;
      if (run_fails[pc] <= TRACE_REPORTS) begin
        env.error($sformatf("%s: probe writes from cycle %0d to %0d (%0d cycles apart, at most %0d%s) with %0d other column commands between them%s",
                            where, write_first, write_last, span, span_max,
                            opened ? string'(", the group opened the row") : string'(" on the open row"), others,
                            (others != 0) ? {", at", other_at} : string'("")));
      end
    end
    if (acts[0] > TRACE_ACTS_MAX || acts[1] > TRACE_ACTS_MAX) begin
      act_fails[pc]++;
      bad = 1;
      if (act_fails[pc] <= TRACE_REPORTS) begin
        env.error($sformatf("%s: row %0d opened again %0d times in bank %0d and %0d in bank %0d after the bank's first access of the round, at%s (%0d and %0d more after a REFPB of the bank), expected at most %0d in each",
                            where, TRACE_MAINT_ROW, acts[0], TRACE_BANK_A, acts[1], TRACE_BANK_B, act_at,
                            refresh_acts[0], refresh_acts[1], TRACE_ACTS_MAX));
      end
    end
    if (bad) failed[pc]++;
    if (bad && failed[pc] <= 2) show(pc);

    accesses[pc]      = 0;
    waiting_after[pc] = 0;
    events[pc].delete();
  endfunction

  function void show(int pc);
    string text = "";
    foreach (events[pc][i]) begin
      if (i == TRACE_SHOWN) begin
        text = {text, $sformatf("\n  ... %0d more", events[pc].size() - TRACE_SHOWN)};
        break;
      end
      text = {text, "\n  ", events[pc][i].text()};
    end
    env.info($sformatf("%s PC%0d: commands of the failing round%s", label, pc, text));
  endfunction

  // ---------------------------------------------------------------------------
  // Summary
  // ---------------------------------------------------------------------------
  function void report();
    for (int pc = 0; pc < 2; pc++) begin
      $display("%s PC%0d rounds: %0d checked, %0d partial dropped, %0d with more than %0d turn of a direction (worst %0d), %0d with the probe writes not in one run (widest %0d cycles), %0d with row %0d opened again more than %0d time in a bank (worst %0d, and %0d openings after a REFPB not counted), %0d with other than %0d writes and %0d reads",
               label, pc, rounds[pc], dropped[pc], turn_fails[pc], TRACE_TURNS_MAX, worst_turns[pc], run_fails[pc],
               worst_span[pc], act_fails[pc], TRACE_MAINT_ROW, TRACE_ACTS_MAX, worst_acts[pc], refresh_opens[pc],
               count_fails[pc], TRACE_ROUND_WRITES, TRACE_ROUND_READS);
      if (rounds[pc] == 0) env.error($sformatf("%s PC%0d: no complete drift round in the command trace", label, pc));
      if (failed[pc] != 0) begin
        env.error($sformatf("%s PC%0d: %0d of %0d rounds failed the command checks (%0d on turns, %0d on the write run, %0d on activates, %0d on access counts)",
                            label, pc, failed[pc], rounds[pc], turn_fails[pc], run_fails[pc], act_fails[pc],
                            count_fails[pc]));
      end
    end
  endfunction
endclass
