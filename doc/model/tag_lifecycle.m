-- Tag lifecycle message model

const
  NUM_TAGS: 3;
  NUM_SLOTS: 2;
  PIECES: 2;
  STALE_MAX: 2;
  RESERVE: 1;
  SKID_DEPTH: 2;
  -- quarantine ends by accounting its bytes (true) or at the final completion (false)
  QUAR_BY_ACCOUNT: true;
  -- a function reset cancels queued reissues
  RESET_CANCELS_REISSUE: true;
  -- the deadline is armed when the controller takes the request, and the wheel skips a tag in the skid
  ARM_AT_ACCEPT: true;
  -- a function reset cancels reads that hold a tag but have not entered the skid
  RESET_CANCELS_HELD: true;

type
  tag_t: 0..NUM_TAGS-1;
  slot_t: 0..NUM_SLOTS-1;
  piece_t: 0..PIECES-1;
  count_t: 0..PIECES;
  tag_state_t: enum { T_FREE, T_HELD, T_ACTIVE, T_QUAR };
  slot_state_t: enum { S_FREE, S_WAIT, S_DONE };
  stale_t: 0..STALE_MAX;

var
  tag_state: array [tag_t] of tag_state_t;
  tag_slot: array [tag_t] of slot_t;
  tag_next: array [tag_t] of count_t;
  tag_left: array [tag_t] of count_t;
  tag_reissued: array [tag_t] of boolean;
  -- broadcast into the request skid, not yet taken by the controller
  tag_skid: array [tag_t] of boolean;
  slot_state: array [slot_t] of slot_state_t;
  slot_error: array [slot_t] of boolean;
  slot_reissue: array [slot_t] of boolean;
  -- completions in flight: of the tag's current read, and of reads it left
  net_fresh: array [tag_t] of array [piece_t] of boolean;
  net_stale: array [tag_t] of array [piece_t] of stale_t;

-- Count free tags
function free_tags(): 0..NUM_TAGS;
var n: 0..NUM_TAGS;
begin
  n := 0;
  for t: tag_t do
    if tag_state[t] = T_FREE then n := n + 1; endif;
  endfor;
  return n;
end;

procedure free_tag(t: tag_t);
begin
  tag_state[t] := T_FREE;
  undefine tag_slot[t];
  undefine tag_next[t];
  tag_left[t] := 0;
  tag_reissued[t] := false;
end;

-- Count requests waiting in the skid
function skid_used(): 0..NUM_TAGS;
var n: 0..NUM_TAGS;
begin
  n := 0;
  for t: tag_t do
    if tag_skid[t] then n := n + 1; endif;
  endfor;
  return n;
end;

-- Count completions in flight for a tag
function in_flight(t: tag_t): 0..PIECES*(STALE_MAX+1);
var n: 0..PIECES*(STALE_MAX+1);
begin
  n := 0;
  for p: piece_t do
    if net_fresh[t][p] then n := n + 1; endif;
    n := n + net_stale[t][p];
  endfor;
  return n;
end;

-- Send every piece of a read under a tag
procedure send(t: tag_t);
begin
  for p: piece_t do
    assert !net_fresh[t][p] "two reads in flight on one tag";
    net_fresh[t][p] := true;
  endfor;
end;

-- Send the pieces of a read that its tag has already left
procedure send_stale(t: tag_t);
begin
  for p: piece_t do
    assert net_stale[t][p] < STALE_MAX "stale bound";
    net_stale[t][p] := net_stale[t][p] + 1;
  endfor;
end;

-- Mark the completions of a tag that left its read
procedure make_stale(t: tag_t);
begin
  for p: piece_t do
    if net_fresh[t][p] then
      assert net_stale[t][p] < STALE_MAX "stale bound";
      net_fresh[t][p] := false;
      net_stale[t][p] := net_stale[t][p] + 1;
    endif;
  endfor;
end;

-- Checker receives one completion
procedure receive(t: tag_t; p: piece_t; stale: boolean);
var s: slot_t;
begin
  switch tag_state[t]
  case T_FREE:
    error "completion for a free tag";
  case T_HELD:
    error "completion for a tag not yet broadcast";
  case T_QUAR:
    if QUAR_BY_ACCOUNT then
      tag_left[t] := tag_left[t] - 1;
      if tag_left[t] = 0 then free_tag(t); endif;
    else
      if p = PIECES - 1 then free_tag(t); endif;
    endif;
  case T_ACTIVE:
    if p = tag_next[t] then
      assert !stale "completion of an earlier read accepted";
      s := tag_slot[t];
      tag_next[t] := tag_next[t] + 1;
      if tag_next[t] = PIECES then
        slot_state[s] := S_DONE;
      endif;
    endif;
  endswitch;
end;

-- Take a tag for a read ahead of the skid
procedure hold(t: tag_t; s: slot_t; reissued: boolean);
begin
  tag_state[t] := T_HELD;
  tag_slot[t] := s;
  tag_next[t] := 0;
  tag_left[t] := 0;
  tag_reissued[t] := reissued;
end;

-- Quarantine a tag with the pieces it still expects
procedure quarantine(t: tag_t);
begin
  tag_left[t] := PIECES - tag_next[t];
  tag_state[t] := T_QUAR;
  make_stale(t);
  undefine tag_slot[t];
  undefine tag_next[t];
  tag_reissued[t] := false;
end;

startstate
begin
  for t: tag_t do
    free_tag(t);
    tag_skid[t] := false;
  endfor;
  for s: slot_t do
    slot_state[s] := S_FREE;
    slot_error[s] := false;
    slot_reissue[s] := false;
  endfor;
  for t: tag_t do
    for p: piece_t do
      net_fresh[t][p] := false;
      net_stale[t][p] := 0;
    endfor;
  endfor;
end;

-- New read: takes a slot and a tag, leaving the reserve for reissues
ruleset s: slot_t; t: tag_t do
  rule "take"
    slot_state[s] = S_FREE & !slot_reissue[s] & tag_state[t] = T_FREE & free_tags() > RESERVE
  ==>
  begin
    slot_state[s] := S_WAIT;
    slot_error[s] := false;
    hold(t, s, false);
  end;
endruleset;

-- Broadcast into the skid. It may also wait here for NP credit, which the model leaves free.
ruleset t: tag_t do
  rule "enter skid"
    tag_state[t] = T_HELD & skid_used() < SKID_DEPTH
  ==>
  begin
    assert !tag_skid[t] "tag already in the skid";
    tag_state[t] := T_ACTIVE;
    tag_skid[t] := true;
  end;
endruleset;

-- Controller takes a request from the skid, in any order
ruleset t: tag_t do
  rule "accept"
    tag_skid[t]
  ==>
  begin
    tag_skid[t] := false;
    switch tag_state[t]
    case T_ACTIVE:
      send(t);
    case T_QUAR:
      send_stale(t);
    else
      error "request sent for a free tag";
    endswitch;
  end;
endruleset;

-- Reissue under any free tag
ruleset s: slot_t; t: tag_t do
  rule "reissue"
    slot_reissue[s] & tag_state[t] = T_FREE
  ==>
  begin
    assert slot_state[s] = S_WAIT "reissue for a slot that no longer waits";
    for u: tag_t do
      assert !((tag_state[u] = T_ACTIVE | tag_state[u] = T_HELD) & tag_slot[u] = s) "slot already has an active tag";
    endfor;
    slot_reissue[s] := false;
    hold(t, s, true);
  end;
endruleset;

-- Switch loses a completion
ruleset t: tag_t; p: piece_t do
  rule "drop"
    net_fresh[t][p]
  ==>
  begin
    net_fresh[t][p] := false;
  end;

  rule "drop stale"
    net_stale[t][p] > 0
  ==>
  begin
    net_stale[t][p] := net_stale[t][p] - 1;
  end;
endruleset;

-- Completion reaches the checker, in any order
ruleset t: tag_t; p: piece_t do
  rule "deliver"
    net_fresh[t][p]
  ==>
  begin
    net_fresh[t][p] := false;
    receive(t, p, false);
  end;

  rule "deliver stale"
    net_stale[t][p] > 0
  ==>
  begin
    net_stale[t][p] := net_stale[t][p] - 1;
    receive(t, p, true);
  end;
endruleset;

-- Deadline of an active read
ruleset t: tag_t do
  rule "expire"
    tag_state[t] = T_ACTIVE & tag_next[t] < PIECES & (!tag_skid[t] | !ARM_AT_ACCEPT)
  ==>
  var s: slot_t;
  begin
    s := tag_slot[t];
    if !tag_reissued[t] then
      quarantine(t);
      slot_reissue[s] := true;
    else
      quarantine(t);
      slot_state[s] := S_DONE;
      slot_error[s] := true;
    endif;
  end;
endruleset;

-- Quarantine deadline, never shorter than the longest completion delay
ruleset t: tag_t do
  rule "quarantine end"
    tag_state[t] = T_QUAR & in_flight(t) = 0 & (!tag_skid[t] | !ARM_AT_ACCEPT)
  ==>
  begin
    free_tag(t);
  end;
endruleset;

-- Release a done read in order of completion
ruleset s: slot_t do
  rule "release"
    slot_state[s] = S_DONE
  ==>
  begin
    for t: tag_t do
      if tag_state[t] = T_ACTIVE & tag_slot[t] = s then
        free_tag(t);
      endif;
    endfor;
    slot_state[s] := S_FREE;
    slot_error[s] := false;
  end;
endruleset;

-- Function reset: cancel reads ahead of the skid, quarantine every active tag, free every slot
rule "function reset"
  true
==>
begin
  for t: tag_t do
    if tag_state[t] = T_ACTIVE then quarantine(t); endif;
    if tag_state[t] = T_HELD & RESET_CANCELS_HELD then free_tag(t); endif;
  endfor;
  for s: slot_t do
    slot_state[s] := S_FREE;
    slot_error[s] := false;
    if RESET_CANCELS_REISSUE then slot_reissue[s] := false; endif;
  endfor;
end;

invariant "a free tag has no completion in flight"
  forall t: tag_t do
    tag_state[t] = T_FREE -> in_flight(t) = 0
  endforall;

invariant "one active tag per slot"
  forall t: tag_t do
    forall u: tag_t do
      (t != u & (tag_state[t] = T_ACTIVE | tag_state[t] = T_HELD) & (tag_state[u] = T_ACTIVE | tag_state[u] = T_HELD))
        -> tag_slot[t] != tag_slot[u]
    endforall
  endforall;

invariant "an active tag's slot waits"
  forall t: tag_t do
    (tag_state[t] = T_ACTIVE | tag_state[t] = T_HELD) -> slot_state[tag_slot[t]] != S_FREE
  endforall;

invariant "a tag in the skid is not free"
  forall t: tag_t do
    tag_skid[t] -> tag_state[t] != T_FREE
  endforall;

invariant "a tag ahead of the skid has no completion in flight"
  forall t: tag_t do
    (tag_state[t] = T_HELD | (tag_state[t] = T_ACTIVE & tag_skid[t])) -> in_flight(t) = 0
  endforall;

invariant "a done read without error has every piece"
  forall t: tag_t do
    (tag_state[t] = T_ACTIVE & slot_state[tag_slot[t]] = S_DONE) -> tag_next[t] = PIECES
  endforall;
