// =============================================================================
// tb_refresh_env.svh : bank timing, schedulers and arbiter around the engine
// =============================================================================

// ===========================================================================
// Environment: DRAM bank timing, column path and row path
// ===========================================================================
// Times are in controller cycles unless named tck.
bit     open         [NUM_BANKS];
bit     row_owned    [NUM_BANKS];
int     ready_at     [NUM_BANKS];
int     pre_ok_at    [NUM_BANKS];
int     idle_at      [NUM_BANKS];
int     rc_at        [NUM_BANKS];
longint ref_end_tck  [NUM_BANKS];
longint last_ref_tck [NUM_BANKS];
longint last_any_ref_tck;
int     col_queued   [NUM_BANKS];
int     col_flight   [NUM_BANKS];
int     row_queued   [NUM_VBAS];
int     row_flight   [NUM_VBAS];
int     arrive_at    [$];
int     arrive_kind  [$];
int     arrive_target[$];
int     next_vba;
int     next_col_at;
int     run_vba;
int     run_end;

// Traffic knobs, per mille per cycle
int     col_rate;
int     row_rate;
int     hot_bank;
int     hot_row_vba;
int     grant_rate;

// Loop bounds are variables so that Verilator does not unroll the
// per-bank loops, which would multiply the build time
int     num_banks;
int     num_vbas;

// Sweep and reference checks
refresh_model model;
int     deadline_cycles;
bit     deadline_check;
int     recovered_at;
bit     row_slot_used;
bit     col_slot_used;
int     sweep_seen;

function automatic void fail(string message);
  errors++;
  $error("cycle %0d: %s", cycle, message);
  if (errors >= MAX_ERRORS) $fatal(1, "too many errors");
endfunction

function automatic bit chance(int per_mille);
  return ($urandom_range(999) < per_mille);
endfunction

function automatic void env_clear_queues();
  for (int b = 0; b < num_banks; b++) begin
    col_queued[b] = 0;
    col_flight[b] = 0;
    row_owned[b]  = 0;
  end
  for (int v = 0; v < num_vbas; v++) begin
    row_queued[v] = 0;
    row_flight[v] = 0;
  end
  arrive_at.delete();
  arrive_kind.delete();
  arrive_target.delete();
  next_vba = NO_VBA;
  run_vba  = NO_VBA;
endfunction

function automatic void env_init();
  for (int b = 0; b < num_banks; b++) begin
    open[b]         = 0;
    ready_at[b]     = 0;
    pre_ok_at[b]    = 0;
    idle_at[b]      = 0;
    rc_at[b]        = 0;
    ref_end_tck[b]  = 0;
    last_ref_tck[b] = 0;
  end
  last_any_ref_tck = -1000;
  env_clear_queues();
endfunction

// Inputs as the schedulers present them: admitted work only
function automatic void drive_status();
  for (int b = 0; b < num_banks; b++) begin
    col_pending[b] = (col_queued[b] != 0);
    bank_open[b]   = open[b];
  end
  for (int v = 0; v < num_vbas; v++) begin
    row_pending[v] = (row_queued[v] != 0) || (next_vba == v) || (run_vba == v);
  end
endfunction

// ---------------------------------------------------------------------------
// Bank commands
// ---------------------------------------------------------------------------
function automatic void do_act(int b);
  open[b]      = 1;
  ready_at[b]  = cycle + ceil_half(int'(timing.t_rcdwr > timing.t_rcdrd ? timing.t_rcdwr
                                                                      : timing.t_rcdrd));
  pre_ok_at[b] = cycle + ceil_half(int'(timing.t_ras));
  rc_at[b]     = cycle + ceil_half(int'(timing.t_rc));
endfunction

function automatic void do_pre(int b);
  open[b]    = 0;
  idle_at[b] = cycle + ceil_half(int'(timing.t_rp));
  if (idle_at[b] < rc_at[b]) idle_at[b] = rc_at[b];
endfunction

function automatic void do_col(int b);
  int recovery;
  col_queued[b]--;
  col_flight[b]--;
  recovery = chance(500) ? ceil_half(int'(timing.wl) + 2 + int'(timing.t_wr))
                         : ceil_half(int'(timing.t_rtp));
  if (pre_ok_at[b] < cycle + recovery) pre_ok_at[b] = cycle + recovery;
endfunction

function automatic bit bank_activatable(int b);
  return !open[b] && (cycle >= idle_at[b]) && (2 * longint'(cycle) >= ref_end_tck[b]);
endfunction

// REFPB legality in a phase of this cycle
function automatic bit ref_legal(int b, int phase);
  longint ts;
  ts = 2 * longint'(cycle) + phase;
  return !open[b] && (cycle >= idle_at[b]) && (ts >= ref_end_tck[b])
      && (ts >= last_any_ref_tck + longint'(timing.t_rrefd));
endfunction

// ---------------------------------------------------------------------------
// Admission, with the lag of the real admission pipeline
// ---------------------------------------------------------------------------
function automatic void admit();
  // Admission opens after the sweep
  if (!swept) begin
    land();
    return;
  end

  // Column arrivals
  if (hot_bank >= 0 && !vba_block[vba_of(hot_bank)] && (row_flight[vba_of(hot_bank)] == 0)
      && (col_flight[hot_bank] < 2)) begin
    col_flight[hot_bank]++;
    arrive_at.push_back(cycle + ADMIT_LAG);
    arrive_kind.push_back(0);
    arrive_target.push_back(hot_bank);
  end
  if (chance(col_rate)) begin
    int b;
    b = $urandom_range(NUM_BANKS - 1);
    if (!vba_block[vba_of(b)] && (row_flight[vba_of(b)] == 0) && (col_flight[b] < MAX_COL_PENDING))
    begin
      col_flight[b]++;
      arrive_at.push_back(cycle + ADMIT_LAG);
      arrive_kind.push_back(0);
      arrive_target.push_back(b);
    end
  end

  // Row arrivals
  for (int pick = 0; pick < 2; pick++) begin
    int v;
    v = (pick == 0) ? hot_row_vba : (chance(row_rate) ? int'($urandom_range(NUM_VBAS - 1)) : -1);
    if (v >= 0 && !vba_block[v] && (col_flight[bank_a_of(v)] == 0)
        && (col_flight[bank_b_of(v)] == 0) && (row_flight[v] < MAX_ROW_PENDING)) begin
      row_flight[v]++;
      arrive_at.push_back(cycle + ADMIT_LAG);
      arrive_kind.push_back(1);
      arrive_target.push_back(v);
    end
  end

  land();
endfunction

function automatic void land();
  while (arrive_at.size() != 0 && arrive_at[0] <= cycle) begin
    if (arrive_kind[0] == 0) col_queued[arrive_target[0]]++;
    else row_queued[arrive_target[0]]++;
    void'(arrive_at.pop_front());
    void'(arrive_kind.pop_front());
    void'(arrive_target.pop_front());
  end
endfunction

// ---------------------------------------------------------------------------
// Row path: one sequence streams, the next may be activated behind it
// ---------------------------------------------------------------------------
function automatic void row_path();
  if (run_vba != NO_VBA && cycle >= run_end) begin
    int recovery;
    recovery = ceil_half(int'(timing.wl) + 2 + int'(timing.t_wr) + int'(timing.t_rp));
    for (int b = 0; b < num_banks; b++) begin
      if (row_owned[b] && vba_of(b) == run_vba) begin
        open[b]      = 0;
        row_owned[b] = 0;
        idle_at[b]   = cycle + recovery;
        if (idle_at[b] < rc_at[b]) idle_at[b] = rc_at[b];
      end
    end
    row_flight[run_vba]--;
    run_vba = NO_VBA;
  end

  if (run_vba == NO_VBA && next_vba != NO_VBA && cycle >= next_col_at) begin
    run_vba  = next_vba;
    run_end  = cycle + SEQUENCE_SLOTS;
    next_vba = NO_VBA;
  end

  // A new sequence starts only on a VBA that is not blocked
  if (next_vba == NO_VBA && !row_slot_used) begin
    for (int k = 0; k < num_vbas; k++) begin
      int v;
      v = (cycle + k) % NUM_VBAS;
      if (row_queued[v] != 0 && !vba_block[v] && v != run_vba
          && bank_activatable(bank_a_of(v)) && bank_activatable(bank_b_of(v))) begin
        row_queued[v]--;
        do_act(bank_a_of(v));
        do_act(bank_b_of(v));
        row_owned[bank_a_of(v)] = 1;
        row_owned[bank_b_of(v)] = 1;
        next_vba      = v;
        next_col_at   = cycle + ceil_half(int'(timing.t_rrds) + int'(timing.t_rcdrd));
        row_slot_used = 1;
        break;
      end
    end
  end
endfunction

// ---------------------------------------------------------------------------
// Column path: open page, close on need, precharge on block
// ---------------------------------------------------------------------------
function automatic void column_path();
  int start;
  start = $urandom_range(NUM_BANKS - 1);
  for (int k = 0; k < num_banks; k++) begin
    int b;
    b = (start + k) % NUM_BANKS;
    if (row_owned[b]) continue;
    if (bank_block[b]) begin
      if (open[b] && cycle >= pre_ok_at[b] && !row_slot_used) begin
        do_pre(b);
        row_slot_used = 1;
      end
    end else if (col_queued[b] != 0) begin
      if (!open[b]) begin
        if (bank_activatable(b) && !row_slot_used) begin
          do_act(b);
          row_slot_used = 1;
        end
      end else if (cycle >= ready_at[b] && !col_slot_used && run_vba == NO_VBA) begin
        do_col(b);
        col_slot_used = 1;
      end
    end else if (open[b] && cycle >= pre_ok_at[b] && !row_slot_used
                 && (bank_need[b] || chance(5))) begin
      do_pre(b);
      row_slot_used = 1;
    end
  end
endfunction

// ---------------------------------------------------------------------------
// Command arbiter: forced refresh first, unforced refresh last
// ---------------------------------------------------------------------------
function automatic int ref_phase();
  int b;
  b = int'(ref_cmd.bank);
  if (ref_legal(b, 0) && chance(700)) return 0;
  if (ref_legal(b, 1)) return 1;
  return -1;
endfunction

function automatic void grant_ref(int phase);
  int b;
  b                     = int'(ref_cmd.bank);
  ref_grant             = 1'b1;
  issued[phase].valid   = 1'b1;
  issued[phase].kind    = CMD_REFPB;
  issued[phase].bank    = ref_cmd.bank;
  last_ref_tck[b]       = 2 * longint'(cycle) + phase;
  last_any_ref_tck      = last_ref_tck[b];
  ref_end_tck[b]        = last_ref_tck[b] + longint'(timing.t_rfcpb);
  row_slot_used         = 1;
endfunction
