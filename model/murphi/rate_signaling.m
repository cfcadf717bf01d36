const
  RATE_MAX : 1;         -- rate indices 0..RATE_MAX, RATE_MAX is the reset rate
  FALSE_MAX : 1;        -- falsely accepted control words in one run
  SKEW_MAX : 2;         -- frames one direction may run ahead of the other
  SETTLE_MAX : 12;      -- frames of clean link within which a request is in use
  CHECK_ALIGN : true;   -- a confirmed frame's length is settled by the next alignment word

type
  rate_t : 0..RATE_MAX;
  count_t : 0..3;
  run_t : 0..2;
  peer_t : 0..1;
  skew_t : -SKEW_MAX..SKEW_MAX;
  settle_t : 0..SETTLE_MAX;
  word_status_t : enum { WORD_GOOD, WORD_LOST, WORD_FALSE };

  -- CURRENT, NEXT and COUNTDOWN of one control word
  rate_state_t : record
    current : rate_t;
    next : rate_t;
    countdown : count_t;
  end;

  transmitter_t : record
    state : rate_state_t;  -- state of the frame being sent
    pending : boolean;
    recommend : rate_t;    -- REQUEST sent to the far end
  end;

  receiver_t : record
    state : rate_state_t;  -- last accepted or predicted word
    peer_request : rate_t;
    candidate : rate_t;    -- undefined while run is 0
    run : run_t;           -- consecutive accepted words carrying candidate
    last_rate : rate_t;    -- rate of the last delivered frame
  end;

-- Direction d runs from transmitter[d] to receiver[d]. Peer p owns
-- transmitter[p] and receiver[1 - p], so transmitter[p] follows
-- receiver[1 - p].peer_request.
var
  transmitter : array [peer_t] of transmitter_t;
  receiver : array [peer_t] of receiver_t;
  sent : array [peer_t] of rate_state_t;   -- last word sent, for the message check
  clean : boolean;                         -- no more lost or false words, recommenders hold
  settle : array [peer_t] of settle_t;     -- frames since clean, undefined before
  false_count : 0..FALSE_MAX;
  lead : skew_t;                           -- frames of direction 0 minus direction 1

-- ADVANCE WITHOUT A WORD
function advance(s : rate_state_t) : rate_state_t;
  var t : rate_state_t;
begin
  if s.countdown > 0 then
    t.current := s.current;
    t.next := s.next;
    t.countdown := s.countdown - 1;
  else
    t.current := s.next;
    t.next := s.next;
    t.countdown := 0;
  endif;
  return t;
end;

-- TRANSMITTER FRAME START
function announce(p : peer_t) : boolean;
begin
  return !transmitter[p].pending
         & receiver[1 - p].peer_request != transmitter[p].state.current;
end;

function genuine_word(p : peer_t) : rate_state_t;
  var word : rate_state_t;
begin
  word := transmitter[p].state;
  if announce(p) then
    word.next := receiver[1 - p].peer_request;
    word.countdown := 3;
  endif;
  return word;
end;

function wrong_word(p : peer_t; current : rate_t; next : rate_t;
                    countdown : count_t; request : rate_t) : boolean;
  var word : rate_state_t;
begin
  word := genuine_word(p);
  return word.current != current | word.next != next
         | word.countdown != countdown | transmitter[p].recommend != request;
end;

procedure start_frame(p : peer_t);
begin
  if announce(p) then
    transmitter[p].state := genuine_word(p);
    transmitter[p].pending := true;
  endif;
end;

-- TRANSMITTER FRAME END
procedure end_frame(p : peer_t);
begin
  if transmitter[p].pending then
    if transmitter[p].state.countdown = 0 then
      transmitter[p].state.current := transmitter[p].state.next;
      transmitter[p].pending := false;
    else
      transmitter[p].state.countdown := transmitter[p].state.countdown - 1;
    endif;
  endif;
end;

-- REQUEST FILTER
procedure take_request(d : peer_t; request : rate_t);
begin
  if request = receiver[d].peer_request then
    receiver[d].run := 0;
    undefine receiver[d].candidate;
  elsif receiver[d].run > 0 & request = receiver[d].candidate then
    if receiver[d].run = 2 then
      receiver[d].peer_request := request;
      receiver[d].run := 0;
      undefine receiver[d].candidate;
    else
      receiver[d].run := receiver[d].run + 1;
    endif;
  else
    receiver[d].candidate := request;
    receiver[d].run := 1;
  endif;
end;

-- ONE FRAME ON DIRECTION d
-- heard and heard_request are what the receiver decoded when status is
-- WORD_GOOD or WORD_FALSE. Alignment words are always found where frames end
-- and never elsewhere.
procedure frame(d : peer_t; status : word_status_t; heard : rate_state_t; heard_request : rate_t);
  var word : rate_state_t;
  var frame_rate : rate_t;
  var predicted : rate_state_t;
  var expected : rate_t;
  var length_rate : rate_t;
  var used_rate : rate_t;
  var confirmed : boolean;
  var accepted : boolean;
begin
  start_frame(d);
  word := transmitter[d].state;
  frame_rate := word.current;

  -- Message check: a genuine word seen by a receiver that is in step must be
  -- the predicted word or the start of a new announcement.
  predicted := advance(receiver[d].state);
  expected := predicted.current;
  if status = WORD_GOOD & receiver[d].state = sent[d] then
    if word = predicted then
    elsif predicted.countdown = 0 & predicted.next = predicted.current
          & word.current = predicted.current & word.countdown = 3
          & word.next != word.current then
    else
      error "unexpected control word";
    endif;
  endif;

  -- Length decision. A confirmed frame keeps its word even when the next
  -- alignment word moves its end, and the decoder gets the length found.
  confirmed := status != WORD_LOST & heard.current = expected;
  if confirmed then
    if CHECK_ALIGN then
      length_rate := frame_rate;
    else
      length_rate := heard.current;
    endif;
    accepted := true;
  else
    length_rate := frame_rate;
    accepted := status != WORD_LOST & heard.current = length_rate;
  endif;

  if accepted then
    receiver[d].state := heard;
    take_request(d, heard_request);
  else
    receiver[d].state := predicted;
  endif;
  used_rate := length_rate;

  assert length_rate = frame_rate "frame delivered with a wrong length";
  assert used_rate = frame_rate "peers disagree on the rate of a delivered frame";
  receiver[d].last_rate := used_rate;

  sent[d] := word;
  end_frame(d);
  if clean then
    if settle[d] < SETTLE_MAX then
      settle[d] := settle[d] + 1;
    endif;
  endif;
  if d = 0 then
    lead := lead + 1;
  else
    lead := lead - 1;
  endif;
end;

-- RULES
ruleset d : peer_t do

  rule "word received"
    (d = 0 & lead < SKEW_MAX) | (d = 1 & lead > -SKEW_MAX)
  ==>
  begin
    frame(d, WORD_GOOD, genuine_word(d), transmitter[d].recommend);
  end;

  rule "word lost"
    !clean & ((d = 0 & lead < SKEW_MAX) | (d = 1 & lead > -SKEW_MAX))
  ==>
    var heard : rate_state_t;
  begin
    heard.current := 0;
    heard.next := 0;
    heard.countdown := 0;
    frame(d, WORD_LOST, heard, 0);
  end;

  ruleset current : rate_t; next : rate_t; countdown : count_t; request : rate_t do
    rule "word falsely accepted"
      !clean & false_count < FALSE_MAX
      & ((d = 0 & lead < SKEW_MAX) | (d = 1 & lead > -SKEW_MAX))
      & wrong_word(d, current, next, countdown, request)
    ==>
      var heard : rate_state_t;
    begin
      heard.current := current;
      heard.next := next;
      heard.countdown := countdown;
      false_count := false_count + 1;
      frame(d, WORD_FALSE, heard, request);
    end;
  end;

  ruleset value : rate_t do
    rule "recommender changes"
      !clean & transmitter[d].recommend != value
    ==>
    begin
      transmitter[d].recommend := value;
    end;
  end;

end;

rule "link becomes clean"
  !clean
==>
begin
  clean := true;
  settle[0] := 0;
  settle[1] := 0;
end;

-- START
startstate "reset"
begin
  for p : peer_t do
    transmitter[p].state.current := RATE_MAX;
    transmitter[p].state.next := RATE_MAX;
    transmitter[p].state.countdown := 0;
    transmitter[p].pending := false;
    transmitter[p].recommend := RATE_MAX;
    receiver[p].state := transmitter[p].state;
    receiver[p].peer_request := RATE_MAX;
    undefine receiver[p].candidate;
    receiver[p].run := 0;
    receiver[p].last_rate := RATE_MAX;
    sent[p] := transmitter[p].state;
    undefine settle[p];
  endfor;
  clean := false;
  false_count := 0;
  lead := 0;
end;

-- PROPERTIES
invariant "idle change fields"
  forall p : peer_t do
    !transmitter[p].pending
    -> (transmitter[p].state.next = transmitter[p].state.current
        & transmitter[p].state.countdown = 0)
  endforall;

invariant "change never altered during its countdown"
  forall p : peer_t do
    transmitter[p].pending -> transmitter[p].state.next != transmitter[p].state.current
  endforall;

invariant "requested rate in use after a clean stretch"
  forall p : peer_t do
    (clean & settle[p] = SETTLE_MAX)
    -> (transmitter[p].state.current = transmitter[1 - p].recommend
        & receiver[p].last_rate = transmitter[1 - p].recommend
        & receiver[1 - p].peer_request = transmitter[1 - p].recommend)
  endforall;
