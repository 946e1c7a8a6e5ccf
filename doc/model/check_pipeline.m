-- Checker, writer and scoreboard pipeline, cycle by cycle

const
  PIECES: 4;
  QUEUE_DEPTH: 3;
  HIGH_WATER: 2;
  RPT_MAX: 5;
  -- forward the entry written in the previous cycle into the compare stage
  FORWARD_WRITTEN: true;
  -- a UR is reported as all bytes not yet accepted, behind earlier writes
  UR_AS_REPORT: true;

type
  count_t: 0..PIECES;
  bank_t: 0..1;
  qcount_t: 0..QUEUE_DEPTH;
  rpt_idx_t: 0..RPT_MAX-1;
  kind_t: enum { K_NONE, K_DATA, K_UR, K_EXPIRE };
  stage_t: record
    kind: kind_t;
    value: count_t;
  end;
  rpt_t: record
    kind: kind_t;
    pend: array [bank_t] of boolean;
  end;

var
  -- completer
  sent: count_t;
  ur_sent: boolean;
  reissued: boolean;

  -- checker progress entry (pieces still expected) and its pipeline
  ram_remaining: count_t;
  read_data: count_t;
  stage_read: kind_t;
  stage_cmp: kind_t;
  stage_wr: stage_t;
  written: stage_t;

  -- writer: bank write queues and reports in checker order
  queue: array [bank_t] of qcount_t;
  rpt: array [rpt_idx_t] of rpt_t;
  rpt_count: 0..RPT_MAX;

  -- scoreboard
  sb_remaining: count_t;
  sb_done: boolean;
  sb_error: boolean;

  -- ghost: pieces whose writes are all performed and reported
  performed: count_t;

procedure clear_stage(var s: stage_t);
begin
  s.kind := K_NONE;
  s.value := 0;
end;

procedure clear_report(var r: rpt_t);
begin
  r.kind := K_NONE;
  for b: bank_t do r.pend[b] := false; endfor;
end;

-- Queue a report, with one write in each bank for data
procedure push_report(k: kind_t);
begin
  assert rpt_count < RPT_MAX "report bound";
  rpt[rpt_count].kind := k;
  for b: bank_t do
    rpt[rpt_count].pend[b] := (k = K_DATA);
    if k = K_DATA then
      assert queue[b] < QUEUE_DEPTH "bank write queue overflow";
      queue[b] := queue[b] + 1;
    endif;
  endfor;
  rpt_count := rpt_count + 1;
end;

-- Drop the oldest report
procedure pop_report();
begin
  for i: rpt_idx_t do
    if i < RPT_MAX - 1 then rpt[i] := rpt[i + 1]; endif;
  endfor;
  clear_report(rpt[RPT_MAX - 1]);
  rpt_count := rpt_count - 1;
end;

-- Scoreboard takes one report
procedure score(k: kind_t);
begin
  switch k
  case K_DATA:
    performed := performed + 1;
    assert sb_remaining > 0 "report past the read's end";
    sb_remaining := sb_remaining - 1;
    if sb_remaining = 0 then
      assert !sb_done "read done twice";
      assert performed = PIECES "read done with bytes not written";
      sb_done := true;
    endif;
  case K_UR:
    assert !sb_done "read done twice";
    for i: rpt_idx_t do
      assert !(i < rpt_count & rpt[i].kind = K_DATA) "read done with an earlier write queued";
    endfor;
    sb_done := true;
    sb_error := true;
  case K_EXPIRE:
    sb_remaining := PIECES;
    performed := 0;
  endswitch;
end;

procedure init();
begin
  sent := 0;
  ur_sent := false;
  reissued := false;
  ram_remaining := PIECES;
  read_data := PIECES;
  stage_read := K_NONE;
  stage_cmp := K_NONE;
  clear_stage(stage_wr);
  clear_stage(written);
  for b: bank_t do queue[b] := 0; endfor;
  for i: rpt_idx_t do clear_report(rpt[i]); endfor;
  rpt_count := 0;
  sb_remaining := PIECES;
  sb_done := false;
  sb_error := false;
  performed := 0;
end;

startstate
begin
  init();
end;

-- One clock: the environment picks the input and the banks the egress reads
ruleset input: kind_t; egress0: boolean; egress1: boolean do
  rule "clock"
    ((input = K_NONE) |
     (!sb_done & input = K_DATA & !ur_sent & sent < PIECES) |
     (!sb_done & input = K_UR & !ur_sent & sent < PIECES) |
     (!sb_done & input = K_EXPIRE & !reissued))
  ==>
  var value: count_t;
      next_wr: stage_t;
      egress: array [bank_t] of boolean;
      found: boolean;
      ram_before: count_t;
      prev_written: stage_t;
  begin
    ram_before := ram_remaining;
    prev_written := written;
    egress[0] := egress0;
    egress[1] := egress1;

    -- Report the oldest item whose writes are all performed
    if rpt_count > 0 then
      if !rpt[0].pend[0] & !rpt[0].pend[1] then
        score(rpt[0].kind);
        pop_report();
      endif;
    endif;

    -- Perform one access per bank, the egress read wins below the mark
    for b: bank_t do
      if queue[b] > 0 & (!egress[b] | queue[b] >= HIGH_WATER) then
        queue[b] := queue[b] - 1;
        found := false;
        for i: rpt_idx_t do
          if !found & i < rpt_count & rpt[i].pend[b] then
            rpt[i].pend[b] := false;
            found := true;
          endif;
        endfor;
        assert found "write without a report";
      endif;
    endfor;

    -- Write stage: update the entry, hand the item to the writer
    if stage_wr.kind != K_NONE then
      ram_remaining := stage_wr.value;
      if stage_wr.kind = K_UR & !UR_AS_REPORT then
        score(K_UR);
      else
        push_report(stage_wr.kind);
      endif;
    endif;
    written := stage_wr;

    -- Compare stage with forwarding from the later stages
    clear_stage(next_wr);
    if stage_cmp != K_NONE then
      if stage_wr.kind != K_NONE then
        value := stage_wr.value;
      elsif FORWARD_WRITTEN & prev_written.kind != K_NONE then
        value := prev_written.value;
      else
        value := read_data;
      endif;
      switch stage_cmp
      case K_DATA:
        if value > 0 then
          next_wr.kind := K_DATA;
          next_wr.value := value - 1;
        endif;
      case K_UR:
        if value > 0 then
          next_wr.kind := K_UR;
          next_wr.value := 0;
        endif;
      case K_EXPIRE:
        if value > 0 then
          next_wr.kind := K_EXPIRE;
          next_wr.value := PIECES;
        endif;
      endswitch;
    endif;
    stage_wr := next_wr;

    -- Read stage samples the entry before this cycle's write lands
    stage_cmp := stage_read;
    read_data := ram_before;
    stage_read := input;

    -- Completer
    switch input
    case K_DATA:
      sent := sent + 1;
    case K_UR:
      ur_sent := true;
    case K_EXPIRE:
      reissued := true;
      sent := 0;
      ur_sent := false;
    endswitch;
  end;
endruleset;

-- Start the next read once this one is done and the pipeline is empty
rule "next read"
  sb_done & stage_read = K_NONE & stage_cmp = K_NONE & stage_wr.kind = K_NONE & rpt_count = 0
==>
begin
  init();
end;

liveness "every read can finish"
  sb_done;
