-- =============================================================================
-- admission.m : admission exclusion, claims and response order
-- =============================================================================

-- ---------------------------------------------------------------------------
-- Constants
-- ---------------------------------------------------------------------------

const
  TRAIN_DROPS_CLAIMS  : true;   -- both false give the claim rule without
  TRAIN_IGNORES_HEADS : true;   -- the training fix
  TRAINING            : true;
  PORT0_REQUESTS      : 2;
  PORT1_REQUESTS      : 1;
  DRIFT_PROBES        : 1;
  COL_READ_ENTRIES    : 2;
  COL_WRITE_ENTRIES   : 1;
  ROW_ENTRIES         : 2;
  REFRESH             : true;  -- refresh blocks the VBA at its cap
  SLOTS               : 3;
  MAINT               : 2;

-- ---------------------------------------------------------------------------
-- Types
-- ---------------------------------------------------------------------------

type
  requester_t : 0..MAINT;
  port_t      : 0..1;
  slot_t      : 0..SLOTS-1;
  count_t     : 0..SLOTS;
  id_t        : 0..1;
  beat_t      : 0..1;
  order_t     : 0..8;
  value_t     : 0..9;
  address_t   : enum { X0, X1, MADDR };
  kind_t      : enum { RD, WR, RD_ROW, WR_ROW };
  stage_t     : enum { QUEUED, PENDING, ISSUED, DONE };
  train_t     : enum { TRAIN_IDLE, TRAIN_DRAIN, TRAIN_RUN, TRAIN_OVER };

  request_t : record
    kind      : kind_t;
    address   : address_t;
    id        : id_t;
    stage     : stage_t;
    order     : order_t;
    expect    : array [beat_t] of value_t;
    data      : array [beat_t] of value_t;
  end;

-- ---------------------------------------------------------------------------
-- State
-- ---------------------------------------------------------------------------

var
  request   : array [requester_t] of array [slot_t] of request_t;
  generated : array [requester_t] of count_t;
  claim     : array [requester_t] of boolean;
  probes    : 0..DRIFT_PROBES;
  shadow    : array [address_t] of value_t;
  memory    : array [address_t] of value_t;
  train     : train_t;
  blocked   : boolean;

-- ---------------------------------------------------------------------------
-- Request helpers
-- ---------------------------------------------------------------------------

function is_row(k : kind_t) : boolean;
begin
  return k = RD_ROW | k = WR_ROW;
end;

function is_read(k : kind_t) : boolean;
begin
  return k = RD | k = RD_ROW;
end;

function live(r : requester_t; s : slot_t) : boolean;
begin
  return s < generated[r] & request[r][s].stage != DONE;
end;

function in_stage(r : requester_t; s : slot_t; st : stage_t) : boolean;
begin
  return s < generated[r] & request[r][s].stage = st;
end;

-- Write data is a token naming its request, so a stale read is visible.
function token(r : requester_t; s : slot_t) : value_t;
begin
  return r * SLOTS + s + 1;
end;

function head(r : requester_t) : count_t;
begin
  for s : slot_t do
    if in_stage(r, s, QUEUED) then
      return s;
    endif;
  endfor;
  return SLOTS;
end;

function head_kind(r : requester_t) : kind_t;
begin
  return request[r][head(r)].kind;
end;

procedure retire(r : requester_t; s : slot_t);
begin
  undefine request[r][s];
  request[r][s].stage := DONE;
end;

-- ---------------------------------------------------------------------------
-- Back-end occupancy
-- ---------------------------------------------------------------------------

function pending_path(row : boolean) : boolean;
begin
  return exists r : requester_t do exists s : slot_t do
           in_stage(r, s, PENDING) & is_row(request[r][s].kind) = row
         end end;
end;

function pending_count(r_first : requester_t; r_last : requester_t;
                       k : kind_t) : count_t;
var n : count_t;
begin
  n := 0;
  for r : requester_t do
    for s : slot_t do
      if r >= r_first & r <= r_last & in_stage(r, s, PENDING) then
        if request[r][s].kind = k then
          n := n + 1;
        endif;
      endif;
    endfor;
  endfor;
  return n;
end;

function back_end_busy() : boolean;
begin
  return exists r : requester_t do exists s : slot_t do
           in_stage(r, s, PENDING)
         end end;
end;

procedure compact_order();
var rank : order_t;
begin
  for r : requester_t do
    for s : slot_t do
      if in_stage(r, s, PENDING) then
        rank := 0;
        for q : requester_t do
          for t : slot_t do
            if in_stage(q, t, PENDING) then
              if request[q][t].order < request[r][s].order then
                rank := rank + 1;
              endif;
            endif;
          endfor;
        endfor;
        request[r][s].order := rank;
      endif;
    endfor;
  endfor;
end;

-- ---------------------------------------------------------------------------
-- Admission conditions
-- ---------------------------------------------------------------------------

function client_stopped(r : requester_t) : boolean;
begin
  return r != MAINT & (train = TRAIN_DRAIN | train = TRAIN_RUN);
end;

-- All addresses sit in bank 11 of VBA 7, so the row path of the VBA and the
-- column path of the bank exclude each other.
function held_by_exclusion(r : requester_t) : boolean;
begin
  return pending_path(!is_row(head_kind(r)));
end;

function held_by_claim(r : requester_t) : boolean;
begin
  return exists q : requester_t do
           q != r & claim[q] & is_row(head_kind(q)) != is_row(head_kind(r))
         end;
end;

function has_space(r : requester_t) : boolean;
var k : kind_t;
begin
  k := head_kind(r);
  if is_row(k) then
    return pending_count(0, MAINT, RD_ROW) + pending_count(0, MAINT, WR_ROW)
           < ROW_ENTRIES;
  elsif r = MAINT then
    return pending_count(MAINT, MAINT, k) < 1;
  elsif k = RD then
    return pending_count(0, 1, RD) < COL_READ_ENTRIES;
  else
    return pending_count(0, 1, WR) < COL_WRITE_ENTRIES;
  endif;
end;

-- Refresh at its cap closes the VBA to admission of both paths
function admissible(r : requester_t) : boolean;
begin
  return head(r) < SLOTS & !client_stopped(r) & !held_by_exclusion(r) &
         !held_by_claim(r) & has_space(r) & !blocked;
end;

function claims_counted(r : requester_t) : boolean;
begin
  if TRAIN_IGNORES_HEADS then
    return !client_stopped(r);
  else
    return true;
  endif;
end;

-- Claims are sticky. Only admission of the claimer, or train_start with the
-- fix, clears them.
procedure place_claims();
begin
  for r : requester_t do
    if head(r) < SLOTS & !claim[r] & claims_counted(r) then
      if held_by_exclusion(r) & !held_by_claim(r) then
        claim[r] := true;
      endif;
    endif;
  endfor;
end;

function quiescent() : boolean;
begin
  return (train = TRAIN_IDLE | train = TRAIN_OVER) &
         !exists r : requester_t do exists s : slot_t do live(r, s) end end;
end;

-- ---------------------------------------------------------------------------
-- Client requests
-- ---------------------------------------------------------------------------

ruleset p : port_t; k : kind_t; a : address_t; i : id_t do
  rule "client request"
    generated[p] < (p = 0 ? PORT0_REQUESTS : PORT1_REQUESTS) &
    a != MADDR & (p = 0 | i = 0) & (!is_row(k) | a = X0)
  ==>
  var s : slot_t;
  begin
    s := generated[p];
    request[p][s].kind := k;
    if !is_row(k) then
      request[p][s].address := a;
    endif;
    request[p][s].id := i;
    request[p][s].stage := QUEUED;
    generated[p] := generated[p] + 1;
    place_claims();
  end;
end;

-- ---------------------------------------------------------------------------
-- Maintenance requests
-- ---------------------------------------------------------------------------

ruleset k : kind_t do
  rule "drift probe"
    probes < DRIFT_PROBES & (train = TRAIN_IDLE | train = TRAIN_OVER) &
    (k = RD | k = WR)
  ==>
  var s : slot_t;
  begin
    s := generated[MAINT];
    request[MAINT][s].kind := k;
    request[MAINT][s].address := MADDR;
    request[MAINT][s].id := 0;
    request[MAINT][s].stage := QUEUED;
    generated[MAINT] := generated[MAINT] + 1;
    probes := probes + 1;
    place_claims();
  end;
end;

rule "train start"
  TRAINING & train = TRAIN_IDLE
==>
begin
  train := TRAIN_DRAIN;
  if TRAIN_DROPS_CLAIMS then
    for p : port_t do
      claim[p] := false;
    endfor;
  endif;
  place_claims();
end;

-- Write deskew writes the pattern and reads it back once the back end is empty.
rule "train drained"
  train = TRAIN_DRAIN & !back_end_busy()
==>
var s : slot_t;
begin
  s := generated[MAINT];
  request[MAINT][s].kind := WR;
  request[MAINT][s].address := MADDR;
  request[MAINT][s].id := 0;
  request[MAINT][s].stage := QUEUED;
  request[MAINT][s + 1].kind := RD;
  request[MAINT][s + 1].address := MADDR;
  request[MAINT][s + 1].id := 0;
  request[MAINT][s + 1].stage := QUEUED;
  generated[MAINT] := generated[MAINT] + 2;
  train := TRAIN_RUN;
  place_claims();
end;

rule "train done"
  train = TRAIN_RUN &
  !exists s : slot_t do live(MAINT, s) end
==>
begin
  train := TRAIN_OVER;
  place_claims();
end;

-- ---------------------------------------------------------------------------
-- Admission
-- ---------------------------------------------------------------------------

ruleset r : requester_t do
  rule "admit"
    admissible(r)
  ==>
  var s : slot_t;
  begin
    s := head(r);
    request[r][s].stage := PENDING;
    request[r][s].order := 8;
    compact_order();
    claim[r] := false;

    switch request[r][s].kind
    case RD:
      request[r][s].expect[0] := shadow[request[r][s].address];
    case WR:
      shadow[request[r][s].address] := token(r, s);
    case RD_ROW:
      request[r][s].expect[0] := shadow[X0];
      request[r][s].expect[1] := shadow[X1];
    case WR_ROW:
      shadow[X0] := token(r, s);
      shadow[X1] := token(r, s);
    endswitch;

    place_claims();
  end;
end;

-- ---------------------------------------------------------------------------
-- Responses
-- ---------------------------------------------------------------------------

function older_read_same_id(p : port_t; s : slot_t) : boolean;
begin
  return exists t : slot_t do
           t < s & live(p, t) & is_read(request[p][t].kind) &
           request[p][t].id = request[p][s].id
         end;
end;

procedure check_read(r : requester_t; s : slot_t);
begin
  assert request[r][s].data[0] = request[r][s].expect[0]
    "read data differs from the last write admitted before it";
  if request[r][s].kind = RD_ROW then
    assert request[r][s].data[1] = request[r][s].expect[1]
      "row read data differs from the last write admitted before it";
  endif;
end;

-- B leaves at admission and R as soon as ID order allows. Channel
-- backpressure only delays them, so it is not modeled.
procedure respond();
var again : boolean;
begin
  again := true;
  while again do
    again := false;
    for r : requester_t do
      for s : slot_t do
        if in_stage(r, s, ISSUED) then
          if is_read(request[r][s].kind) then
            if r = MAINT then
              check_read(r, s);
              retire(r, s);
            elsif !older_read_same_id(r, s) then
              check_read(r, s);
              retire(r, s);
              again := true;
            endif;
          else
            retire(r, s);
          endif;
        endif;
      endfor;
    endfor;
  endwhile;
end;

-- ---------------------------------------------------------------------------
-- Column path
-- ---------------------------------------------------------------------------

function column_hazard(r : requester_t; s : slot_t) : boolean;
begin
  return exists q : requester_t do exists t : slot_t do
           in_stage(q, t, PENDING) &
           !is_row(request[q][t].kind) &
           request[q][t].address = request[r][s].address &
           request[q][t].order < request[r][s].order &
           (request[q][t].kind = WR | request[r][s].kind = WR)
         end end;
end;

ruleset r : requester_t; s : slot_t do
  rule "column issue"
    in_stage(r, s, PENDING) & !is_row(request[r][s].kind) &
    !column_hazard(r, s) & !blocked
  ==>
  begin
    assert !pending_path(true) "column command inside a row sequence";
    if request[r][s].kind = WR then
      memory[request[r][s].address] := token(r, s);
    else
      request[r][s].data[0] := memory[request[r][s].address];
    endif;
    request[r][s].stage := ISSUED;
    undefine request[r][s].order;
    compact_order();
    respond();
    place_claims();
  end;
end;

-- ---------------------------------------------------------------------------
-- Row path
-- ---------------------------------------------------------------------------

function older_row(r : requester_t; s : slot_t) : boolean;
begin
  return exists q : requester_t do exists t : slot_t do
           in_stage(q, t, PENDING) & is_row(request[q][t].kind) &
           request[q][t].order < request[r][s].order
         end end;
end;

ruleset r : requester_t; s : slot_t do
  rule "row sequence"
    in_stage(r, s, PENDING) & is_row(request[r][s].kind) & !older_row(r, s) &
    !blocked
  ==>
  begin
    assert !pending_path(false) "row sequence over a pending column";
    if request[r][s].kind = WR_ROW then
      memory[X0] := token(r, s);
      memory[X1] := token(r, s);
    else
      request[r][s].data[0] := memory[X0];
      request[r][s].data[1] := memory[X1];
    endif;
    request[r][s].stage := ISSUED;
    undefine request[r][s].order;
    compact_order();
    respond();
    place_claims();
  end;
end;

-- Keeps a finished state from reading as stuck.
rule "quiescent"
  quiescent()
==>
begin
end;

-- ---------------------------------------------------------------------------
-- Start state
-- ---------------------------------------------------------------------------

-- ---------------------------------------------------------------------------
-- Refresh at the postponement cap
-- ---------------------------------------------------------------------------

-- The VBA is closed to admission and to new commands of either path while a
-- refresh batch at its cap is owed. A row sequence is atomic here, so one
-- that has started has already completed. Batches may come at any time and
-- any number of times. Blocks then form cycles in the state graph, which the
-- liveness check allows for, because it asks only that quiescence stays
-- reachable.
rule "refresh at cap"
  REFRESH & !blocked
==>
begin
  blocked := true;
end;

rule "refresh issued"
  blocked
==>
begin
  blocked := false;
end;

startstate "reset"
begin
  undefine request;
  for r : requester_t do
    generated[r] := 0;
    claim[r] := false;
  endfor;
  probes := 0;
  for a : address_t do
    shadow[a] := 0;
    memory[a] := 0;
  endfor;
  train := TRAIN_IDLE;
  blocked := false;
end;

-- ---------------------------------------------------------------------------
-- Properties
-- ---------------------------------------------------------------------------

invariant "one path per bank"
  !(pending_path(true) & pending_path(false));

invariant "claims never on both paths"
  !(exists q : requester_t do exists r : requester_t do
      claim[q] & claim[r] & is_row(head_kind(q)) != is_row(head_kind(r))
    end end);

invariant "claimer is a queued head"
  forall r : requester_t do claim[r] -> head(r) < SLOTS end;

invariant "no client request pending in training"
  forall p : port_t do forall s : slot_t do
    !(train = TRAIN_RUN & in_stage(p, s, PENDING))
  end end;

liveness "all work completes"
  quiescent();

-- ---------------------------------------------------------------------------
-- Coverage
-- ---------------------------------------------------------------------------

cover "row claim held over a pending column read at train start"
  train = TRAIN_DRAIN & pending_path(false) &
  exists p : port_t do head(p) < SLOTS & is_row(head_kind(p)) end;

cover "maintenance request held by a claim"
  head(MAINT) < SLOTS & held_by_claim(MAINT);

cover "maintenance claim on a client row"
  claim[MAINT];

cover "column claim on a pending row"
  exists p : port_t do claim[p] & !is_row(head_kind(p)) end;

cover "row claim on a pending column"
  exists p : port_t do claim[p] & is_row(head_kind(p)) end;

cover "same-ID reads returned out of issue order wait"
  exists s : slot_t do
    in_stage(0, s, ISSUED) & is_read(request[0][s].kind) &
    older_read_same_id(0, s)
  end;

cover "two row requests pending"
  pending_count(0, MAINT, RD_ROW) + pending_count(0, MAINT, WR_ROW) = 2;

cover "column head waits for space"
  exists p : port_t do
    head(p) < SLOTS & !client_stopped(p) & !is_row(head_kind(p)) &
    !has_space(p)
  end;
