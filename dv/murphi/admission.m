-- =============================================================================
-- admission.m : read admission, return reservation and VBA ownership
-- =============================================================================

-- ---------------------------------------------------------------------------
-- Constants
-- ---------------------------------------------------------------------------

const
  ORDER_ACROSS_PCS  : true;   -- false admits in order per pseudo-channel only
  UNCHOSEN_FREE     : true;   -- false gives admitted rows the VBA (old rule)
  TOKEN_NEEDS_SPACE : true;   -- false gives the token to rows without space
  HEAD_BLOCKS_CHOICE: true;   -- false chooses rows over a waiting column head
  STUCK_ROW_PASSED  : true;   -- false keeps admission order behind such rows
  TOKEN_YIELDS      : true;   -- false lets the token pass over a column head
  PARK_LEAVES_ENTRY : true;   -- false lets a row that cannot reserve fill the queue
  STALL             : true;   -- port 1 may hold RREADY low for good
  TRAINING          : true;
  PORTS             : 2;
  REQUESTS          : 4;
  SCENARIOS         : 5;
  PCS               : 2;
  VBAS              : 2;
  ROW_SLOTS         : 2;      -- return slots of a RD_row
  CAPACITY          : 4;      -- return slots of a port in one pseudo-channel
  ROW_ENTRIES       : 2;
  COL_ENTRIES       : 2;
  ROWS_PER_VBA      : 2;
  CHOSEN_MAX        : 2;
  READ_ROW_WAITS    : 2;      -- sequences chosen over a column head
  MAINT_PC          : 0;
  MAINT_VBA         : 1;

-- ---------------------------------------------------------------------------
-- Types
-- ---------------------------------------------------------------------------

type
  port_t     : 0..PORTS-1;
  index_t    : 0..REQUESTS-1;
  count_t    : 0..REQUESTS;
  pc_t       : 0..PCS-1;
  vba_t      : 0..VBAS-1;
  scenario_t : 0..SCENARIOS-1;
  piece_t    : 0..2;
  slots_t    : 0..CAPACITY;
  rank_t     : 0..PORTS*REQUESTS;
  passes_t   : 0..PORTS*REQUESTS;
  kind_t     : enum { COL, ROW };
  stage_t    : enum { QUEUED, ADMITTED, CHOSEN, RETURNED, DONE };
  train_t    : enum { TRAIN_IDLE, TRAIN_DRAIN, TRAIN_MAINT, TRAIN_OVER };
  maint_t    : enum { MAINT_NONE, MAINT_QUEUED, MAINT_PENDING, MAINT_DONE };

  -- A column read is one or two 64-byte pieces of one burst, a row read
  -- returns ROW_SLOTS beats.
  request_t : record
    kind     : kind_t;
    pc       : pc_t;
    vba      : vba_t;
    pieces   : piece_t;
    stage    : stage_t;
    admitted : piece_t;
    issued   : piece_t;
    sent     : piece_t;
    rank     : rank_t;
    passes   : passes_t;
  end;

  holder_t : record
    held  : boolean;
    port  : port_t;
    index : index_t;
  end;

-- ---------------------------------------------------------------------------
-- State
-- ---------------------------------------------------------------------------

var
  request : array [port_t] of array [index_t] of request_t;
  used    : array [port_t] of count_t;
  token   : array [pc_t] of holder_t;
  stalled : array [port_t] of boolean;
  train   : train_t;
  maint   : maint_t;
  loaded  : scenario_t;

  -- Counts kept beside the requests to keep the guards cheap
  held    : array [port_t] of array [pc_t] of slots_t;
  waiting : array [pc_t] of array [vba_t] of 0..ROWS_PER_VBA;
  owned   : array [pc_t] of array [vba_t] of 0..CHOSEN_MAX;
  columns : array [pc_t] of array [vba_t] of 0..COL_ENTRIES;

-- ---------------------------------------------------------------------------
-- Request helpers
-- ---------------------------------------------------------------------------

function live(p : port_t; i : index_t) : boolean;
begin
  return i < used[p] & request[p][i].stage != DONE;
end;

function at(p : port_t; i : index_t; s : stage_t) : boolean;
begin
  return i < used[p] & request[p][i].stage = s;
end;

function is_row(p : port_t; i : index_t) : boolean;
begin
  return request[p][i].kind = ROW;
end;

-- First request of a port with pieces still to admit, in AR order or, with
-- ORDER_ACROSS_PCS false, in AR order of its pseudo-channel only.
function head_of(p : port_t; c : pc_t) : count_t;
begin
  for i : index_t do
    if at(p, i, QUEUED) then
      if ORDER_ACROSS_PCS | request[p][i].pc = c then
        return i;
      endif;
    endif;
  endfor;
  return REQUESTS;
end;

function is_head(p : port_t; i : index_t) : boolean;
begin
  return head_of(p, request[p][i].pc) = i;
end;

-- Return slots reserved by a port in a pseudo-channel: a column piece from
-- its admission, a row from its choice, each until its beat is sent.
function recount_reserved(p : port_t; c : pc_t) : slots_t;
var n : 0..PORTS*REQUESTS*2;
begin
  n := 0;
  for i : index_t do
    if live(p, i) & request[p][i].pc = c then
      if request[p][i].kind = COL then
        n := n + request[p][i].admitted - request[p][i].sent;
      elsif request[p][i].stage = CHOSEN | request[p][i].stage = RETURNED then
        n := n + ROW_SLOTS - request[p][i].sent;
      endif;
    endif;
  endfor;
  assert n <= CAPACITY "return slots reserved beyond the capacity";
  return n;
end;

function free_slots(p : port_t; c : pc_t) : slots_t;
begin
  return CAPACITY - held[p][c];
end;

-- Oldest admitted row of a port in a pseudo-channel that has not reserved
function unreserved_row(p : port_t; c : pc_t) : count_t;
begin
  for i : index_t do
    if at(p, i, ADMITTED) & is_row(p, i) & request[p][i].pc = c then
      return i;
    endif;
  endfor;
  return REQUESTS;
end;

function unreserved_rows(p : port_t; c : pc_t) : count_t;
var n : count_t;
begin
  n := 0;
  for i : index_t do
    if at(p, i, ADMITTED) & is_row(p, i) & request[p][i].pc = c then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function can_reserve_row(p : port_t; i : index_t) : boolean;
begin
  return unreserved_row(p, request[p][i].pc) = i &
         free_slots(p, request[p][i].pc) >= ROW_SLOTS;
end;

-- A row head whose port could not reserve for it and for every older row of
-- the port that has not started
function head_parks(p : port_t; c : pc_t) : boolean;
begin
  return ROW_SLOTS * (unreserved_rows(p, c) + 1) > free_slots(p, c);
end;

-- ---------------------------------------------------------------------------
-- Back-end occupancy
-- ---------------------------------------------------------------------------

function pending_columns(c : pc_t; v : vba_t) : boolean;
begin
  return columns[c][v] > 0 |
         (maint = MAINT_PENDING & c = MAINT_PC & v = MAINT_VBA);
end;

function column_entries(c : pc_t) : 0..COL_ENTRIES*VBAS;
var n : 0..COL_ENTRIES*VBAS;
begin
  n := 0;
  for v : vba_t do
    n := n + columns[c][v];
  endfor;
  return n;
end;

function recount_columns(c : pc_t; v : vba_t) : 0..PORTS*REQUESTS*2;
var n : 0..PORTS*REQUESTS*2;
begin
  n := 0;
  for p : port_t do
    for i : index_t do
      if live(p, i) & request[p][i].kind = COL & request[p][i].pc = c &
         request[p][i].vba = v then
        n := n + request[p][i].admitted - request[p][i].issued;
      endif;
    endfor;
  endfor;
  return n;
end;

function recount_rows(c : pc_t; v : vba_t; s : stage_t) : count_t;
var n : 0..PORTS*REQUESTS;
begin
  n := 0;
  for p : port_t do
    for i : index_t do
      if at(p, i, s) & is_row(p, i) & request[p][i].pc = c & request[p][i].vba = v then
        n := n + 1;
      endif;
    endfor;
  endfor;
  return n;
end;

function rows_in(c : pc_t; v : vba_t; s : stage_t) : count_t;
begin
  if s = ADMITTED then
    return waiting[c][v];
  elsif s = CHOSEN then
    return owned[c][v];
  else
    return recount_rows(c, v, s);
  endif;
end;

function rows_pending(c : pc_t; v : vba_t) : count_t;
begin
  return waiting[c][v] + owned[c][v];
end;

function row_entries(c : pc_t) : 0..PORTS*REQUESTS;
var n : 0..PORTS*REQUESTS;
begin
  n := 0;
  for v : vba_t do
    n := n + rows_pending(c, v);
  endfor;
  return n;
end;

function chosen_rows(c : pc_t) : 0..PORTS*REQUESTS;
var n : 0..PORTS*REQUESTS;
begin
  n := 0;
  for v : vba_t do
    n := n + rows_in(c, v, CHOSEN);
  endfor;
  return n;
end;

-- The row path owns a VBA from the choice of a sequence to its last column.
-- With UNCHOSEN_FREE false an admitted row holds it too.
function row_owned(c : pc_t; v : vba_t) : boolean;
begin
  if UNCHOSEN_FREE then
    return rows_in(c, v, CHOSEN) > 0;
  else
    return rows_pending(c, v) > 0;
  endif;
end;

function token_on(c : pc_t; v : vba_t) : boolean;
begin
  return token[c].held &
         request[token[c].port][token[c].index].vba = v;
end;

-- A column head that only the row path keeps from admission
function rows_hold(p : port_t; i : index_t) : boolean;
var c : pc_t;
begin
  if !at(p, i, QUEUED) then
    return false;
  endif;
  c := request[p][i].pc;
  return request[p][i].kind = COL & is_head(p, i) &
         unreserved_row(p, c) = REQUESTS & free_slots(p, c) >= 1 &
         column_entries(c) < COL_ENTRIES;
end;

function column_head_waits(c : pc_t; v : vba_t) : boolean;
begin
  return exists p : port_t do exists i : index_t do
           rows_hold(p, i) & request[p][i].pc = c & request[p][i].vba = v
         end end;
end;

function holds_token(p : port_t; i : index_t) : boolean;
begin
  return token[request[p][i].pc].held & token[request[p][i].pc].port = p &
         token[request[p][i].pc].index = i;
end;

-- ---------------------------------------------------------------------------
-- Admission order across the pseudo-channels
-- ---------------------------------------------------------------------------

procedure rerank();
var n : rank_t;
begin
  for p : port_t do
    for i : index_t do
      if at(p, i, ADMITTED) & is_row(p, i) then
        n := 0;
        for q : port_t do
          for j : index_t do
            if at(q, j, ADMITTED) & is_row(q, j) then
              if request[q][j].rank < request[p][i].rank then
                n := n + 1;
              endif;
            endif;
          endfor;
        endfor;
        request[p][i].rank := n;
      endif;
    endfor;
  endfor;
end;

-- Rows of one VBA start in admission order, except that a row whose port
-- cannot reserve for it is passed by the rows of other ports.
function older_row_of_vba(p : port_t; i : index_t) : boolean;
begin
  return exists q : port_t do exists j : index_t do
           at(q, j, ADMITTED) & is_row(q, j) &
           request[q][j].pc = request[p][i].pc &
           request[q][j].vba = request[p][i].vba &
           request[q][j].rank < request[p][i].rank &
           (!STUCK_ROW_PASSED | q = p | can_reserve_row(q, j))
         end end;
end;

-- ---------------------------------------------------------------------------
-- Admission conditions
-- ---------------------------------------------------------------------------

function clients_stopped() : boolean;
begin
  return train = TRAIN_DRAIN | train = TRAIN_MAINT;
end;

function column_admissible(p : port_t; i : index_t) : boolean;
var c : pc_t;
    v : vba_t;
begin
  c := request[p][i].pc;
  v := request[p][i].vba;
  return !token_on(c, v) & !row_owned(c, v) &
         unreserved_row(p, c) = REQUESTS & free_slots(p, c) >= 1 &
         column_entries(c) < COL_ENTRIES;
end;

-- A row head is admitted only while its port's free slots cover every
-- admitted row of the port that has not reserved, so a port whose return
-- space is full holds at most one such row on each pseudo-channel. A head
-- that could not reserve goes only to a VBA without rows and only while two
-- row entries are free, so such rows never fill the row queue.
function row_admissible(p : port_t; i : index_t) : boolean;
var c : pc_t;
    v : vba_t;
begin
  c := request[p][i].pc;
  v := request[p][i].vba;
  return row_entries(c) < ROW_ENTRIES & rows_pending(c, v) < ROWS_PER_VBA &
         ROW_SLOTS * unreserved_rows(p, c) <= free_slots(p, c) &
         (UNCHOSEN_FREE | !pending_columns(c, v)) &
         (!PARK_LEAVES_ENTRY | !head_parks(p, c) |
          row_entries(c) + 2 <= ROW_ENTRIES & rows_pending(c, v) = 0);
end;

function admissible(p : port_t; i : index_t) : boolean;
begin
  if !at(p, i, QUEUED) | !is_head(p, i) | clients_stopped() then
    return false;
  elsif is_row(p, i) then
    return row_admissible(p, i);
  else
    return column_admissible(p, i);
  endif;
end;

-- A row can start when it is the oldest of its VBA, no column request to
-- its VBA is pending and its port can reserve for it in request order.
function choosable(p : port_t; i : index_t) : boolean;
var c : pc_t;
    v : vba_t;
begin
  if !at(p, i, ADMITTED) | !is_row(p, i) then
    return false;
  endif;
  c := request[p][i].pc;
  v := request[p][i].vba;
  return chosen_rows(c) < CHOSEN_MAX & can_reserve_row(p, i) &
         !pending_columns(c, v) & !older_row_of_vba(p, i) &
         (!HEAD_BLOCKS_CHOICE | holds_token(p, i) | !column_head_waits(c, v));
end;

-- Oldest admitted row of a pseudo-channel that can hold the aged-row token
function token_candidate(c : pc_t) : holder_t;
var best : holder_t;
begin
  best.held := false;
  for p : port_t do
    for i : index_t do
      if at(p, i, ADMITTED) & is_row(p, i) & request[p][i].pc = c then
        if (!TOKEN_NEEDS_SPACE | can_reserve_row(p, i)) &
           (!TOKEN_YIELDS | !column_head_waits(c, request[p][i].vba)) then
          if !best.held then
            best.held := true;
            best.port := p;
            best.index := i;
          elsif request[p][i].rank < request[best.port][best.index].rank then
            best.port := p;
            best.index := i;
          endif;
        endif;
      endif;
    endfor;
  endfor;
  return best;
end;

function candidate_exists(c : pc_t) : boolean;
var h : holder_t;
begin
  h := token_candidate(c);
  return h.held;
end;

-- ---------------------------------------------------------------------------
-- Completion
-- ---------------------------------------------------------------------------

function port_done(p : port_t) : boolean;
begin
  return forall i : index_t do !live(p, i) end;
end;

function finished() : boolean;
begin
  return (forall p : port_t do stalled[p] | port_done(p) end) &
         (train = TRAIN_IDLE | train = TRAIN_OVER);
end;

-- ---------------------------------------------------------------------------
-- Scenarios
-- ---------------------------------------------------------------------------

procedure enter(p : port_t; i : index_t; k : kind_t; c : pc_t; v : vba_t;
              n : piece_t);
begin
  request[p][i].kind := k;
  request[p][i].pc := c;
  request[p][i].vba := v;
  request[p][i].pieces := n;
  request[p][i].stage := QUEUED;
  request[p][i].admitted := 0;
  request[p][i].issued := 0;
  request[p][i].sent := 0;
  request[p][i].passes := 0;
  used[p] := i + 1;
end;

-- Scenario 0 is the crossed pattern: port 0 reads X on PC1 VBA 1, then rows
-- D1 and D2 on PC0 VBA 1 and Z on PC0 VBA 0, and port 1 mirrors it with Y
-- on PC0 VBA 0, rows E1 and E2 on PC1 VBA 0 and Qr on PC1 VBA 1.
procedure load(s : scenario_t);
begin
  switch s
  case 0:
    enter(0, 0, COL, 1, 1, 1); enter(0, 1, ROW, 0, 1, 1);
    enter(0, 2, ROW, 0, 1, 1); enter(0, 3, ROW, 0, 0, 1);
    enter(1, 0, COL, 0, 0, 1); enter(1, 1, ROW, 1, 0, 1);
    enter(1, 2, ROW, 1, 0, 1); enter(1, 3, ROW, 1, 1, 1);
  case 1:
    -- Port 0 alternates rows and 64-byte reads on one VBA of PC0
    enter(0, 0, ROW, 0, 0, 1); enter(0, 1, COL, 0, 0, 1);
    enter(0, 2, ROW, 0, 0, 1); enter(0, 3, COL, 0, 0, 2);
    enter(1, 0, ROW, 0, 0, 1); enter(1, 1, ROW, 0, 1, 1);
    enter(1, 2, COL, 0, 0, 1); enter(1, 3, ROW, 1, 0, 1);
  case 2:
    -- Port 1 fills its PC0 return space with two rows on VBA 1 and then
    -- queues a row on VBA 0, where port 0 later reads and streams a row
    enter(0, 0, COL, 0, 1, 1); enter(0, 1, ROW, 1, 0, 1);
    enter(0, 2, COL, 0, 0, 1); enter(0, 3, ROW, 0, 0, 1);
    enter(1, 0, ROW, 0, 1, 1); enter(1, 1, ROW, 0, 1, 1);
    enter(1, 2, ROW, 0, 0, 1); enter(1, 3, COL, 1, 1, 1);
  case 3:
    -- Rows of both ports queued on the VBA of a waiting 64-byte read
    enter(0, 0, ROW, 0, 0, 1); enter(0, 1, ROW, 0, 0, 1);
    enter(0, 2, ROW, 0, 1, 1); enter(0, 3, COL, 0, 0, 1);
    enter(1, 0, COL, 0, 0, 1); enter(1, 1, ROW, 0, 0, 1);
    enter(1, 2, ROW, 0, 0, 1); enter(1, 3, COL, 0, 0, 2);
  case 4:
    -- Both ports fill their PC0 return space with two rows and queue a
    -- third there that cannot reserve
    enter(0, 0, ROW, 0, 0, 1); enter(0, 1, ROW, 0, 1, 1);
    enter(0, 2, ROW, 0, 0, 1); enter(0, 3, COL, 1, 1, 1);
    enter(1, 0, ROW, 0, 1, 1); enter(1, 1, ROW, 0, 0, 1);
    enter(1, 2, ROW, 0, 1, 1); enter(1, 3, COL, 1, 0, 1);
  endswitch;
end;

-- ---------------------------------------------------------------------------
-- Admission
-- ---------------------------------------------------------------------------

ruleset p : port_t; i : index_t do
  rule "admit"
    admissible(p, i)
  ==>
  var c : pc_t;
      v : vba_t;
  begin
    c := request[p][i].pc;
    v := request[p][i].vba;
    if is_row(p, i) then
      request[p][i].stage := ADMITTED;
      request[p][i].rank := PORTS * REQUESTS;
      waiting[c][v] := waiting[c][v] + 1;
      rerank();
    else
      request[p][i].admitted := request[p][i].admitted + 1;
      columns[c][v] := columns[c][v] + 1;
      held[p][c] := held[p][c] + 1;
      if request[p][i].admitted = request[p][i].pieces then
        request[p][i].stage := ADMITTED;
        request[p][i].passes := 0;
      endif;
    endif;
  end;
end;

-- ---------------------------------------------------------------------------
-- Column path
-- ---------------------------------------------------------------------------

-- A piece issues once admitted, and its data lands in the slot it reserved
ruleset p : port_t; i : index_t do
  rule "column issue"
    live(p, i) & request[p][i].kind = COL &
    request[p][i].issued < request[p][i].admitted
  ==>
  begin
    assert rows_in(request[p][i].pc, request[p][i].vba, CHOSEN) = 0
      "column command to a VBA owned by the row path";
    request[p][i].issued := request[p][i].issued + 1;
    columns[request[p][i].pc][request[p][i].vba] :=
      columns[request[p][i].pc][request[p][i].vba] - 1;
    if request[p][i].issued = request[p][i].pieces then
      request[p][i].stage := RETURNED;
    endif;
  end;
end;

-- ---------------------------------------------------------------------------
-- Row path
-- ---------------------------------------------------------------------------

ruleset p : port_t; i : index_t do
  rule "row choice"
    choosable(p, i)
  ==>
  var c : pc_t;
      v : vba_t;
  begin
    c := request[p][i].pc;
    v := request[p][i].vba;
    assert !pending_columns(c, v) "row chosen over a pending column request";

    -- Column heads of the VBA count the sequences chosen while they wait
    for q : port_t do
      for j : index_t do
        if rows_hold(q, j) & request[q][j].pc = c & request[q][j].vba = v then
          request[q][j].passes := request[q][j].passes + 1;
        endif;
      endfor;
    endfor;

    request[p][i].stage := CHOSEN;
    undefine request[p][i].rank;
    waiting[c][v] := waiting[c][v] - 1;
    owned[c][v] := owned[c][v] + 1;
    held[p][c] := held[p][c] + ROW_SLOTS;
    assert held[p][c] <= CAPACITY "return slots reserved beyond the capacity";
    if holds_token(p, i) then
      undefine token[c];
      token[c].held := false;
    endif;
    rerank();
  end;
end;

-- The sequence runs to its last column, and its beats land in reserved slots
ruleset p : port_t; i : index_t do
  rule "row sequence"
    at(p, i, CHOSEN)
  ==>
  begin
    assert !pending_columns(request[p][i].pc, request[p][i].vba)
      "column request pending inside a row sequence";
    request[p][i].stage := RETURNED;
    owned[request[p][i].pc][request[p][i].vba] :=
      owned[request[p][i].pc][request[p][i].vba] - 1;
  end;
end;

-- Time passes, and the oldest row that can start takes the token
ruleset c : pc_t do
  rule "row ages"
    !token[c].held & candidate_exists(c)
  ==>
  begin
    token[c] := token_candidate(c);
  end;
end;

-- ---------------------------------------------------------------------------
-- Read data channel
-- ---------------------------------------------------------------------------

-- The oldest unfinished read of the ID sends its next beat once the beat's
-- data is back. A column burst starts only when every piece is admitted.
function oldest_live(p : port_t) : count_t;
begin
  for i : index_t do
    if live(p, i) then
      return i;
    endif;
  endfor;
  return REQUESTS;
end;

function beat_ready(p : port_t; i : index_t) : boolean;
begin
  if request[p][i].kind = ROW then
    return request[p][i].stage = RETURNED;
  elsif request[p][i].sent = 0 then
    return request[p][i].stage = RETURNED |
           request[p][i].admitted = request[p][i].pieces &
           request[p][i].issued > 0;
  else
    return request[p][i].issued > request[p][i].sent;
  endif;
end;

ruleset p : port_t do
  rule "R beat"
    !stalled[p] & oldest_live(p) < REQUESTS &
    beat_ready(p, oldest_live(p))
  ==>
  var i : index_t;
      n : piece_t;
  begin
    i := oldest_live(p);
    assert forall j : index_t do j < i -> !live(p, j) end
      "R beat ahead of an older read of its ID";
    -- A row's beats go out as one step
    if request[p][i].kind = ROW then
      n := ROW_SLOTS;
      request[p][i].sent := ROW_SLOTS;
    else
      n := request[p][i].pieces;
      request[p][i].sent := request[p][i].sent + 1;
    endif;
    held[p][request[p][i].pc] := held[p][request[p][i].pc] -
                                 (request[p][i].kind = ROW ? ROW_SLOTS : 1);
    if request[p][i].sent = n then
      undefine request[p][i];
      request[p][i].stage := DONE;
    endif;
  end;

end;

rule "RREADY held low"
  STALL & !stalled[1]
==>
begin
  stalled[1] := true;
end;

-- ---------------------------------------------------------------------------
-- Training
-- ---------------------------------------------------------------------------

-- The drain waits for started work only. A maintenance column request then
-- goes to its VBA under the same rules as client columns.
function started_work() : boolean;
begin
  return exists p : port_t do exists i : index_t do
           at(p, i, CHOSEN) |
           live(p, i) & request[p][i].kind = COL &
           request[p][i].issued < request[p][i].admitted
         end end;
end;

-- train_start is issued only in scenario 2 while port 1 holds RREADY low,
-- the case in which a drain of every admitted read could not finish.
rule "train start"
  TRAINING & train = TRAIN_IDLE & stalled[1] & loaded = 2
==>
begin
  train := TRAIN_DRAIN;
end;

rule "train drained"
  train = TRAIN_DRAIN & !started_work()
==>
begin
  train := TRAIN_MAINT;
  maint := MAINT_QUEUED;
end;

rule "maintenance admit"
  maint = MAINT_QUEUED & !row_owned(MAINT_PC, MAINT_VBA) &
  !token_on(MAINT_PC, MAINT_VBA)
==>
begin
  maint := MAINT_PENDING;
end;

rule "maintenance issue"
  maint = MAINT_PENDING
==>
begin
  assert !row_owned(MAINT_PC, MAINT_VBA)
    "maintenance column to a VBA owned by the row path";
  maint := MAINT_DONE;
  train := TRAIN_OVER;
end;

-- Keeps a finished state from reading as stuck
rule "finished"
  finished()
==>
begin
end;

-- ---------------------------------------------------------------------------
-- Start states
-- ---------------------------------------------------------------------------

ruleset s : scenario_t do
  startstate "scenario"
  begin
    undefine request;
    for p : port_t do
      used[p] := 0;
      stalled[p] := false;
    endfor;
    for c : pc_t do
      undefine token[c];
      token[c].held := false;
    endfor;
    train := TRAIN_IDLE;
    maint := MAINT_NONE;
    for c : pc_t do
      for v : vba_t do
        waiting[c][v] := 0;
        owned[c][v] := 0;
        columns[c][v] := 0;
      endfor;
      for p : port_t do
        held[p][c] := 0;
      endfor;
    endfor;
    loaded := s;
    load(s);
  end;
end;

-- ---------------------------------------------------------------------------
-- Properties
-- ---------------------------------------------------------------------------

invariant "one path per VBA"
  forall c : pc_t do forall v : vba_t do
    !(pending_columns(c, v) & rows_in(c, v, CHOSEN) > 0)
  end end;

invariant "counts agree with the requests"
  forall c : pc_t do
    (forall p : port_t do held[p][c] = recount_reserved(p, c) end) &
    forall v : vba_t do
      waiting[c][v] = recount_rows(c, v, ADMITTED) &
      owned[c][v] = recount_rows(c, v, CHOSEN) &
      columns[c][v] = recount_columns(c, v)
    end
  end;

invariant "row entries and rows per VBA"
  forall c : pc_t do
    row_entries(c) <= ROW_ENTRIES &
    forall v : vba_t do rows_pending(c, v) <= ROWS_PER_VBA end
  end;

invariant "token holder is an admitted row of its pseudo-channel"
  forall c : pc_t do
    token[c].held ->
      (at(token[c].port, token[c].index, ADMITTED) &
       is_row(token[c].port, token[c].index) &
       request[token[c].port][token[c].index].pc = c)
  end;

invariant "at most one admitted row per port that cannot reserve"
  forall p : port_t do forall c : pc_t do
    unreserved_rows(p, c) <= 1 | free_slots(p, c) >= ROW_SLOTS
  end end;

invariant "rows that cannot reserve leave a row entry"
  forall c : pc_t do
    (row_entries(c) = ROW_ENTRIES & chosen_rows(c) = 0) ->
      exists p : port_t do exists i : index_t do
        at(p, i, ADMITTED) & is_row(p, i) & request[p][i].pc = c &
        can_reserve_row(p, i)
      end end
  end;

invariant "column head waits for at most READ_ROW_WAITS sequences"
  forall p : port_t do forall i : index_t do
    (live(p, i) & request[p][i].kind = COL) ->
      request[p][i].passes <= READ_ROW_WAITS
  end end;

liveness "work of every port with RREADY high completes"
  finished();

-- ---------------------------------------------------------------------------
-- Coverage
-- ---------------------------------------------------------------------------

cover "both ports full with a row that cannot reserve"
  forall p : port_t do exists c : pc_t do
    free_slots(p, c) = 0 & unreserved_row(p, c) < REQUESTS
  end end;

cover "row admitted that cannot reserve"
  exists p : port_t do exists c : pc_t do
    unreserved_row(p, c) < REQUESTS & free_slots(p, c) < ROW_SLOTS
  end end;

cover "token stops a column head"
  exists c : pc_t do exists v : vba_t do
    token_on(c, v) & column_head_waits(c, v) & rows_in(c, v, CHOSEN) = 0
  end end;

cover "row queue full beside a row that cannot reserve"
  exists c : pc_t do
    row_entries(c) = ROW_ENTRIES &
    exists p : port_t do
      unreserved_row(p, c) < REQUESTS & free_slots(p, c) < ROW_SLOTS
    end
  end;

cover "column head waits for a chosen row"
  exists c : pc_t do exists v : vba_t do
    rows_in(c, v, CHOSEN) > 0 & column_head_waits(c, v)
  end end;

cover "column admitted over an unchosen row of its VBA"
  exists c : pc_t do exists v : vba_t do
    pending_columns(c, v) & rows_in(c, v, ADMITTED) > 0
  end end;

cover "burst with one piece admitted"
  exists p : port_t do exists i : index_t do
    at(p, i, QUEUED) & request[p][i].admitted = 1
  end end;

cover "training with a stalled port"
  train = TRAIN_OVER & exists p : port_t do stalled[p] & !port_done(p) end;

cover "two sequences chosen on a pseudo-channel"
  exists c : pc_t do chosen_rows(c) = CHOSEN_MAX end;
