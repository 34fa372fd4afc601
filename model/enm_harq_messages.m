-- one remote node and one hub process, answers may be lost and reordered and
-- bursts may be lost but keep their order

const
  NumFrames: 4;
  SeqMod: 2;
  NumIncs: 3;
  MaxTx: 3;
  ChanCap: 2;
  NodeBudget: 4;

type
  frame_t: 0 .. NumFrames - 1;
  node_frame_t: 0 .. NumFrames;
  seq_t: 0 .. SeqMod - 1;
  inc_t: 0 .. NumIncs - 1;
  count_t: 0 .. MaxTx;
  budget_t: 0 .. NodeBudget;
  slot_t: 0 .. ChanCap - 1;

  answer_e: enum { Ack, Dup, Nack, Fail, Busy, Timeout };
  proc_e: enum { Idle, Counting, Active };
  content_e: enum { Clean, Mixed };

  burst_t: record
    fid: frame_t;
    inc: inc_t;
    erased: boolean;
  end;

  answer_t: record
    kind: answer_e;
    seq: seq_t;
    next_inc: inc_t;
    fid: frame_t;
  end;

var
  -- channels, undefined slots are empty
  up: array [slot_t] of burst_t;
  down: array [slot_t] of answer_t;

  -- node
  node_fid: node_frame_t;
  node_inc: inc_t;
  node_waiting: boolean;
  node_budget: budget_t;

  -- hub process entry
  state: proc_e;
  seq: seq_t;
  dlv_valid: boolean;
  dlv_seq: seq_t;
  count: count_t;
  mask: array [inc_t] of boolean;
  last_named: inc_t;

  -- buffer content and decode in progress
  content: content_e;
  content_fid: frame_t;
  decoding: boolean;
  dec_fid: frame_t;
  dec_abandoned: boolean;

  -- ghost state
  delivered: array [frame_t] of boolean;
  reached: array [frame_t] of boolean;
  dlv_fid: frame_t;
  proc_fid: frame_t;
  finished: boolean;
  owed: boolean;

function seq_of(f: frame_t): seq_t;
begin
  return f % SeqMod;
end;

function up_free(): boolean;
begin
  for i: slot_t do
    if isundefined(up[i].fid) then
      return true;
    endif;
  endfor;
  return false;
end;

function down_free(): boolean;
begin
  for i: slot_t do
    if isundefined(down[i].kind) then
      return true;
    endif;
  endfor;
  return false;
end;

function chan_empty(): boolean;
begin
  for i: slot_t do
    if !isundefined(up[i].fid) | !isundefined(down[i].kind) then
      return false;
    endif;
  endfor;
  return true;
end;

-- bursts of one node share the acoustic path, so they are lost but never overtake
procedure drop_burst(n: slot_t);
begin
  for i: slot_t do
    if i >= n & i < ChanCap - 1 then
      up[i] := up[i + 1];
    endif;
  endfor;
  undefine up[ChanCap - 1];
end;

-- channel delay and the hub's hold of a frame are shorter than the reuse of a
-- sequence number
function stale_in_flight(f: frame_t): boolean;
begin
  for i: slot_t do
    if !isundefined(up[i].fid) then
      if up[i].fid != f & seq_of(up[i].fid) = seq_of(f) then
        return true;
      endif;
    endif;
    if !isundefined(down[i].kind) then
      if down[i].fid != f & down[i].seq = seq_of(f) then
        return true;
      endif;
    endif;
  endfor;
  if state = Active & proc_fid != f & seq = seq_of(f) then
    return true;
  endif;
  return false;
end;

-- a full answer channel loses the answer, as the acoustic link can
procedure answer(k: answer_e; s: seq_t; n: inc_t; f: frame_t);
var
  done: boolean;
begin
  if k = Timeout then
    assert !decoding "timeout of a locked buffer";
  else
    assert owed "answer without a burst";
    owed := false;
  endif;
  done := false;
  for i: slot_t do
    if !done & isundefined(down[i].kind) then
      down[i].kind := k;
      down[i].seq := s;
      down[i].next_inc := n;
      down[i].fid := f;
      done := true;
    endif;
  endfor;
end;

function next_named(): inc_t;
var
  n: inc_t;
begin
  for i: inc_t do
    if !mask[i] then
      return i;
    endif;
  endfor;
  if last_named = NumIncs - 1 then
    n := 0;
  else
    n := last_named + 1;
  endif;
  return n;
end;

procedure clear_mask();
begin
  for i: inc_t do
    mask[i] := false;
  endfor;
end;

procedure go_idle(keep_record: boolean);
begin
  state := Idle;
  undefine seq;
  undefine count;
  undefine last_named;
  undefine content;
  undefine content_fid;
  undefine proc_fid;
  clear_mask();
  if !keep_record then
    dlv_valid := false;
    undefine dlv_seq;
  endif;
end;

procedure combine(f: frame_t; i: inc_t);
begin
  if isundefined(content) then
    content := Clean;
    content_fid := f;
  elsif content = Clean & content_fid != f then
    content := Mixed;
    undefine content_fid;
  endif;
  mask[i] := true;
end;

procedure start_decode(f: frame_t; abandoned: boolean);
begin
  decoding := true;
  dec_fid := f;
  dec_abandoned := abandoned;
end;

-- erased first transmission of a new frame
procedure enter_counting(b: burst_t);
begin
  go_idle(false);
  if MaxTx = 1 then
    answer(Fail, seq_of(b.fid), 0, b.fid);
  else
    state := Counting;
    seq := seq_of(b.fid);
    proc_fid := b.fid;
    count := 1;
    answer(Nack, seq_of(b.fid), 0, b.fid);
  endif;
end;

-- new frame into a fresh or restarted buffer
procedure new_frame(b: burst_t; abandoned: boolean; c: count_t);
begin
  go_idle(false);
  state := Active;
  seq := seq_of(b.fid);
  proc_fid := b.fid;
  count := c;
  last_named := 0;
  combine(b.fid, b.inc);
  start_decode(b.fid, abandoned);
end;

-- the hub's rules for one burst, busy decides whether the pool has a buffer
procedure resolve(b: burst_t; busy: boolean);
var
  s: seq_t;
begin
  s := seq_of(b.fid);
  reached[b.fid] := true;
  assert !owed "burst resolved while an earlier one is unanswered";
  owed := true;
  if state = Idle & dlv_valid & dlv_seq = s then
    -- a duplicate is the delivered frame, or every burst sent since was lost
    for g: frame_t do
      if g > dlv_fid & g < b.fid then
        assert !reached[g] "duplicate taken for a new frame";
      endif;
    endfor;
    assert b.fid >= dlv_fid "stale burst of an older frame reached the hub";
    answer(Dup, s, 0, b.fid);
    return;
  endif;
  if dlv_valid & dlv_seq != s then
    dlv_valid := false;
    undefine dlv_seq;
  endif;

  if state = Idle | (state = Counting & seq != s) then
    if b.inc != 0 then
      answer(Nack, s, 0, b.fid);
    elsif b.erased then
      enter_counting(b);
    elsif busy then
      answer(Busy, s, 0, b.fid);
    else
      new_frame(b, false, 1);
    endif;
  elsif state = Counting & seq = s then
    if b.inc != 0 then
      answer(Nack, s, 0, b.fid);
    elsif b.erased then
      if count + 1 >= MaxTx then
        go_idle(false);
        answer(Fail, s, 0, b.fid);
      else
        count := count + 1;
        answer(Nack, s, 0, b.fid);
      endif;
    elsif busy then
      answer(Busy, s, 0, b.fid);
    else
      new_frame(b, false, count + 1);
    endif;
  elsif state = Active & seq = s then
    if b.erased then
      if count + 1 >= MaxTx then
        go_idle(false);
        answer(Fail, s, 0, b.fid);
      else
        count := count + 1;
        last_named := next_named();
        answer(Nack, s, last_named, b.fid);
      endif;
    else
      count := count + 1;
      combine(b.fid, b.inc);
      start_decode(b.fid, false);
    endif;
  elsif state = Active & seq != s then
    if b.inc != 0 then
      answer(Nack, s, 0, b.fid);
    elsif b.erased then
      enter_counting(b);
    else
      new_frame(b, true, 1);
    endif;
  else
    error "burst unexpected in this process state";
  endif;
end;

startstate
begin
  undefine up;
  undefine down;
  node_fid := 0;
  node_inc := 0;
  node_waiting := false;
  node_budget := NodeBudget;
  undefine seq;
  undefine count;
  undefine last_named;
  undefine content;
  undefine content_fid;
  undefine dec_fid;
  undefine dec_abandoned;
  undefine dlv_seq;
  undefine dlv_fid;
  state := Idle;
  dlv_valid := false;
  clear_mask();
  decoding := false;
  for f: frame_t do
    delivered[f] := false;
    reached[f] := false;
  endfor;
  undefine proc_fid;
  finished := false;
  owed := false;
end;

-- node sends its next increment; a frame reuses a sequence number only once no
-- message of the older frame with that number is in flight
rule "node sends"
  node_fid < NumFrames & !node_waiting & node_budget > 0 & up_free() &
  !stale_in_flight(node_fid)
==>
var
  done: boolean;
begin
  done := false;
  for i: slot_t do
    if !done & isundefined(up[i].fid) then
      up[i].fid := node_fid;
      up[i].inc := node_inc;
      up[i].erased := false;
      done := true;
    endif;
  endfor;
  node_budget := node_budget - 1;
  node_waiting := true;
end;

rule "node times out and resends"
  node_fid < NumFrames & node_waiting
==>
begin
  node_waiting := false;
end;

-- the node waits out the hub's lifetime before it gives a frame up, and a
-- counting process has no lifetime
rule "node gives up the frame"
  node_fid < NumFrames & !node_waiting & node_budget = 0 &
  !(state = Active & proc_fid = node_fid)
==>
begin
  node_fid := node_fid + 1;
  node_inc := 0;
  node_budget := NodeBudget;
end;

ruleset i: slot_t do
  rule "channel loses a burst"
    !isundefined(up[i].fid)
  ==>
  begin
    drop_burst(i);
  end;

  rule "channel loses an answer"
    !isundefined(down[i].kind)
  ==>
  begin
    undefine down[i];
  end;


  rule "node takes an answer"
    !isundefined(down[i].kind)
  ==>
  var
    a: answer_t;
  begin
    a := down[i];
    undefine down[i];
    if node_fid = NumFrames | a.seq != seq_of(node_fid) | node_budget = NodeBudget then
      -- stale answer of an earlier frame, or nothing of this frame sent yet
    else
      assert a.fid = node_fid "answer of an older frame with the same sequence number";
      switch a.kind
      case Ack, Dup:
        node_fid := node_fid + 1;
        node_inc := 0;
        node_budget := NodeBudget;
        node_waiting := false;
      case Fail:
        node_fid := node_fid + 1;
        node_inc := 0;
        node_budget := NodeBudget;
        node_waiting := false;
      case Nack:
        node_inc := a.next_inc;
        node_waiting := false;
      case Busy, Timeout:
        node_inc := 0;
        node_waiting := false;
      else
        error "answer unexpected at the node";
      endswitch;
    endif;
  end;
endruleset;

ruleset erased: boolean; busy: boolean do
  rule "hub takes a burst"
    !isundefined(up[0].fid) & !decoding
  ==>
  var
    b: burst_t;
  begin
    b := up[0];
    drop_burst(0);
    b.erased := erased;
    resolve(b, busy);
  end;
endruleset;

ruleset pass: boolean do
  rule "decode outcome"
    decoding
  ==>
  begin
    decoding := false;
    if pass & content = Clean then
      assert content_fid = dec_fid "delivered frame differs from the burst's frame";
      assert !delivered[content_fid] "frame delivered twice";
      delivered[content_fid] := true;
      dlv_fid := content_fid;
      answer(Ack, seq, 0, dec_fid);
      go_idle(false);
      dlv_valid := true;
      dlv_seq := seq_of(dlv_fid);
    elsif count >= MaxTx then
      answer(Fail, seq, 0, dec_fid);
      go_idle(false);
    else
      last_named := next_named();
      answer(Nack, seq, last_named, dec_fid);
    endif;
    undefine dec_fid;
    undefine dec_abandoned;
  end;
endruleset;

rule "all frames done"
  node_fid = NumFrames & !decoding & chan_empty()
==>
begin
  -- a state change keeps the end of the run from reading as a deadlock
  finished := !finished;
end;

rule "buffer lifetime reached"
  state = Active & !decoding
==>
begin
  answer(Timeout, seq, 0, proc_fid);
  go_idle(false);
end;

invariant "every resolved burst is answered once"
  owed = decoding;

invariant "an unlocked active frame is below the maximum count"
  (state = Active & !decoding) -> count < MaxTx;

invariant "a decode runs only on an active process"
  decoding -> state = Active;

invariant "received mask and buffer content agree"
  state = Active -> !isundefined(content);

invariant "counting and active processes hold a count"
  state != Idle -> (count >= 1 & count <= MaxTx);
