-- =============================================================================
-- col_sched.m : column scheduler pipeline, cycle level
-- =============================================================================

-- ---------------------------------------------------------------------------
-- Constants
-- ---------------------------------------------------------------------------

const
  READ_ENTRIES   : 3;
  WRITE_ENTRIES  : 2;
  SLOTS          : 5;
  BANKS          : 2;
  ROWS           : 2;
  TARGETS        : 3;
  REQUESTS       : 4;
  T_RCD          : 2;
  T_RP           : 2;
  T_CCD          : 2;
  HIT_CAP        : 2;
  WRITE_HIGH     : 2;
  WRITE_LOW      : 1;
  WRITE_AGE_CAP  : 24;
  MISS_CYCLES    : 12;
  AGE_BOUND      : MISS_CYCLES * (2 * REQUESTS - 1);
  CLOSE_BY_MODE  : true;    -- false gives the close rule without the fix
  URGENT_READS   : true;    -- false lets a drain stall behind a read
  WITHDRAW_STALE : true;    -- false holds an offer the bank state has passed

-- ---------------------------------------------------------------------------
-- Types
-- ---------------------------------------------------------------------------

type
  slot_t    : 0..SLOTS-1;
  bank_t    : 0..BANKS-1;
  row_t     : 0..ROWS-1;
  target_t  : 0..TARGETS-1;
  order_t   : 0..SLOTS;
  value_t   : 0..REQUESTS;
  age_t     : 0..AGE_BOUND;
  count_t   : 0..REQUESTS;
  command_t : enum { RD, WR, ACT, PRE };
  input_t   : enum { IDLE, READ, WRITE };

  entry_t : record
    target : target_t;
    order  : order_t;
    value  : value_t;      -- write data, or the data a read must return
    age    : age_t;
  end;

  pick_t : record
    slot    : slot_t;
    epoch   : boolean;
    command : command_t;
  end;

  tracker_t : record
    open     : array [bank_t] of boolean;
    row      : array [bank_t] of row_t;
    rcd_wait : array [bank_t] of 0..T_RCD-1;
    rp_wait  : array [bank_t] of 0..T_RP-1;
    ccd_wait : 0..T_CCD-1;
  end;

-- ---------------------------------------------------------------------------
-- State
-- ---------------------------------------------------------------------------

var
  valid     : array [slot_t] of boolean;
  entry     : array [slot_t] of entry_t;
  epoch     : array [slot_t] of boolean;
  drain     : boolean;
  hits      : array [bank_t] of 0..HIT_CAP;
  turn      : array [bank_t] of boolean;   -- true when writes have the turn
  candidate : array [bank_t] of pick_t;
  col_offer : pick_t;
  row_offer : pick_t;
  tracker   : tracker_t;
  seen      : tracker_t;

  -- device model and reference, independent of the tracker
  dram_open : array [bank_t] of boolean;
  dram_row  : array [bank_t] of row_t;
  since_act : array [bank_t] of 0..T_RCD;
  since_pre : array [bank_t] of 0..T_RP;
  since_col : 0..T_CCD;
  memory    : array [target_t] of value_t;
  shadow    : array [target_t] of value_t;
  admitted  : count_t;
  issued    : count_t;

-- ---------------------------------------------------------------------------
-- Address map
-- ---------------------------------------------------------------------------

-- Target 0 and 1 are two rows of bank 0, target 2 is row 0 of bank 1.
function bank_of(t : target_t) : bank_t;
begin
  return t = 2 ? 1 : 0;
end;

function row_of(t : target_t) : row_t;
begin
  return t = 1 ? 1 : 0;
end;

function is_read(s : slot_t) : boolean;
begin
  return s < READ_ENTRIES;
end;

function column_command(s : slot_t) : command_t;
begin
  return is_read(s) ? RD : WR;
end;

function slot_bank(s : slot_t) : bank_t;
begin
  return bank_of(entry[s].target);
end;

function slot_row(s : slot_t) : row_t;
begin
  return row_of(entry[s].target);
end;

-- ---------------------------------------------------------------------------
-- Queue conditions
-- ---------------------------------------------------------------------------

function older(a : slot_t; b : slot_t) : boolean;
begin
  return entry[a].order < entry[b].order;
end;

function hazard(s : slot_t) : boolean;
begin
  return exists f : slot_t do
           valid[f] & f != s & entry[f].target = entry[s].target &
           older(f, s) & (!is_read(f) | !is_read(s))
         end;
end;

-- An entry is urgent when an entry of the other direction waits on it by a
-- hazard. Urgent writes go out in read mode and urgent reads in write mode.
-- A write past the write age cap is urgent as well.
function urgent(s : slot_t) : boolean;
begin
  return (!is_read(s) & entry[s].age >= WRITE_AGE_CAP) |
         exists f : slot_t do
           valid[f] & is_read(f) != is_read(s) &
           entry[f].target = entry[s].target & older(s, f)
         end;
end;

function read_issuable() : boolean;
begin
  return exists s : slot_t do valid[s] & is_read(s) & !hazard(s) end;
end;

function write_count() : count_t;
var n : count_t;
begin
  n := 0;
  for s : slot_t do
    if valid[s] & !is_read(s) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function write_mode() : boolean;
begin
  return drain | (write_count() > 0 & !read_issuable());
end;

function offered(s : slot_t) : boolean;
begin
  return (!isundefined(col_offer.slot) & col_offer.slot = s) |
         (!isundefined(row_offer.slot) & row_offer.slot = s);
end;

function mode_allows(s : slot_t) : boolean;
begin
  if is_read(s) then
    return !write_mode() | (URGENT_READS & urgent(s));
  else
    return write_mode() | urgent(s);
  endif;
end;

function eligible(s : slot_t) : boolean;
begin
  return valid[s] & !offered(s) & !hazard(s) & mode_allows(s);
end;

-- A hit that the current mode cannot issue does not keep the row open, or a
-- drain behind a read hit on the same bank never ends. An offered hit always
-- keeps it open.
function keeps_open(s : slot_t; b : bank_t) : boolean;
begin
  return valid[s] & slot_bank(s) = b & slot_row(s) = seen.row[b] &
         (!CLOSE_BY_MODE | offered(s) | mode_allows(s));
end;

-- ---------------------------------------------------------------------------
-- Stage 1: one candidate per bank, on the tracker state one cycle old
-- ---------------------------------------------------------------------------

procedure pick(var p : pick_t; s : slot_t; c : command_t);
begin
  p.slot := s;
  p.epoch := epoch[s];
  p.command := c;
end;

-- The oldest eligible entry of the direction that a bank serves: the one
-- direction with an eligible entry there, or the one whose turn it is when
-- both have one.
function served(b : bank_t) : order_t;
var
  first_read  : order_t;
  first_write : order_t;
begin
  first_read := SLOTS;
  first_write := SLOTS;
  for s : slot_t do
    if eligible(s) & slot_bank(s) = b then
      if is_read(s) then
        if first_read = SLOTS then first_read := s;
        elsif older(s, first_read) then first_read := s; endif;
      else
        if first_write = SLOTS then first_write := s;
        elsif older(s, first_write) then first_write := s; endif;
      endif;
    endif;
  endfor;
  if first_read != SLOTS & (first_write = SLOTS | !turn[b]) then
    return first_read;
  endif;
  return first_write;
end;

-- The served direction's oldest entry misses the open row
function miss_waits(b : bank_t) : boolean;
var s : order_t;
begin
  s := served(b);
  return seen.open[b] & s != SLOTS & slot_row(s) != seen.row[b];
end;

procedure stage1(b : bank_t; var p : pick_t);
var
  hit      : order_t;
  serve    : order_t;
  capped   : boolean;
  queued   : boolean;
begin
  undefine p;
  hit := SLOTS;
  serve := served(b);

  if serve = SLOTS then
    return;
  endif;

  if !seen.open[b] then
    pick(p, serve, ACT);
    return;
  endif;

  for s : slot_t do
    if eligible(s) & slot_bank(s) = b & slot_row(s) = seen.row[b] then
      if hit = SLOTS then hit := s; elsif older(s, hit) then hit := s; endif;
    endif;
  endfor;

  capped := hit != SLOTS & miss_waits(b) & hits[b] = HIT_CAP;
  if hit != SLOTS & !capped then
    pick(p, hit, column_command(hit));
    return;
  endif;

  -- close only when no queued request hits the open row, or at the cap
  queued := exists s : slot_t do keeps_open(s, b) end;
  if !queued | capped then
    if queued then
      cover "hit cap closes a bank over queued hits" true;
    endif;
    pick(p, serve, PRE);
  endif;
end;

-- ---------------------------------------------------------------------------
-- Stage 2: one column and one row command across banks
-- ---------------------------------------------------------------------------

function seen_ready(p : pick_t) : boolean;
var b : bank_t;
begin
  b := slot_bank(p.slot);
  switch p.command
  case RD, WR:
    return seen.open[b] & seen.row[b] = slot_row(p.slot) &
           seen.rcd_wait[b] = 0 & seen.ccd_wait = 0;
  case ACT:
    return !seen.open[b] & seen.rp_wait[b] = 0;
  case PRE:
    return seen.open[b];
  endswitch;
end;

procedure stage2(column : boolean; var p : pick_t);
var best : order_t;
begin
  undefine p;
  best := SLOTS;
  for b : bank_t do
    if !isundefined(candidate[b].slot) then
      assert valid[candidate[b].slot] &
             epoch[candidate[b].slot] = candidate[b].epoch
        "candidate names a retired entry";
      if ((candidate[b].command = RD | candidate[b].command = WR) = column) &
         !offered(candidate[b].slot) & seen_ready(candidate[b]) then
        if best = SLOTS then
          best := candidate[b].slot;
          p := candidate[b];
        elsif older(candidate[b].slot, best) then
          best := candidate[b].slot;
          p := candidate[b];
        endif;
      endif;
    endif;
  endfor;
end;

-- ---------------------------------------------------------------------------
-- Command arbiter re-check on the current state
-- ---------------------------------------------------------------------------

function legal(p : pick_t) : boolean;
var b : bank_t;
begin
  b := slot_bank(p.slot);
  switch p.command
  case RD, WR:
    return tracker.open[b] & tracker.row[b] = slot_row(p.slot) &
           tracker.rcd_wait[b] = 0 & tracker.ccd_wait = 0;
  case ACT:
    return !tracker.open[b] & tracker.rp_wait[b] = 0;
  case PRE:
    return tracker.open[b];
  endswitch;
end;

-- The offer was picked on state one cycle old. When the bank has since moved
-- to a state in which the command can never become legal, holding it would
-- block its own entry for good, so the offer is withdrawn and the entry goes
-- back to selection.
function stale(p : pick_t) : boolean;
var b : bank_t;
begin
  b := slot_bank(p.slot);
  switch p.command
  case RD, WR:
    return !tracker.open[b] | tracker.row[b] != slot_row(p.slot);
  case ACT:
    return tracker.open[b];
  case PRE:
    return !tracker.open[b];
  endswitch;
end;

-- ---------------------------------------------------------------------------
-- Device model checks
-- ---------------------------------------------------------------------------

procedure dram_column(s : slot_t);
var b : bank_t;
begin
  b := slot_bank(s);
  assert dram_open[b] "column command to a closed bank";
  assert dram_row[b] = slot_row(s) "column command to the wrong row";
  assert since_act[b] = T_RCD "tRCD violated";
  assert since_col = T_CCD "tCCD violated";
  since_col := 0;
  if is_read(s) then
    assert memory[entry[s].target] = entry[s].value
      "read data differs from the last write admitted before it";
  else
    memory[entry[s].target] := entry[s].value;
  endif;
end;

procedure dram_row_command(c : command_t; b : bank_t; r : row_t);
begin
  if c = ACT then
    assert !dram_open[b] "ACT to an open bank";
    assert since_pre[b] = T_RP "tRP violated";
    dram_open[b] := true;
    dram_row[b] := r;
    since_act[b] := 0;
  else
    assert dram_open[b] "PRE to a closed bank";
    dram_open[b] := false;
    undefine dram_row[b];
    since_pre[b] := 0;
  endif;
end;

procedure dram_tick();
begin
  for b : bank_t do
    if since_act[b] < T_RCD then since_act[b] := since_act[b] + 1; endif;
    if since_pre[b] < T_RP then since_pre[b] := since_pre[b] + 1; endif;
  endfor;
  if since_col < T_CCD then since_col := since_col + 1; endif;
end;

-- ---------------------------------------------------------------------------
-- Order bookkeeping
-- ---------------------------------------------------------------------------

procedure compact_order();
var rank : order_t;
begin
  for s : slot_t do
    if valid[s] then
      rank := 0;
      for f : slot_t do
        if valid[f] & f != s & older(f, s) then
          rank := rank + 1;
        endif;
      endfor;
      entry[s].order := rank;
    endif;
  endfor;
end;

function free_slot(read : boolean) : order_t;
begin
  for s : slot_t do
    if !valid[s] & is_read(s) = read then
      return s;
    endif;
  endfor;
  return SLOTS;
end;

-- ---------------------------------------------------------------------------
-- One controller cycle
-- ---------------------------------------------------------------------------

procedure cycle(kind : input_t; t : target_t);
var
  next_candidate : array [bank_t] of pick_t;
  next_col       : pick_t;
  next_row       : pick_t;
  col_issued     : boolean;
  row_issued     : boolean;
  col_withdrawn  : boolean;
  row_withdrawn  : boolean;
  mode_write     : boolean;
  col_bank       : bank_t;
  retire         : order_t;
  s              : order_t;
  b              : bank_t;
  old_tracker    : tracker_t;
begin
  -- stages on the registers at the start of the cycle
  for c : bank_t do
    stage1(c, next_candidate[c]);
  endfor;
  stage2(true, next_col);
  stage2(false, next_row);

  old_tracker := tracker;
  mode_write := write_mode();
  if drain then
    cover "write drain by watermark" true;
  endif;
  col_issued := false;
  row_issued := false;
  col_withdrawn := false;
  row_withdrawn := false;
  retire := SLOTS;

  -- column command
  if !isundefined(col_offer.slot) then
    s := col_offer.slot;
    assert valid[s] & epoch[s] = col_offer.epoch "offer names a retired entry";
    if legal(col_offer) then
      if !is_read(s) & !mode_write then
        cover "forced write in read mode" true;
      endif;
      if is_read(s) & mode_write then
        cover "forced read in write mode" true;
      endif;
      col_bank := slot_bank(s);
      dram_column(s);
      if miss_waits(col_bank) & hits[col_bank] < HIT_CAP then
        hits[col_bank] := hits[col_bank] + 1;
      endif;
      if is_read(s) = !turn[col_bank] then
        turn[col_bank] := !turn[col_bank];
      endif;
      tracker.ccd_wait := T_CCD - 1;
      col_issued := true;
      retire := s;
      issued := issued + 1;
    elsif WITHDRAW_STALE & stale(col_offer) then
      cover "stale column offer withdrawn" true;
      col_withdrawn := true;
    else
      cover "column offer held on an interval" true;
    endif;
  endif;

  -- row command, never to the bank of this cycle's column command
  if !isundefined(row_offer.slot) then
    s := row_offer.slot;
    assert valid[s] & epoch[s] = row_offer.epoch "offer names a retired entry";
    b := slot_bank(s);
    if legal(row_offer) & !(col_issued & col_bank = b) then
      dram_row_command(row_offer.command, b, slot_row(s));
      if row_offer.command = ACT then
        tracker.open[b] := true;
        tracker.row[b] := slot_row(s);
        tracker.rcd_wait[b] := T_RCD - 1;
      else
        tracker.open[b] := false;
        undefine tracker.row[b];
        tracker.rp_wait[b] := T_RP - 1;
        hits[b] := 0;
      endif;
      row_issued := true;
    elsif WITHDRAW_STALE & stale(row_offer) then
      cover "stale row offer withdrawn" true;
      row_withdrawn := true;
    elsif legal(row_offer) then
      cover "PRE held behind a column command to its bank" true;
    endif;
  endif;

  -- interval counters
  for c : bank_t do
    if !(row_issued & c = b & row_offer.command = ACT) &
       old_tracker.rcd_wait[c] > 0 then
      tracker.rcd_wait[c] := old_tracker.rcd_wait[c] - 1;
    endif;
    if !(row_issued & c = b & row_offer.command = PRE) &
       old_tracker.rp_wait[c] > 0 then
      tracker.rp_wait[c] := old_tracker.rp_wait[c] - 1;
    endif;
  endfor;
  if !col_issued & old_tracker.ccd_wait > 0 then
    tracker.ccd_wait := old_tracker.ccd_wait - 1;
  endif;
  dram_tick();
  seen := old_tracker;

  -- offer registers
  if col_issued | col_withdrawn then undefine col_offer; endif;
  if row_issued | row_withdrawn then undefine row_offer; endif;
  if isundefined(col_offer.slot) & !isundefined(next_col.slot) then
    col_offer := next_col;
  endif;
  if isundefined(row_offer.slot) & !isundefined(next_row.slot) then
    row_offer := next_row;
  endif;
  candidate := next_candidate;

  -- retire the issued entry
  if retire != SLOTS then
    valid[retire] := false;
    undefine entry[retire];
  endif;

  -- ageing
  for f : slot_t do
    if valid[f] then
      assert entry[f].age < AGE_BOUND "request older than the age bound";
      entry[f].age := entry[f].age + 1;
    endif;
  endfor;

  -- admission
  if kind != IDLE then
    s := free_slot(kind = READ);
    if exists f : slot_t do
         valid[f] & f != s & entry[f].target = t & !is_read(f)
       end then
      cover "request admitted behind a write to its address" true;
    endif;
    if kind = WRITE & exists f : slot_t do
         valid[f] & f != s & entry[f].target = t & is_read(f)
       end then
      cover "write admitted behind a read of its address" true;
    endif;
    valid[s] := true;
    epoch[s] := !epoch[s];
    entry[s].target := t;
    entry[s].order := SLOTS;
    entry[s].age := 0;
    admitted := admitted + 1;
    if kind = WRITE then
      shadow[t] := admitted;
    endif;
    entry[s].value := shadow[t];
  endif;
  compact_order();
  if free_slot(true) = SLOTS then
    cover "read queue full" true;
  endif;
  if free_slot(false) = SLOTS then
    cover "write queue full" true;
  endif;

  -- watermarks
  if write_count() >= WRITE_HIGH then
    drain := true;
  elsif write_count() <= WRITE_LOW then
    drain := false;
  endif;
end;

-- ---------------------------------------------------------------------------
-- Rules
-- ---------------------------------------------------------------------------

ruleset kind : input_t; t : target_t do
  rule "cycle"
    kind = IDLE & t = 0 |
    kind != IDLE & admitted < REQUESTS & free_slot(kind = READ) != SLOTS
  ==>
  begin
    cycle(kind, t);
  end;
end;

-- ---------------------------------------------------------------------------
-- Start state
-- ---------------------------------------------------------------------------

startstate "reset"
begin
  for s : slot_t do
    valid[s] := false;
    epoch[s] := false;
  endfor;
  undefine entry;
  drain := false;
  undefine candidate;
  undefine col_offer;
  undefine row_offer;
  for b : bank_t do
    hits[b] := 0;
    turn[b] := false;
    tracker.open[b] := false;
    tracker.rcd_wait[b] := 0;
    tracker.rp_wait[b] := 0;
    dram_open[b] := false;
    since_act[b] := T_RCD;
    since_pre[b] := T_RP;
  endfor;
  undefine tracker.row;
  tracker.ccd_wait := 0;
  seen := tracker;
  undefine dram_row;
  since_col := T_CCD;
  for t : target_t do
    memory[t] := 0;
    shadow[t] := 0;
  endfor;
  admitted := 0;
  issued := 0;
end;

-- ---------------------------------------------------------------------------
-- Properties
-- ---------------------------------------------------------------------------

invariant "each admitted request issued once"
  issued <= admitted &
  admitted - issued =
    (valid[0] ? 1 : 0) + (valid[1] ? 1 : 0) + (valid[2] ? 1 : 0) +
    (valid[3] ? 1 : 0) + (valid[4] ? 1 : 0);

invariant "tracker matches the device"
  forall b : bank_t do
    tracker.open[b] = dram_open[b] &
    (tracker.open[b] -> tracker.row[b] = dram_row[b])
  end;
