-- Time is counted in units of 8 cycles. Rates are 6/7 (short frame) and
-- 2/3 (long frame).
const
  BUFFERS : 4;
  SLOTS : 3;
  FRAME_SHORT : 57;        -- F(0) = 456
  FRAME_LONG : 73;         -- F(8) = 584
  LATENCY_SHORT : 130;     -- L(0) = 1040
  LATENCY_LONG : 162;      -- L(8) = 1296
  CLOSE_DELAY : 3;         -- stamp to close of a frame with a found end, up to 19 cycles
  DONE_LEAD : 22;          -- latest decode_done, just before check_start
  CHECK_LEAD : 21;         -- R - 170
  CHECK_DONE_LEAD : 13;    -- latest check_done, 64 cycles after check start
  OUTPUT_LEAD : 12;        -- release_start, R - 103 rounded up
  RELOCK : 114;            -- lock loss to the next frame start, two short frames
  ABORT_FIRST : true;      -- the losing copy is freed before the next frame is granted

type
  buffer_t : scalarset(BUFFERS);
  slot_t : scalarset(SLOTS);
  id_t : 0..7;
  state_t : enum { FREE, FILL, DECODE, WAIT, CHECK, RELEASE };
  rate_t : enum { SHORT, LONG };
  -- How the current frame's end is found
  --   FOUND     the alignment word is at the expected end, or earlier
  --   LATER     expected short, found long, a tentative buffer is freed
  --   FALLBACK  no alignment word at any length, the frame keeps the
  --             expected length and the tentative buffer becomes the next frame
  --   LOSS      as FALLBACK, and the missed header is the fifth, so the next
  --             frame is aborted and lock is lost
  kind_t : enum { FOUND, LATER, FALLBACK, LOSS };
  phase_t : 0..FRAME_LONG;
  age_t : 0..FRAME_LONG + 2;
  time_t : 0..LATENCY_LONG;

  buffer_record_t : record
    state : state_t;
    id : id_t;             -- frame written by sync (data tag)
    to_release : time_t;   -- units to R, undefined in FREE and FILL
    seq : id_t;            -- stamp order, undefined in FREE and FILL
    slot : slot_t;         -- decode slot, DECODE only
  end;

var
  buffers : array [buffer_t] of buffer_record_t;
  slot_owner : array [slot_t] of buffer_t;   -- undefined when the slot is free

  -- sync
  locked : boolean;
  hunt : 0..RELOCK;                 -- units left before a relock can start a frame
  phase : phase_t;                  -- units since the current frame started
  kind : kind_t;
  rate : rate_t;                    -- length used for the current frame
  current : buffer_t;               -- undefined until granted
  current_id : id_t;
  deferred : boolean;               -- grant waits for the previous frame's decision
  tentative : buffer_t;             -- second copy while a length is undecided
  tentative_id : id_t;
  previous_valid : boolean;         -- ended, not yet closed
  previous : buffer_t;
  previous_id : id_t;
  previous_kind : kind_t;
  previous_rate : rate_t;
  previous_age : age_t;             -- units since its stamp
  next_id : id_t;

  -- ghosts for order
  close_seq : id_t;
  release_seq : id_t;

-- HELPERS
function frame_length(r : rate_t) : phase_t;
begin
  return (r = SHORT) ? FRAME_SHORT : FRAME_LONG;
end;

function latency(r : rate_t) : time_t;
begin
  return (r = SHORT) ? LATENCY_SHORT : LATENCY_LONG;
end;

function expected_end(k : kind_t; r : rate_t) : phase_t;
begin
  return (k = LATER) ? FRAME_SHORT : frame_length(r);
end;

function frame_end(k : kind_t; r : rate_t) : phase_t;
begin
  return (k = LATER) ? FRAME_LONG : frame_length(r);
end;

-- Age of a frame's stamp at its length decision and at its close
function decision_age(k : kind_t; r : rate_t) : age_t;
begin
  if k = FALLBACK | k = LOSS then
    return FRAME_LONG + 1 - frame_length(r);
  endif;
  return 1;
end;

function close_age(k : kind_t; r : rate_t) : age_t;
begin
  if k = FALLBACK | k = LOSS then
    return decision_age(k, r) + 1;
  endif;
  return CLOSE_DELAY;
end;

function closed(s : state_t) : boolean;
begin
  return s = DECODE | s = WAIT | s = CHECK | s = RELEASE;
end;

function free_buffer_exists() : boolean;
begin
  return exists b : buffer_t do buffers[b].state = FREE endexists;
end;

function later_seq(a : id_t; b : id_t) : boolean;
begin
  -- b comes after a among at most four frames in flight
  return (b + 8 - a) % 8 >= 1 & (b + 8 - a) % 8 <= 4;
end;

-- DUE EVENTS
function abort_due() : boolean;
begin
  return previous_valid & previous_kind = LATER
         & previous_age = decision_age(LATER, previous_rate)
         & !isundefined(tentative);
end;

function grant_due() : boolean;
begin
  return locked & isundefined(current)
         & ((phase = 0 & !deferred) | (phase = 1 & deferred))
         & !(ABORT_FIRST & abort_due());
end;

function tentative_due() : boolean;
begin
  return locked & kind != FOUND & isundefined(tentative)
         & phase = expected_end(kind, rate);
end;

function end_due() : boolean;
begin
  return locked & phase = frame_end(kind, rate) & !isundefined(current)
         & !tentative_due();
end;

function loss_due() : boolean;
begin
  return previous_valid & previous_kind = LOSS & locked
         & previous_age = decision_age(LOSS, previous_rate);
end;

function close_due() : boolean;
begin
  return previous_valid
         & previous_age = close_age(previous_kind, previous_rate)
         & !abort_due() & !loss_due();
end;

function timer_due() : boolean;
begin
  return exists b : buffer_t do
    closed(buffers[b].state)
    & ((buffers[b].to_release = CHECK_LEAD & buffers[b].state != CHECK
        & buffers[b].state != RELEASE)
       | (buffers[b].to_release = OUTPUT_LEAD & buffers[b].state = CHECK)
       | (buffers[b].to_release = 0))
  endexists;
end;

function forced_due() : boolean;
begin
  return exists b : buffer_t do
    (buffers[b].state = DECODE & buffers[b].to_release <= DONE_LEAD)
    | (buffers[b].state = CHECK & buffers[b].to_release <= CHECK_DONE_LEAD)
  endexists;
end;

-- SYNC
procedure start_frame(k : kind_t; r : rate_t);
begin
  phase := 0;
  kind := k;
  rate := r;
  undefine current;
  undefine current_id;
  deferred := false;
end;

procedure grant(b : buffer_t; var id : id_t);
begin
  assert buffers[b].state = FREE "granted buffer not free";
  buffers[b].state := FILL;
  buffers[b].id := next_id;
  id := next_id;
  next_id := (next_id + 1) % 8;
end;

procedure release_buffer(b : buffer_t);
begin
  buffers[b].state := FREE;
  undefine buffers[b].id;
  undefine buffers[b].to_release;
  undefine buffers[b].seq;
  undefine buffers[b].slot;
end;

ruleset b : buffer_t do

  rule "fill_start granted"
    grant_due() & buffers[b].state = FREE
  ==>
  begin
    current := b;
    grant(b, current_id);
  end;

  rule "tentative buffer granted"
    tentative_due() & buffers[b].state = FREE
  ==>
  begin
    tentative := b;
    grant(b, tentative_id);
  end;

end;

rule "no free buffer"
  (grant_due() | tentative_due()) & !free_buffer_exists()
==>
begin
  error "no free buffer at a frame start";
end;

ruleset k : kind_t; r : rate_t do
  rule "frame ends"
    end_due() & !previous_valid & (k != LATER | r = LONG)
  ==>
  begin
    previous_valid := true;
    previous := current;
    previous_id := current_id;
    previous_kind := kind;
    previous_rate := rate;
    previous_age := 0;
    if kind = FALLBACK | kind = LOSS then
      -- the copy that began at the expected end is the next frame
      start_frame(k, r);
      current := tentative;
      current_id := tentative_id;
      undefine tentative;
      undefine tentative_id;
    else
      start_frame(k, r);
      deferred := previous_kind = LATER;
    endif;
  end;

  rule "relock"
    !locked & hunt = 0 & (k != LATER | r = LONG)
  ==>
  begin
    locked := true;
    start_frame(k, r);
  end;
end;

rule "losing copy aborted"
  abort_due()
==>
begin
  assert buffers[tentative].state = FILL "abort of a buffer not in FILL";
  assert buffers[tentative].id = tentative_id "tentative copy overwritten";
  release_buffer(tentative);
  undefine tentative;
  undefine tentative_id;
end;

rule "lock lost"
  loss_due()
==>
begin
  assert !isundefined(current) "lock lost without a frame";
  assert buffers[current].state = FILL "abort of a buffer not in FILL";
  release_buffer(current);
  undefine current;
  undefine current_id;
  locked := false;
  hunt := RELOCK;
  undefine phase;
  undefine kind;
  undefine rate;
  deferred := false;
end;

ruleset s : slot_t do
  rule "close_valid"
    close_due() & isundefined(slot_owner[s])
  ==>
    var time : time_t;
  begin
    assert buffers[previous].state = FILL "close of a buffer not in FILL";
    assert buffers[previous].id = previous_id "frame data overwritten before close";
    time := latency(previous_rate) - previous_age;
    for c : buffer_t do
      if closed(buffers[c].state) then
        assert buffers[c].to_release < time "release not in stamp order";
      endif;
    endfor;
    buffers[previous].state := DECODE;
    buffers[previous].to_release := time;
    buffers[previous].seq := close_seq;
    buffers[previous].slot := s;
    slot_owner[s] := previous;
    close_seq := (close_seq + 1) % 8;
    previous_valid := false;
    undefine previous;
    undefine previous_id;
    undefine previous_kind;
    undefine previous_rate;
    undefine previous_age;
  end;
end;

rule "no decode slot"
  close_due() & !(exists s : slot_t do isundefined(slot_owner[s]) endexists)
==>
begin
  error "no decode slot at close";
end;

-- DECODER AND CHECK ENGINE
-- decode_done covers early stop and the stop at the deadline. It comes after
-- the last issued write has landed, at the latest DONE_LEAD before release.
ruleset b : buffer_t do

  rule "decode_done"
    buffers[b].state = DECODE
  ==>
  begin
    assert slot_owner[buffers[b].slot] = b "slot held by another buffer";
    undefine slot_owner[buffers[b].slot];
    undefine buffers[b].slot;
    buffers[b].state := WAIT;
  end;

  rule "check_start"
    closed(buffers[b].state) & buffers[b].to_release = CHECK_LEAD
    & buffers[b].state != CHECK & buffers[b].state != RELEASE
  ==>
  begin
    assert buffers[b].state = WAIT "frame still decoding at its check slot";
    assert !(exists c : buffer_t do buffers[c].state = CHECK endexists)
      "check slots overlap";
    buffers[b].state := CHECK;
  end;

  rule "check_done"
    buffers[b].state = CHECK & buffers[b].to_release < CHECK_LEAD
  ==>
  begin
    buffers[b].state := RELEASE;
  end;

  rule "release_start"
    closed(buffers[b].state) & buffers[b].to_release = OUTPUT_LEAD
    & buffers[b].state = CHECK
  ==>
  begin
    error "check not done at release_start";
  end;

  rule "release"
    closed(buffers[b].state) & buffers[b].to_release = 0
  ==>
  begin
    assert buffers[b].state = RELEASE "released frame not in RELEASE";
    assert buffers[b].seq = release_seq "frame released out of stamp order";
    assert !(exists c : buffer_t do
               closed(buffers[c].state) & c != b & buffers[c].to_release <= OUTPUT_LEAD
             endexists) "output windows overlap";
    release_seq := (release_seq + 1) % 8;
    release_buffer(b);
  end;

end;

-- TIME
-- Time jumps to the next scheduled event. Nothing else can happen between
-- two events, and decode_done and check_done can still fall between any two
-- of them, so no ordering is lost.
function distance(now : time_t; target : time_t; best : time_t) : time_t;
begin
  if now > target & now - target < best then
    return now - target;
  endif;
  return best;
end;

function next_event() : time_t;
  var best : time_t;
begin
  best := LATENCY_LONG;
  if locked then
    if isundefined(current) & deferred & phase < 1 then
      best := 1 - phase;
    endif;
    if kind != FOUND & isundefined(tentative) & phase < expected_end(kind, rate)
       & expected_end(kind, rate) - phase < best then
      best := expected_end(kind, rate) - phase;
    endif;
    if frame_end(kind, rate) - phase < best then
      best := frame_end(kind, rate) - phase;
    endif;
  elsif hunt > 0 then
    best := hunt;
  else
    best := 1;
  endif;
  if previous_valid then
    if previous_age < decision_age(previous_kind, previous_rate)
       & decision_age(previous_kind, previous_rate) - previous_age < best then
      best := decision_age(previous_kind, previous_rate) - previous_age;
    endif;
    if close_age(previous_kind, previous_rate) - previous_age < best then
      best := close_age(previous_kind, previous_rate) - previous_age;
    endif;
  endif;
  for b : buffer_t do
    if closed(buffers[b].state) then
      best := distance(buffers[b].to_release, DONE_LEAD, best);
      best := distance(buffers[b].to_release, CHECK_LEAD, best);
      best := distance(buffers[b].to_release, CHECK_DONE_LEAD, best);
      best := distance(buffers[b].to_release, OUTPUT_LEAD, best);
      best := distance(buffers[b].to_release, 0, best);
    endif;
  endfor;
  return best;
end;

procedure advance(delta : time_t);
begin
  if locked then
    assert phase + delta <= FRAME_LONG "frame overran";
    phase := phase + delta;
  elsif hunt > 0 then
    hunt := hunt - delta;
  endif;
  if previous_valid then
    previous_age := previous_age + delta;
  endif;
  for b : buffer_t do
    if closed(buffers[b].state) then
      buffers[b].to_release := buffers[b].to_release - delta;
    endif;
  endfor;
end;

function nothing_due() : boolean;
begin
  return !grant_due() & !tentative_due() & !end_due() & !abort_due()
         & !loss_due() & !close_due() & !timer_due() & !forced_due();
end;

rule "time passes"
  nothing_due()
==>
begin
  advance(next_event());
end;

-- START
startstate "reset"
begin
  for b : buffer_t do
    release_buffer(b);
  endfor;
  for s : slot_t do
    undefine slot_owner[s];
  endfor;
  locked := false;
  hunt := 0;
  undefine phase;
  undefine kind;
  undefine rate;
  undefine current;
  undefine current_id;
  deferred := false;
  undefine tentative;
  undefine tentative_id;
  previous_valid := false;
  undefine previous;
  undefine previous_id;
  undefine previous_kind;
  undefine previous_rate;
  undefine previous_age;
  next_id := 0;
  close_seq := 0;
  release_seq := 0;
end;

-- PROPERTIES
invariant "sync owns exactly the FILL buffers"
  forall b : buffer_t do
    (buffers[b].state = FILL)
    = ((!isundefined(current) & current = b)
       | (!isundefined(tentative) & tentative = b)
       | (previous_valid & previous = b))
  endforall;

invariant "sync pointers distinct"
  (isundefined(current) | isundefined(tentative) | current != tentative)
  & (isundefined(current) | !previous_valid | current != previous)
  & (isundefined(tentative) | !previous_valid | tentative != previous);

invariant "every DECODE buffer holds exactly its slot"
  forall b : buffer_t do
    buffers[b].state = DECODE
    -> (!isundefined(slot_owner[buffers[b].slot]) & slot_owner[buffers[b].slot] = b)
  endforall
  & forall s : slot_t do
    !isundefined(slot_owner[s]) -> (buffers[slot_owner[s]].state = DECODE
                                     & buffers[slot_owner[s]].slot = s)
  endforall;

invariant "deadlines in stamp order"
  forall a : buffer_t do forall b : buffer_t do
    (closed(buffers[a].state) & closed(buffers[b].state)
     & later_seq(buffers[a].seq, buffers[b].seq))
    -> buffers[a].to_release < buffers[b].to_release
  endforall endforall;

invariant "single check engine"
  forall a : buffer_t do forall b : buffer_t do
    (a != b & buffers[a].state = CHECK) -> buffers[b].state != CHECK
  endforall endforall;

liveness "every buffer can return to FREE"
  forall b : buffer_t do buffers[b].state = FREE endforall;
