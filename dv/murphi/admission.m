-- =============================================================================
-- admission.m : admission, return reservation, row choice and block order
-- =============================================================================

-- ---------------------------------------------------------------------------
-- Constants
-- ---------------------------------------------------------------------------

const
  ORDER_ACROSS_PCS  : true;   -- false admits reads in order per pseudo-channel only
  UNCHOSEN_FREE     : true;   -- false gives admitted rows the VBA
  TOKEN_NEEDS_SPACE : true;   -- false gives the token to parked rows
  HEAD_BLOCKS_CHOICE: true;   -- false chooses rows over a head waiting on ownership
  STUCK_ROW_PASSED  : true;   -- false chooses rows of one VBA in admission order
  TOKEN_YIELDS      : true;   -- false gives the token over a waiting column head
  PARK_LEAVES_ENTRY : true;   -- false lets parked rows fill the row queue
  BYPASS            : true;   -- false keeps column reads behind unstarted rows
  PROMOTE           : true;   -- false leaves rows of a waiting column read unpromoted
  PROMOTE_OLDER     : true;   -- false promotes the same-ID row only
  OTHER_WRITES_FIRST: true;   -- false holds every write behind a queued row read
  OWN_WRITES_WAIT   : true;   -- false admits own WR_row and orders it at the choice
  TRAIN_DROPS_TOKEN : true;   -- false keeps the token through training
  ROW_BLOCK_ORDER   : true;   -- false chooses rows without their block order
  COLUMN_BLOCK_ORDER: true;   -- false admits columns over a queued WR_row
  START_AT_ACT      : true;   -- false starts a RD_row for its port at its choice
  CLASH_RETURNS     : true;   -- a column admitted as a row is chosen returns it
  REFRESH_RETURNS   : true;   -- refresh may return a choice before ACT A
  SPLIT_START       : true;   -- false starts a row in the step that chooses it
  STALL             : true;   -- port 1 may hold RREADY low for good
  TRAINING          : true;
  PORTS             : 2;
  REQUESTS          : 4;
  SCENARIOS         : 10;
  PCS               : 2;
  VBAS              : 2;
  BLOCKS            : 2;      -- 4 KB blocks per VBA
  IDS               : 2;
  ROW_SLOTS         : 2;      -- return slots of a RD_row
  CAPACITY          : 4;      -- return slots of a port in one pseudo-channel
  RD_ENTRIES        : 2;      -- RD_row entries per pseudo-channel
  WR_ENTRIES        : 2;      -- WR_row entries per pseudo-channel
  PARKED_MAX        : 1;      -- RD_row entries that may hold parked rows
  COL_ENTRIES       : 2;
  CHOSEN_MAX        : 2;
  READ_ROW_WAITS    : 1;      -- sequences chosen over a head waiting on ownership
  BEHIND_ROW_WAITS  : 0;      -- other ports' sequences over a read behind its rows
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
  block_t    : 0..BLOCKS-1;
  id_t       : 0..IDS-1;
  scenario_t : 0..SCENARIOS-1;
  piece_t    : 0..2;
  slots_t    : 0..CAPACITY;
  rank_t     : 0..PORTS*REQUESTS;
  writes_t   : 0..PORTS*REQUESTS;
  passes_t   : 0..PORTS*REQUESTS;

  -- COL and ROW are reads (64-byte and RD_row), WCOL and WROW writes
  kind_t     : enum { COL, ROW, WCOL, WROW };
  stage_t    : enum { QUEUED, ADMITTED, CHOSEN, STARTED, RETURNED, DONE };
  train_t    : enum { TRAIN_IDLE, TRAIN_DRAIN, TRAIN_MAINT, TRAIN_OVER };
  maint_t    : enum { MAINT_NONE, MAINT_QUEUED, MAINT_PENDING, MAINT_DONE };

  -- A column read is one or two 64-byte pieces of one burst in one block.
  -- ord is the number of writes to the block ordered before a read, or the
  -- place of a write among the writes to its block.
  request_t : record
    kind      : kind_t;
    id        : id_t;
    pc        : pc_t;
    vba       : vba_t;
    blk       : block_t;
    pieces    : piece_t;
    stage     : stage_t;
    admitted  : piece_t;
    issued    : piece_t;
    sent      : piece_t;
    rank      : rank_t;
    ord       : writes_t;
    own_after : count_t;
    passes    : passes_t;
    behind    : passes_t;
    reported  : boolean;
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
  request    : array [port_t] of array [index_t] of request_t;
  used       : array [port_t] of count_t;
  token      : array [pc_t] of holder_t;
  stalled    : array [port_t] of boolean;
  sending    : array [port_t] of count_t;
  train      : train_t;
  maint      : maint_t;
  loaded     : scenario_t;

  -- Counts kept beside the requests to keep the guards cheap
  held       : array [port_t] of array [pc_t] of slots_t;
  columns    : array [pc_t] of array [vba_t] of 0..COL_ENTRIES;

  -- Writes of each block, ordered and done
  wr_ordered : array [pc_t] of array [vba_t] of array [block_t] of writes_t;
  wr_done    : array [pc_t] of array [vba_t] of array [block_t] of writes_t;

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

function kind_is(p : port_t; i : index_t; k : kind_t) : boolean;
begin
  return live(p, i) & request[p][i].kind = k;
end;

function is_read(p : port_t; i : index_t) : boolean;
begin
  return kind_is(p, i, COL) | kind_is(p, i, ROW);
end;

function is_column(p : port_t; i : index_t) : boolean;
begin
  return kind_is(p, i, COL) | kind_is(p, i, WCOL);
end;

function is_row(p : port_t; i : index_t) : boolean;
begin
  return kind_is(p, i, ROW) | kind_is(p, i, WROW);
end;

function same_block(p : port_t; i : index_t; q : port_t; j : index_t) : boolean;
begin
  return request[p][i].pc = request[q][j].pc &
         request[p][i].vba = request[q][j].vba &
         request[p][i].blk = request[q][j].blk;
end;

-- A row is queued from its admission to its last column command
function row_queued(p : port_t; i : index_t) : boolean;
begin
  return at(p, i, ADMITTED) | at(p, i, CHOSEN) | at(p, i, STARTED);
end;

-- A row keeps its age from admission to the issue of ACT A (its start)
function row_unstarted(p : port_t; i : index_t) : boolean;
begin
  return at(p, i, ADMITTED) | at(p, i, CHOSEN);
end;

-- A chosen or started row owns its VBA
function row_in_path(p : port_t; i : index_t) : boolean;
begin
  return at(p, i, CHOSEN) | at(p, i, STARTED);
end;

-- A RD_row that its port has not seen start
function rdrow_waiting(p : port_t; i : index_t) : boolean;
begin
  return kind_is(p, i, ROW) & row_unstarted(p, i) & !request[p][i].reported;
end;

-- Reads of a port are queued per pseudo-channel in AR order, and a read of
-- one ID is admitted only after the older reads of its ID, on either
-- pseudo-channel. Writes are queued per pseudo-channel in AW order.
function is_head(p : port_t; i : index_t) : boolean;
begin
  if !at(p, i, QUEUED) then
    return false;
  endif;
  for j : index_t do
    if j < i & at(p, j, QUEUED) then
      if is_read(p, i) & is_read(p, j) then
        if request[p][j].pc = request[p][i].pc then
          return false;
        elsif ORDER_ACROSS_PCS & request[p][j].id = request[p][i].id then
          return false;
        endif;
      elsif !is_read(p, i) & !is_read(p, j) &
            request[p][j].pc = request[p][i].pc then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

-- A column read has reached the head of its port's queue once it is the
-- first queued read of its pseudo-channel or has a piece admitted
function reached_head(p : port_t; i : index_t) : boolean;
begin
  if !kind_is(p, i, COL) | !live(p, i) then
    return false;
  elsif request[p][i].stage != QUEUED | request[p][i].admitted > 0 then
    return true;
  endif;
  return !exists j : index_t do
            j < i & at(p, j, QUEUED) & is_read(p, j) &
            request[p][j].pc = request[p][i].pc
          end;
end;

-- ---------------------------------------------------------------------------
-- Return space
-- ---------------------------------------------------------------------------

-- Slots reserved by a port in a pseudo-channel: a column piece from its
-- admission, a row from the start that its port saw, each until its beat
-- is sent
function recount_reserved(p : port_t; c : pc_t) : slots_t;
var n : 0..PORTS*REQUESTS*2;
begin
  n := 0;
  for i : index_t do
    if live(p, i) & request[p][i].pc = c then
      if kind_is(p, i, COL) then
        n := n + request[p][i].admitted - request[p][i].sent;
      elsif kind_is(p, i, ROW) & request[p][i].reported then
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

-- W: admitted RD_rows of a port in a pseudo-channel that have not started
function unstarted_rows(p : port_t; c : pc_t) : count_t;
var n : count_t;
begin
  n := 0;
  for i : index_t do
    if rdrow_waiting(p, i) & request[p][i].pc = c then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function oldest_unstarted_row(p : port_t; c : pc_t) : count_t;
begin
  for i : index_t do
    if rdrow_waiting(p, i) & request[p][i].pc = c then
      return i;
    endif;
  endfor;
  return REQUESTS;
end;

function youngest_unstarted_row(p : port_t; c : pc_t) : count_t;
var n : count_t;
begin
  n := REQUESTS;
  for i : index_t do
    if rdrow_waiting(p, i) & request[p][i].pc = c then
      n := i;
    endif;
  endfor;
  return n;
end;

-- The youngest unstarted RD_row of a port is parked while the port's free
-- slots do not cover all of them
function port_parked(p : port_t; c : pc_t) : boolean;
begin
  return ROW_SLOTS * unstarted_rows(p, c) > free_slots(p, c);
end;

function parked(p : port_t; i : index_t) : boolean;
begin
  return kind_is(p, i, ROW) & at(p, i, ADMITTED) &
         youngest_unstarted_row(p, request[p][i].pc) = i &
         port_parked(p, request[p][i].pc);
end;

function parked_entries(c : pc_t) : count_t;
var n : count_t;
begin
  n := 0;
  for p : port_t do
    if port_parked(p, c) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function can_reserve_row(p : port_t; i : index_t) : boolean;
begin
  return oldest_unstarted_row(p, request[p][i].pc) = i &
         free_slots(p, request[p][i].pc) >= ROW_SLOTS;
end;

-- A read of the ID older than i that has not started
function older_unstarted_of_id(p : port_t; i : index_t) : boolean;
begin
  return exists j : index_t do
           j < i & is_read(p, j) & request[p][j].id = request[p][i].id &
           (at(p, j, QUEUED) | rdrow_waiting(p, j))
         end;
end;

-- Return order: a column read reserves behind its port's unstarted rows,
-- unless its ID has no older unstarted read and 64 slots stay for each
function return_order_ok(p : port_t; i : index_t) : boolean;
var c : pc_t;
begin
  c := request[p][i].pc;
  return unstarted_rows(p, c) = 0 |
         BYPASS & !older_unstarted_of_id(p, i) &
         ROW_SLOTS * unstarted_rows(p, c) + 1 <= free_slots(p, c);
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
      if live(p, i) & is_column(p, i) & request[p][i].pc = c &
         request[p][i].vba = v then
        n := n + request[p][i].admitted - request[p][i].issued;
      endif;
    endfor;
  endfor;
  return n;
end;

function rows_at(c : pc_t; k : kind_t; s : stage_t) : 0..PORTS*REQUESTS;
var n : 0..PORTS*REQUESTS;
begin
  n := 0;
  for p : port_t do
    for i : index_t do
      if at(p, i, s) & kind_is(p, i, k) & request[p][i].pc = c then
        n := n + 1;
      endif;
    endfor;
  endfor;
  return n;
end;

function chosen_on(c : pc_t; v : vba_t) : 0..PORTS*REQUESTS;
var n : 0..PORTS*REQUESTS;
begin
  n := 0;
  for p : port_t do
    for i : index_t do
      if row_in_path(p, i) & is_row(p, i) & request[p][i].pc = c &
         request[p][i].vba = v then
        n := n + 1;
      endif;
    endfor;
  endfor;
  return n;
end;

function chosen_of(c : pc_t; k : kind_t) : 0..PORTS*REQUESTS;
begin
  return rows_at(c, k, CHOSEN) + rows_at(c, k, STARTED);
end;

-- A chosen row of the pseudo-channel whose ACT A has not been issued. The
-- row generator holds one such choice and chooses no other row until its
-- activates are granted.
function choice_waits(c : pc_t) : boolean;
begin
  return exists p : port_t do exists i : index_t do
           at(p, i, CHOSEN) & request[p][i].pc = c
         end end;
end;

function chosen_rows(c : pc_t) : 0..PORTS*REQUESTS;
begin
  return chosen_of(c, ROW) + chosen_of(c, WROW);
end;

-- Row entries, counted from admission to the last column
function entries_of(c : pc_t; k : kind_t) : 0..PORTS*REQUESTS;
begin
  return rows_at(c, k, ADMITTED) + chosen_of(c, k);
end;

-- The row path owns a VBA from the choice of a sequence to its last column,
-- or to the return of the choice.
-- With UNCHOSEN_FREE false an admitted row holds it too.
function row_owned(c : pc_t; v : vba_t) : boolean;
begin
  if UNCHOSEN_FREE then
    return chosen_on(c, v) > 0;
  else
    return exists p : port_t do exists i : index_t do
             row_queued(p, i) & is_row(p, i) & request[p][i].pc = c &
             request[p][i].vba = v
           end end;
  endif;
end;

function holds_token(p : port_t; i : index_t) : boolean;
begin
  return token[request[p][i].pc].held & token[request[p][i].pc].port = p &
         token[request[p][i].pc].index = i;
end;

function token_on(c : pc_t; v : vba_t) : boolean;
begin
  return token[c].held &
         request[token[c].port][token[c].index].vba = v;
end;

-- A write to the block of a RD_row that holds the token waits
function token_block(p : port_t; i : index_t) : boolean;
var c : pc_t;
begin
  c := request[p][i].pc;
  return token[c].held & kind_is(token[c].port, token[c].index, ROW) &
         same_block(token[c].port, token[c].index, p, i);
end;

-- ---------------------------------------------------------------------------
-- Block order
-- ---------------------------------------------------------------------------

function queued_wrow_on_block(p : port_t; i : index_t) : boolean;
begin
  return exists q : port_t do exists j : index_t do
           row_queued(q, j) & kind_is(q, j, WROW) & same_block(q, j, p, i)
         end end;
end;

-- A write waits at admission behind a queued RD_row of its own port on its
-- block, and with OTHER_WRITES_FIRST false behind any port's
function queued_rdrow_holds_write(p : port_t; i : index_t) : boolean;
begin
  return exists q : port_t do exists j : index_t do
           row_queued(q, j) & kind_is(q, j, ROW) & same_block(q, j, p, i) &
           (!OTHER_WRITES_FIRST | q = p & (OWN_WRITES_WAIT | kind_is(p, i, WCOL)))
         end end;
end;

-- Row (q, j) must start before row (p, i): WR_rows of one block in
-- admission order, and a RD_row after every queued WR_row of its block,
-- except, with OWN_WRITES_WAIT false, a younger WR_row of its own port,
-- which follows it instead.
function must_follow(p : port_t; i : index_t; q : port_t; j : index_t) : boolean;
begin
  if !row_unstarted(q, j) | !is_row(q, j) | !same_block(p, i, q, j) |
     (p = q & i = j) then
    return false;
  elsif kind_is(p, i, WROW) & kind_is(q, j, WROW) then
    return request[q][j].rank < request[p][i].rank;
  elsif kind_is(p, i, ROW) & kind_is(q, j, WROW) then
    return OWN_WRITES_WAIT | q != p | request[q][j].rank < request[p][i].rank;
  elsif kind_is(p, i, WROW) & kind_is(q, j, ROW) then
    return !OWN_WRITES_WAIT & q = p & request[q][j].rank < request[p][i].rank;
  endif;
  return false;
end;

function follows_a_row(p : port_t; i : index_t) : boolean;
begin
  return exists q : port_t do exists j : index_t do must_follow(p, i, q, j) end end;
end;

-- With STUCK_ROW_PASSED false the rows of one VBA start in admission order
function older_row_of_vba(p : port_t; i : index_t) : boolean;
begin
  return exists q : port_t do exists j : index_t do
           row_unstarted(q, j) & is_row(q, j) &
           request[q][j].pc = request[p][i].pc &
           request[q][j].vba = request[p][i].vba &
           request[q][j].rank < request[p][i].rank
         end end;
end;

-- ---------------------------------------------------------------------------
-- Admission conditions
-- ---------------------------------------------------------------------------

function clients_stopped() : boolean;
begin
  return train = TRAIN_DRAIN | train = TRAIN_MAINT;
end;

-- Every hold of a column head except the row path's ownership of its VBA,
-- the token and a full column queue
function column_ok_core(p : port_t; i : index_t) : boolean;
var c : pc_t;
begin
  c := request[p][i].pc;
  if clients_stopped() | COLUMN_BLOCK_ORDER & queued_wrow_on_block(p, i) then
    return false;
  elsif kind_is(p, i, COL) then
    return free_slots(p, c) >= 1 & return_order_ok(p, i);
  else
    return !queued_rdrow_holds_write(p, i);
  endif;
end;

function column_ok_but_owner(p : port_t; i : index_t) : boolean;
begin
  return column_ok_core(p, i) &
         column_entries(request[p][i].pc) < COL_ENTRIES;
end;

-- A column head that could be admitted but for a full column queue, which
-- restarts its count of passes
function column_head_free(p : port_t; i : index_t) : boolean;
begin
  return is_column(p, i) & is_head(p, i) & column_ok_core(p, i) &
         !row_owned(request[p][i].pc, request[p][i].vba) &
         !token_on(request[p][i].pc, request[p][i].vba);
end;

function column_admissible(p : port_t; i : index_t) : boolean;
begin
  return column_ok_but_owner(p, i) &
         !row_owned(request[p][i].pc, request[p][i].vba) &
         !token_on(request[p][i].pc, request[p][i].vba);
end;

-- A column head that only the row path holds, by its ownership of the VBA
-- and possibly the token
function rows_hold(p : port_t; i : index_t) : boolean;
begin
  return is_column(p, i) & is_head(p, i) &
         row_owned(request[p][i].pc, request[p][i].vba) &
         column_ok_but_owner(p, i);
end;

function column_head_waits(c : pc_t; v : vba_t) : boolean;
begin
  return exists p : port_t do exists i : index_t do
           rows_hold(p, i) & request[p][i].pc = c & request[p][i].vba = v
         end end;
end;

-- A RD_row head is admitted only while the port's free slots cover its
-- admitted unstarted rows. One that would be parked is admitted only while
-- fewer than PARKED_MAX entries hold parked rows.
function rdrow_admissible(p : port_t; i : index_t) : boolean;
var c : pc_t;
    w : count_t;
begin
  c := request[p][i].pc;
  w := unstarted_rows(p, c);
  return entries_of(c, ROW) < RD_ENTRIES &
         ROW_SLOTS * w <= free_slots(p, c) &
         (UNCHOSEN_FREE | !pending_columns(c, request[p][i].vba)) &
         (!PARK_LEAVES_ENTRY | ROW_SLOTS * (w + 1) <= free_slots(p, c) |
          parked_entries(c) < PARKED_MAX);
end;

function wrow_admissible(p : port_t; i : index_t) : boolean;
var c : pc_t;
begin
  c := request[p][i].pc;
  return entries_of(c, WROW) < WR_ENTRIES &
         (UNCHOSEN_FREE | !pending_columns(c, request[p][i].vba)) &
         !queued_rdrow_holds_write(p, i) & !token_block(p, i);
end;

function admissible(p : port_t; i : index_t) : boolean;
begin
  if !is_head(p, i) | clients_stopped() then
    return false;
  elsif kind_is(p, i, ROW) then
    return rdrow_admissible(p, i);
  elsif kind_is(p, i, WROW) then
    return wrow_admissible(p, i);
  else
    return column_admissible(p, i);
  endif;
end;

-- ---------------------------------------------------------------------------
-- Row choice
-- ---------------------------------------------------------------------------

-- A row can start when its port can reserve for it, no column request to
-- its VBA is pending or waits on ownership, and the rows it follows in
-- block order have started
function can_start(p : port_t; i : index_t) : boolean;
var c : pc_t;
    v : vba_t;
begin
  if !at(p, i, ADMITTED) | !is_row(p, i) | clients_stopped() then
    return false;
  endif;
  c := request[p][i].pc;
  v := request[p][i].vba;
  return chosen_rows(c) < CHOSEN_MAX & !choice_waits(c) &
         (kind_is(p, i, WROW) | request[p][i].reported | can_reserve_row(p, i)) &
         !pending_columns(c, v) & (!ROW_BLOCK_ORDER | !follows_a_row(p, i)) &
         (STUCK_ROW_PASSED | !older_row_of_vba(p, i));
end;

-- The token holder and the rows it must follow
function token_class(p : port_t; i : index_t) : boolean;
var c : pc_t;
begin
  c := request[p][i].pc;
  return holds_token(p, i) |
         token[c].held & must_follow(token[c].port, token[c].index, p, i);
end;

-- Oldest unstarted RD_row of the port and ID of column read j older than j
function promotion_target(p : port_t; j : index_t) : count_t;
begin
  for i : index_t do
    if i < j & rdrow_waiting(p, i) & request[p][i].id = request[p][j].id then
      return i;
    endif;
  endfor;
  return REQUESTS;
end;

-- A column read that has reached the head of its port's queue promotes the
-- oldest unstarted RD_row of its ID, and with PROMOTE_OLDER every older
-- unstarted RD_row of its port on that row's pseudo-channel
function promoted(p : port_t; i : index_t) : boolean;
var k : count_t;
begin
  if !PROMOTE | !at(p, i, ADMITTED) | !kind_is(p, i, ROW) then
    return false;
  endif;
  for j : index_t do
    if reached_head(p, j) then
      k := promotion_target(p, j);
      if k < REQUESTS then
        if k = i then
          return true;
        elsif PROMOTE_OLDER & i < k & request[p][i].pc = request[p][k].pc then
          return true;
        endif;
      endif;
    endif;
  endfor;
  return false;
end;

function promoted_class(p : port_t; i : index_t) : boolean;
begin
  return promoted(p, i) |
         exists q : port_t do exists j : index_t do
           promoted(q, j) & must_follow(q, j, p, i)
         end end;
end;

-- Place in the total order: 0 token holder and the rows it follows,
-- 1 promoted rows and the rows they follow, 2 the weighted round and age,
-- which the model leaves free
function order_class(p : port_t; i : index_t) : 0..2;
begin
  if token_class(p, i) then
    return 0;
  elsif promoted_class(p, i) then
    return 1;
  endif;
  return 2;
end;

-- A head that waits on ownership counts as pending, except for the token
-- holder and the rows it must follow
function choosable(p : port_t; i : index_t) : boolean;
var c : pc_t;
    v : vba_t;
begin
  if !can_start(p, i) then
    return false;
  endif;
  c := request[p][i].pc;
  v := request[p][i].vba;
  return !HEAD_BLOCKS_CHOICE | token_class(p, i) | !column_head_waits(c, v);
end;

function first_in_order(p : port_t; i : index_t) : boolean;
var n : 0..2;
begin
  n := order_class(p, i);
  return !exists q : port_t do exists j : index_t do
            choosable(q, j) & request[q][j].pc = request[p][i].pc &
            order_class(q, j) < n
          end end;
end;

-- The token goes to the earliest admitted row whose port can reserve for
-- it, and stays free while a column head waits on that row's VBA
function token_candidate(c : pc_t) : holder_t;
var best : holder_t;
begin
  best.held := false;
  for p : port_t do
    for i : index_t do
      if at(p, i, ADMITTED) & is_row(p, i) & request[p][i].pc = c &
         (!TOKEN_NEEDS_SPACE | !parked(p, i)) then
        if !best.held then
          best.held := true;
          best.port := p;
          best.index := i;
        elsif request[p][i].rank < request[best.port][best.index].rank then
          best.port := p;
          best.index := i;
        endif;
      endif;
    endfor;
  endfor;
  if best.held & TOKEN_YIELDS &
     column_head_waits(c, request[best.port][best.index].vba) then
    undefine best;
    best.held := false;
  endif;
  return best;
end;

function token_ready(c : pc_t) : boolean;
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
                b : block_t; d : id_t; n : piece_t);
begin
  request[p][i].kind := k;
  request[p][i].id := d;
  request[p][i].pc := c;
  request[p][i].vba := v;
  request[p][i].blk := b;
  request[p][i].pieces := n;
  request[p][i].stage := QUEUED;
  request[p][i].admitted := 0;
  request[p][i].issued := 0;
  request[p][i].sent := 0;
  request[p][i].own_after := 0;
  request[p][i].passes := 0;
  request[p][i].behind := 0;
  request[p][i].reported := false;
  used[p] := i + 1;
end;

-- Reads of scenarios 0 to 4 use ID 0 and block 0 only. The arguments are
-- port, index, kind, pseudo-channel, VBA, block, ID and pieces.
procedure load(s : scenario_t);
begin
  switch s
  case 0:
    -- Crossed pattern: port 0 reads X on PC1 VBA 1, then rows D1 and D2 on
    -- PC0 VBA 1 and Z on PC0 VBA 0, and port 1 mirrors it with Y, E1, E2
    -- and Qr
    enter(0, 0, COL, 1, 1, 0, 0, 1); enter(0, 1, ROW, 0, 1, 0, 0, 1);
    enter(0, 2, ROW, 0, 1, 0, 0, 1); enter(0, 3, ROW, 0, 0, 0, 0, 1);
    enter(1, 0, COL, 0, 0, 0, 0, 1); enter(1, 1, ROW, 1, 0, 0, 0, 1);
    enter(1, 2, ROW, 1, 0, 0, 0, 1); enter(1, 3, ROW, 1, 1, 0, 0, 1);
  case 1:
    -- Port 0 alternates rows and 64-byte reads on one VBA of PC0
    enter(0, 0, ROW, 0, 0, 0, 0, 1); enter(0, 1, COL, 0, 0, 0, 0, 1);
    enter(0, 2, ROW, 0, 0, 0, 0, 1); enter(0, 3, COL, 0, 0, 0, 0, 2);
    enter(1, 0, ROW, 0, 0, 0, 0, 1); enter(1, 1, ROW, 0, 1, 0, 0, 1);
    enter(1, 2, COL, 0, 0, 0, 0, 1); enter(1, 3, ROW, 1, 0, 0, 0, 1);
  case 2:
    -- Port 1 fills its PC0 return space with two rows on VBA 1 and then
    -- queues a row on VBA 0, where port 0 later reads and streams a row
    enter(0, 0, COL, 0, 1, 0, 0, 1); enter(0, 1, ROW, 1, 0, 0, 0, 1);
    enter(0, 2, COL, 0, 0, 0, 0, 1); enter(0, 3, ROW, 0, 0, 0, 0, 1);
    enter(1, 0, ROW, 0, 1, 0, 0, 1); enter(1, 1, ROW, 0, 1, 0, 0, 1);
    enter(1, 2, ROW, 0, 0, 0, 0, 1); enter(1, 3, COL, 1, 1, 0, 0, 1);
  case 3:
    -- Rows of both ports queued on the VBA of a waiting 64-byte read
    enter(0, 0, ROW, 0, 0, 0, 0, 1); enter(0, 1, ROW, 0, 0, 0, 0, 1);
    enter(0, 2, ROW, 0, 1, 0, 0, 1); enter(0, 3, COL, 0, 0, 0, 0, 1);
    enter(1, 0, COL, 0, 0, 0, 0, 1); enter(1, 1, ROW, 0, 0, 0, 0, 1);
    enter(1, 2, ROW, 0, 0, 0, 0, 1); enter(1, 3, COL, 0, 0, 0, 0, 2);
  case 4:
    -- Both ports fill their PC0 return space with two rows and queue a
    -- third there that cannot reserve
    enter(0, 0, ROW, 0, 0, 0, 0, 1); enter(0, 1, ROW, 0, 1, 0, 0, 1);
    enter(0, 2, ROW, 0, 0, 0, 0, 1); enter(0, 3, COL, 1, 1, 0, 0, 1);
    enter(1, 0, ROW, 0, 1, 0, 0, 1); enter(1, 1, ROW, 0, 0, 0, 0, 1);
    enter(1, 2, ROW, 0, 1, 0, 0, 1); enter(1, 3, COL, 1, 0, 0, 0, 1);
  case 5:
    -- Port 0 streams RD_row down VBA 0 of PC0 at a 64 KB stride, and port
    -- 1 reads 64 bytes of that VBA twice
    enter(0, 0, ROW, 0, 0, 0, 0, 1); enter(0, 1, ROW, 0, 0, 1, 0, 1);
    enter(0, 2, ROW, 0, 0, 0, 0, 1); enter(0, 3, ROW, 0, 0, 1, 0, 1);
    enter(1, 0, COL, 0, 0, 1, 0, 1); enter(1, 1, ROW, 1, 0, 0, 0, 1);
    enter(1, 2, COL, 0, 0, 0, 0, 1); enter(1, 3, COL, 0, 1, 0, 0, 1);
  case 6:
    -- Port 1 sends RD_row X (ID 0), a 64-byte read Z (ID 1), RD_row X2
    -- (ID 1) and a 64-byte read Z2 (ID 1) on PC0 while port 0 streams rows
    enter(0, 0, ROW, 0, 0, 0, 0, 1); enter(0, 1, ROW, 0, 1, 1, 0, 1);
    enter(0, 2, ROW, 0, 0, 1, 0, 1); enter(0, 3, ROW, 0, 1, 0, 0, 1);
    enter(1, 0, ROW, 0, 1, 0, 0, 1); enter(1, 1, COL, 0, 0, 0, 1, 1);
    enter(1, 2, ROW, 0, 1, 1, 1, 1); enter(1, 3, COL, 0, 0, 1, 1, 1);
  case 7:
    -- Port 1 fills its PC0 space and parks RD_row X on block 0 of VBA 0.
    -- Port 0 writes that block by a column write and a WR_row, and reads
    -- it by a 64-byte read and a RD_row.
    enter(0, 0, WCOL, 0, 0, 0, 0, 1); enter(0, 1, WROW, 0, 0, 0, 0, 1);
    enter(0, 2, COL, 0, 0, 0, 0, 1); enter(0, 3, ROW, 0, 0, 0, 0, 1);
    enter(1, 0, ROW, 0, 1, 0, 0, 1); enter(1, 1, ROW, 0, 1, 1, 0, 1);
    enter(1, 2, ROW, 0, 0, 0, 0, 1); enter(1, 3, COL, 1, 1, 0, 0, 1);
  case 8:
    -- RD_row X and WR_row W2 of port 0 and WR_row W of port 1 on one
    -- block, with column reads and writes of both ports on it
    enter(0, 0, ROW, 0, 0, 0, 0, 1); enter(0, 1, WROW, 0, 0, 0, 0, 1);
    enter(0, 2, COL, 0, 0, 0, 0, 1); enter(0, 3, WCOL, 0, 0, 0, 0, 1);
    enter(1, 0, WROW, 0, 0, 0, 0, 1); enter(1, 1, COL, 0, 0, 0, 0, 1);
    enter(1, 2, ROW, 0, 0, 0, 0, 1); enter(1, 3, WCOL, 0, 0, 1, 0, 1);
  case 9:
    -- Port 0 reads a block by a RD_row and then a 64-byte read of the same
    -- ID, while port 1 writes it by a column write and a WR_row
    enter(0, 0, ROW, 0, 0, 0, 0, 1); enter(0, 1, COL, 0, 0, 0, 0, 1);
    enter(1, 0, WCOL, 0, 0, 0, 0, 1); enter(1, 1, WROW, 0, 0, 0, 0, 1);
  endswitch;
end;

-- ---------------------------------------------------------------------------
-- Admission order of the rows, kept compact
-- ---------------------------------------------------------------------------

procedure rerank();
var n : rank_t;
begin
  for p : port_t do
    for i : index_t do
      if row_unstarted(p, i) & is_row(p, i) then
        n := 0;
        for q : port_t do
          for j : index_t do
            if row_unstarted(q, j) & is_row(q, j) then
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

-- ---------------------------------------------------------------------------
-- Admission
-- ---------------------------------------------------------------------------

-- One piece of a column request
procedure admit_column(p : port_t; i : index_t);
var c : pc_t;
    v : vba_t;
    b : block_t;
begin
  c := request[p][i].pc;
  v := request[p][i].vba;
  b := request[p][i].blk;
  if request[p][i].admitted = 0 then
    request[p][i].ord := wr_ordered[c][v][b];
    if kind_is(p, i, WCOL) then
      wr_ordered[c][v][b] := wr_ordered[c][v][b] + 1;
    endif;
  endif;
  request[p][i].admitted := request[p][i].admitted + 1;
  columns[c][v] := columns[c][v] + 1;
  if kind_is(p, i, COL) then
    held[p][c] := held[p][c] + 1;
  endif;
  if request[p][i].admitted = request[p][i].pieces then
    request[p][i].stage := ADMITTED;
  endif;
end;

ruleset p : port_t; i : index_t do
  rule "admit"
    admissible(p, i)
  ==>
  var c : pc_t;
      v : vba_t;
      b : block_t;
  begin
    c := request[p][i].pc;
    v := request[p][i].vba;
    b := request[p][i].blk;
    if is_row(p, i) then
      request[p][i].stage := ADMITTED;
      request[p][i].rank := PORTS * REQUESTS;
      rerank();
      if kind_is(p, i, WROW) then
        -- With OWN_WRITES_WAIT false the write is ordered after a queued
        -- RD_row of its port on the block
        for j : index_t do
          if row_queued(p, j) & kind_is(p, j, ROW) & same_block(p, j, p, i) then
            request[p][j].own_after := request[p][j].own_after + 1;
          endif;
        endfor;
        request[p][i].ord := wr_ordered[c][v][b];
        wr_ordered[c][v][b] := wr_ordered[c][v][b] + 1;
      endif;
    else
      admit_column(p, i);
    endif;
  end;
end;

-- ---------------------------------------------------------------------------
-- Column path
-- ---------------------------------------------------------------------------

-- A read of a block waits for the writes ordered before it, and a write for
-- the earlier writes and the reads ordered before it (the hazard rules of
-- the column scheduler)
function column_ready(p : port_t; i : index_t) : boolean;
var c : pc_t;
    v : vba_t;
    b : block_t;
begin
  c := request[p][i].pc;
  v := request[p][i].vba;
  b := request[p][i].blk;
  if kind_is(p, i, COL) then
    return wr_done[c][v][b] >= request[p][i].ord;
  endif;
  return wr_done[c][v][b] = request[p][i].ord &
         !exists q : port_t do exists j : index_t do
            live(q, j) & kind_is(q, j, COL) & same_block(q, j, p, i) &
            request[q][j].issued < request[q][j].admitted &
            request[q][j].ord <= request[p][i].ord
          end end;
end;

ruleset p : port_t; i : index_t do
  rule "column issue"
    live(p, i) & is_column(p, i) &
    request[p][i].issued < request[p][i].admitted & column_ready(p, i)
  ==>
  var c : pc_t;
      v : vba_t;
      b : block_t;
  begin
    c := request[p][i].pc;
    v := request[p][i].vba;
    b := request[p][i].blk;
    assert chosen_on(c, v) = 0 "column command to a VBA owned by the row path";
    if kind_is(p, i, COL) then
      assert wr_done[c][v][b] = request[p][i].ord
        "read returns a write ordered after it";
    endif;
    request[p][i].issued := request[p][i].issued + 1;
    columns[c][v] := columns[c][v] - 1;
    if kind_is(p, i, WCOL) then
      wr_done[c][v][b] := wr_done[c][v][b] + 1;
      undefine request[p][i];
      request[p][i].stage := DONE;
    elsif request[p][i].issued = request[p][i].pieces then
      request[p][i].stage := RETURNED;
    endif;
  end;
end;

-- ---------------------------------------------------------------------------
-- Row path
-- ---------------------------------------------------------------------------

-- A column read held by its port's unstarted rows in the case of the read
-- bound: behind a row of its own ID whose port can reserve, or behind rows
-- of other IDs with space left for a bypass. With less space it waits for
-- its own port's R channel, which the bound leaves out.
function behind_rows(p : port_t; j : index_t) : boolean;
var c : pc_t;
begin
  if !kind_is(p, j, COL) | !at(p, j, QUEUED) then
    return false;
  endif;
  c := request[p][j].pc;
  if !reached_head(p, j) | unstarted_rows(p, c) = 0 | return_order_ok(p, j) then
    return false;
  elsif older_unstarted_of_id(p, j) then
    return free_slots(p, c) >= ROW_SLOTS;
  endif;
  return ROW_SLOTS * unstarted_rows(p, c) + 1 <= free_slots(p, c);
end;

-- ACT A: the choice is final, a RD_row reads the writes placed before its
-- choice and starts for its port, and a WR_row is done in its place among
-- the writes of its block
procedure start_row(p : port_t; i : index_t);
var c : pc_t;
    v : vba_t;
    b : block_t;
begin
  c := request[p][i].pc;
  v := request[p][i].vba;
  b := request[p][i].blk;
  assert !pending_columns(c, v) "row started over a pending column request";
  if kind_is(p, i, ROW) then
    for j : index_t do
      if j > i & kind_is(p, j, COL) & request[p][j].id = request[p][i].id &
         same_block(p, j, p, i) & request[p][j].issued > 0 then
        assert request[p][j].ord = wr_done[c][v][b]
          "later read of an ID returns older data";
      endif;
    endfor;
    if !request[p][i].reported then
      request[p][i].reported := true;
      held[p][c] := held[p][c] + ROW_SLOTS;
      assert held[p][c] <= CAPACITY "return slots reserved beyond the capacity";
    endif;
  else
    assert wr_done[c][v][b] = request[p][i].ord
      "row write out of order among the writes of its block";
    wr_done[c][v][b] := wr_done[c][v][b] + 1;
  endif;
  request[p][i].stage := STARTED;
  undefine request[p][i].rank;
  rerank();
end;

ruleset p : port_t; i : index_t do
  rule "row choice"
    choosable(p, i) & first_in_order(p, i)
  ==>
  var c : pc_t;
      v : vba_t;
      b : block_t;
  begin
    c := request[p][i].pc;
    v := request[p][i].vba;
    b := request[p][i].blk;
    assert !pending_columns(c, v) "row chosen over a pending column request";

    -- Column heads count the sequences chosen on their VBA while they wait
    -- on the row path, from the last choice or token at which they could
    -- have been admitted but for a full column queue. The arbiter admits
    -- such a head within a few cycles, which the model's free order does
    -- not force.
    for q : port_t do
      for j : index_t do
        if rows_hold(q, j) & request[q][j].pc = c & request[q][j].vba = v then
          request[q][j].passes := request[q][j].passes + 1;
        elsif column_head_free(q, j) then
          request[q][j].passes := 0;
        endif;
        if behind_rows(q, j) & request[q][j].pc = c & q != p &
           order_class(p, i) = 2 then
          request[q][j].behind := request[q][j].behind + 1;
        endif;
      endfor;
    endfor;

    -- A RD_row is placed among the writes of its block at its choice, and
    -- the VBA is owned from then on, so a write done after the choice is
    -- one that a return let in
    if kind_is(p, i, ROW) then
      assert wr_done[c][v][b] + request[p][i].own_after = wr_ordered[c][v][b]
        "row read misses a write ordered before it";
    endif;

    -- With START_AT_ACT false the port sees a RD_row start at its choice
    -- and reserves for it then, as the design first did
    if !START_AT_ACT & kind_is(p, i, ROW) & !request[p][i].reported then
      request[p][i].reported := true;
      held[p][c] := held[p][c] + ROW_SLOTS;
      assert held[p][c] <= CAPACITY "return slots reserved beyond the capacity";
    endif;

    request[p][i].stage := CHOSEN;
    if holds_token(p, i) then
      undefine token[c];
      token[c].held := false;
    endif;
    if !SPLIT_START then
      start_row(p, i);
    endif;
  end;
end;

-- Refresh closes the VBA of a chosen row before its ACT A, and the row
-- goes back to the queue with its age
ruleset p : port_t; i : index_t do
  rule "refresh returns a choice"
    REFRESH_RETURNS & at(p, i, CHOSEN)
  ==>
  begin
    request[p][i].stage := ADMITTED;
  end;
end;

-- A column head admitted by the arbiter before it saw the choice reaches
-- the row path after it, and the choice goes back to the queue. Any step
-- before ACT A is allowed, which includes the cycle after the choice.
ruleset p : port_t; i : index_t; q : port_t; j : index_t do
  rule "column admission returns a choice"
    CLASH_RETURNS & at(p, i, CHOSEN) & is_column(q, j) & is_head(q, j) &
    request[q][j].pc = request[p][i].pc & request[q][j].vba = request[p][i].vba &
    chosen_on(request[p][i].pc, request[p][i].vba) = 1 &
    !token_on(request[p][i].pc, request[p][i].vba) & column_ok_but_owner(q, j)
  ==>
  begin
    request[p][i].stage := ADMITTED;
    admit_column(q, j);
  end;
end;

-- The grant of ACT A
ruleset p : port_t; i : index_t do
  rule "row start"
    SPLIT_START & at(p, i, CHOSEN)
  ==>
  begin
    start_row(p, i);
  end;
end;

-- The sequence runs to its last column, and its beats land in reserved slots
ruleset p : port_t; i : index_t do
  rule "row sequence"
    at(p, i, STARTED)
  ==>
  begin
    assert !pending_columns(request[p][i].pc, request[p][i].vba)
      "column request pending inside a row sequence";
    if kind_is(p, i, WROW) then
      undefine request[p][i];
      request[p][i].stage := DONE;
    else
      request[p][i].stage := RETURNED;
    endif;
  end;
end;

-- Time passes, and the earliest admitted row that can reserve takes the
-- token
ruleset c : pc_t do
  rule "row ages"
    !token[c].held & token_ready(c) &
    !(TRAIN_DROPS_TOKEN & clients_stopped())
  ==>
  begin
    for q : port_t do
      for j : index_t do
        if column_head_free(q, j) then
          request[q][j].passes := 0;
        endif;
      endfor;
    endfor;
    token[c] := token_candidate(c);
  end;
end;

-- ---------------------------------------------------------------------------
-- Read data channel
-- ---------------------------------------------------------------------------

-- The oldest unfinished read of its ID sends its next beat once the beat's
-- data is back. A column burst starts only when every piece is admitted,
-- and a started burst keeps the channel.
function oldest_of_id(p : port_t; i : index_t) : boolean;
begin
  return !exists j : index_t do
            j < i & live(p, j) & is_read(p, j) & request[p][j].id = request[p][i].id
          end;
end;

function beat_ready(p : port_t; i : index_t) : boolean;
begin
  if !live(p, i) | !is_read(p, i) then
    return false;
  elsif kind_is(p, i, ROW) then
    return request[p][i].stage = RETURNED;
  elsif request[p][i].sent = 0 then
    return request[p][i].stage = RETURNED |
           request[p][i].admitted = request[p][i].pieces &
           request[p][i].issued > 0;
  else
    return request[p][i].issued > request[p][i].sent;
  endif;
end;

ruleset p : port_t; i : index_t do
  rule "R beat"
    !stalled[p] & beat_ready(p, i) & oldest_of_id(p, i) &
    (sending[p] = REQUESTS | sending[p] = i)
  ==>
  var n : piece_t;
      c : pc_t;
  begin
    c := request[p][i].pc;
    -- A row's beats go out as one step
    if kind_is(p, i, ROW) then
      n := ROW_SLOTS;
      request[p][i].sent := ROW_SLOTS;
      held[p][c] := held[p][c] - ROW_SLOTS;
    else
      n := request[p][i].pieces;
      request[p][i].sent := request[p][i].sent + 1;
      held[p][c] := held[p][c] - 1;
    endif;
    if request[p][i].sent = n then
      sending[p] := REQUESTS;
      undefine request[p][i];
      request[p][i].stage := DONE;
    else
      sending[p] := i;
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
           row_in_path(p, i) |
           live(p, i) & is_column(p, i) &
           request[p][i].issued < request[p][i].admitted
         end end;
end;

-- train_start is issued only in scenario 2 while port 1 holds RREADY low,
-- the case in which a drain of every admitted read could not finish
rule "train start"
  TRAINING & train = TRAIN_IDLE & stalled[1] & loaded = 2
==>
begin
  train := TRAIN_DRAIN;
  if TRAIN_DROPS_TOKEN then
    for c : pc_t do
      undefine token[c];
      token[c].held := false;
    endfor;
  endif;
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
      sending[p] := REQUESTS;
    endfor;
    for c : pc_t do
      undefine token[c];
      token[c].held := false;
    endfor;
    train := TRAIN_IDLE;
    maint := MAINT_NONE;
    for c : pc_t do
      for v : vba_t do
        columns[c][v] := 0;
        for b : block_t do
          wr_ordered[c][v][b] := 0;
          wr_done[c][v][b] := 0;
        endfor;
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
    !(pending_columns(c, v) & chosen_on(c, v) > 0)
  end end;

invariant "counts agree with the requests"
  forall c : pc_t do
    (forall p : port_t do held[p][c] = recount_reserved(p, c) end) &
    forall v : vba_t do columns[c][v] = recount_columns(c, v) end
  end;

invariant "row entries"
  forall c : pc_t do
    entries_of(c, ROW) <= RD_ENTRIES & entries_of(c, WROW) <= WR_ENTRIES
  end;

invariant "token holder is an admitted row of its pseudo-channel"
  forall c : pc_t do
    token[c].held ->
      (at(token[c].port, token[c].index, ADMITTED) &
       is_row(token[c].port, token[c].index) &
       request[token[c].port][token[c].index].pc = c)
  end;

invariant "no token while training"
  TRAIN_DROPS_TOKEN & clients_stopped() ->
    forall c : pc_t do !token[c].held end;

invariant "at most one parked row per port and pseudo-channel"
  forall p : port_t do forall c : pc_t do
    ROW_SLOTS * unstarted_rows(p, c) <= free_slots(p, c) + ROW_SLOTS
  end end;

invariant "rows that cannot reserve leave a row entry"
  forall c : pc_t do
    (entries_of(c, ROW) = RD_ENTRIES & chosen_of(c, ROW) = 0) ->
      exists p : port_t do exists i : index_t do
        at(p, i, ADMITTED) & kind_is(p, i, ROW) & request[p][i].pc = c &
        !parked(p, i)
      end end
  end;

invariant "column head waits on ownership for at most READ_ROW_WAITS sequences"
  forall p : port_t do forall i : index_t do
    (live(p, i) & is_column(p, i)) -> request[p][i].passes <= READ_ROW_WAITS
  end end;

invariant "read behind its rows passed by at most BEHIND_ROW_WAITS sequences"
  forall p : port_t do forall i : index_t do
    (live(p, i) & kind_is(p, i, COL)) -> request[p][i].behind <= BEHIND_ROW_WAITS
  end end;

liveness "work of every port with RREADY high completes"
  finished();

-- ---------------------------------------------------------------------------
-- Coverage
-- ---------------------------------------------------------------------------

cover "both ports full with a parked row"
  forall p : port_t do exists c : pc_t do
    free_slots(p, c) = 0 & unstarted_rows(p, c) > 0
  end end;

cover "token stops a column head"
  exists p : port_t do exists i : index_t do
    is_column(p, i) & is_head(p, i) &
    token_on(request[p][i].pc, request[p][i].vba) &
    chosen_on(request[p][i].pc, request[p][i].vba) = 0
  end end;

cover "column head waits on ownership"
  exists c : pc_t do exists v : vba_t do column_head_waits(c, v) end end;

cover "token held free for a waiting head"
  exists c : pc_t do
    !token[c].held & !token_ready(c) &
    exists p : port_t do exists i : index_t do
      at(p, i, ADMITTED) & is_row(p, i) & request[p][i].pc = c & !parked(p, i)
    end end
  end;

cover "column admitted over an unchosen row of its VBA"
  exists p : port_t do exists i : index_t do
    at(p, i, ADMITTED) & is_row(p, i) &
    pending_columns(request[p][i].pc, request[p][i].vba)
  end end;

cover "row queue full beside a parked row"
  exists c : pc_t do
    entries_of(c, ROW) = RD_ENTRIES & parked_entries(c) > 0
  end;

cover "column read reserved ahead of an unstarted row"
  exists p : port_t do exists i : index_t do
    kind_is(p, i, COL) & request[p][i].admitted > 0 & live(p, i) &
    exists j : index_t do
      j < i & at(p, j, ADMITTED) & kind_is(p, j, ROW) &
      request[p][j].pc = request[p][i].pc
    end
  end end;

cover "promoted row chosen"
  exists p : port_t do exists i : index_t do
    promoted(p, i) & choosable(p, i)
  end end;

cover "row chosen beside an unchosen row of its VBA"
  exists p : port_t do exists i : index_t do
    row_in_path(p, i) & kind_is(p, i, ROW) &
    exists q : port_t do exists j : index_t do
      at(q, j, ADMITTED) & is_row(q, j) & request[q][j].pc = request[p][i].pc &
      request[q][j].vba = request[p][i].vba
    end end
  end end;

cover "write done ahead of a parked row of its block"
  exists p : port_t do exists i : index_t do
    parked(p, i) &
    wr_done[request[p][i].pc][request[p][i].vba][request[p][i].blk] > 0
  end end;

cover "row read waits for a WR_row of its block"
  exists p : port_t do exists i : index_t do
    kind_is(p, i, ROW) & at(p, i, ADMITTED) & follows_a_row(p, i)
  end end;

cover "burst with one piece admitted"
  exists p : port_t do exists i : index_t do
    at(p, i, QUEUED) & request[p][i].admitted = 1
  end end;

cover "training with a stalled port"
  train = TRAIN_OVER & exists p : port_t do stalled[p] & !port_done(p) end;

cover "two sequences chosen on a pseudo-channel"
  exists c : pc_t do chosen_rows(c) = CHOSEN_MAX end;

cover "column read of its ID waits for a chosen RD_row"
  exists p : port_t do exists i : index_t do
    at(p, i, CHOSEN) & kind_is(p, i, ROW) &
    exists j : index_t do
      j > i & kind_is(p, j, COL) & at(p, j, QUEUED) &
      request[p][j].id = request[p][i].id
    end
  end end;
