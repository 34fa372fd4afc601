-- manager pipeline, one clock edge per "clock" rule: issue reads the process
-- table, the read data is registered two cycles later and the decision writes
-- the table and the pool in the third cycle after issue

const
  NumLinks: 2;
  ProcsPerLink: 2;
  NumProcs: NumLinks * ProcsPerLink;
  NumBufs: 2;
  Share: 1;

type
  link_t: 0 .. NumLinks - 1;
  pid_t: 0 .. NumProcs - 1;
  buf_t: 0 .. NumBufs - 1;
  slot_t: 0 .. ProcsPerLink - 1;
  held_t: 0 .. NumBufs;
  owed_t: 0 .. NumLinks * Share;

  proc_e: enum { Idle, Counting, Active };
  op_e: enum { OpRelease, OpBurst, OpTimeout, OpFlush };
  ctx_e: enum { CtxIdle, CtxResolve, CtxCombine, CtxDecode, CtxRelease };

  -- how the burst's row of the rules resolves, drawn at the decision
  row_e: enum { RowNoChange, RowCounting, RowNew, RowCombine, RowRestart,
                RowAbandonCounting, RowErasedFail };

  entry_t: record
    state: proc_e;
    buf_id: buf_t;
  end;

  stage_t: record
    valid: boolean;
    op: op_e;
    pid: pid_t;
    tbuf: buf_t;
    entry: entry_t;
  end;

  pool_t: record
    alloc: boolean;
    locked: boolean;
    reached: boolean;
    owner: pid_t;
  end;

var
  table: array [pid_t] of entry_t;
  pool: array [buf_t] of pool_t;

  s1: stage_t;
  s2: stage_t;
  s3: stage_t;
  s4: stage_t;

  -- registered pool summaries
  tcand_valid: boolean;
  tcand_buf: buf_t;
  tcand_pid: pid_t;
  owed_link_q: array [link_t] of owed_t;
  owed_total_q: owed_t;

  -- the one burst in flight and its decode
  ctx: ctx_e;
  cur_pid: pid_t;
  desc_valid: boolean;
  desc_pid: pid_t;
  release_valid: boolean;

  -- flush sweep
  flush_active: boolean;
  flush_link: link_t;
  flush_slot: slot_t;
  flush_issued: boolean;

function link_of(p: pid_t): link_t;
begin
  return p / ProcsPerLink;
end;

function held(l: link_t): held_t;
var
  n: held_t;
begin
  n := 0;
  for b: buf_t do
    if pool[b].alloc & link_of(pool[b].owner) = l then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function free_count(): held_t;
var
  n: held_t;
begin
  n := 0;
  for b: buf_t do
    if !pool[b].alloc then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function owed(l: link_t): owed_t;
begin
  if held(l) < Share then
    return Share - held(l);
  endif;
  return 0;
end;

function owed_sum(): owed_t;
var
  n: owed_t;
begin
  n := 0;
  for l: link_t do
    n := n + owed_link_q[l];
  endfor;
  return n;
end;

function lowest_free(): buf_t;
begin
  for b: buf_t do
    if !pool[b].alloc then
      return b;
    endif;
  endfor;
  error "no free buffer";
end;

function any_free(): boolean;
begin
  for b: buf_t do
    if !pool[b].alloc then
      return true;
    endif;
  endfor;
  return false;
end;

-- same-process stall: an operation waits while its process is in flight
function in_flight(p: pid_t): boolean;
begin
  return (s1.valid & s1.pid = p) | (s2.valid & s2.pid = p) |
         (s3.valid & s3.pid = p) | (s4.valid & s4.pid = p);
end;

function same_entry(a: entry_t; b: entry_t): boolean;
begin
  if a.state != b.state then
    return false;
  endif;
  if a.state = Active then
    return a.buf_id = b.buf_id;
  endif;
  return true;
end;

procedure free_buf(b: buf_t; p: pid_t);
begin
  assert pool[b].alloc & pool[b].owner = p "freeing a buffer the process does not own";
  assert !pool[b].locked "a locked buffer is freed";
  pool[b].alloc := false;
  pool[b].locked := false;
  pool[b].reached := false;
  undefine pool[b].owner;
end;

procedure grant_buf(b: buf_t; p: pid_t);
begin
  assert !pool[b].alloc "an allocated buffer is granted";
  assert !pool[b].locked "a locked buffer is granted";
  pool[b].alloc := true;
  pool[b].locked := true;
  pool[b].reached := false;
  pool[b].owner := p;
end;

procedure set_idle(p: pid_t);
begin
  table[p].state := Idle;
  undefine table[p].buf_id;
end;

procedure clear_stage(var s: stage_t);
begin
  s.valid := false;
  undefine s.op;
  undefine s.pid;
  undefine s.tbuf;
  undefine s.entry;
end;

-- decision in the third cycle after issue
procedure decide(row: row_e; pass: boolean; expire_fail: boolean);
var
  p: pid_t;
  e: entry_t;
  b: buf_t;
  grant: boolean;
  l: link_t;
begin
  p := s3.pid;
  e := s3.entry;
  assert same_entry(e, table[p]) "the decision reads a stale table entry";

  switch s3.op
  case OpBurst:
    assert ctx = CtxResolve & cur_pid = p "burst decision out of turn";
    l := link_of(p);
    assert owed_link_q[l] = owed(l) "registered share of the burst's link is stale";
    for k: link_t do
      assert owed_link_q[k] = owed(k) "registered shares are stale";
    endfor;
    assert owed_total_q = owed_sum() "registered owed total is stale";
    grant := any_free() & (held(l) < Share | free_count() > owed_total_q - owed_link_q[l]);

    if e.state = Active then
      switch row
      case RowCombine, RowRestart:
        pool[e.buf_id].locked := true;
        if row = RowRestart then
          pool[e.buf_id].reached := false;
        endif;
        ctx := CtxCombine;
      case RowAbandonCounting:
        free_buf(e.buf_id, p);
        table[p].state := Counting;
        undefine table[p].buf_id;
        ctx := CtxIdle;
      case RowErasedFail:
        free_buf(e.buf_id, p);
        set_idle(p);
        ctx := CtxIdle;
      else
        ctx := CtxIdle;
      endswitch;
    else
      switch row
      case RowCounting:
        table[p].state := Counting;
        ctx := CtxIdle;
      case RowNew:
        if grant then
          b := lowest_free();
          grant_buf(b, p);
          table[p].state := Active;
          table[p].buf_id := b;
          ctx := CtxCombine;
        else
          ctx := CtxIdle;
        endif;
      case RowErasedFail:
        set_idle(p);
        ctx := CtxIdle;
      else
        ctx := CtxIdle;
      endswitch;
    endif;
    if ctx = CtxIdle then
      undefine cur_pid;
    endif;

  case OpRelease:
    assert ctx = CtxRelease & cur_pid = p "release out of turn";
    assert e.state = Active "release of a process without a buffer";
    assert pool[e.buf_id].locked & pool[e.buf_id].owner = p "release of a buffer not locked for the process";
    pool[e.buf_id].locked := false;
    if pass | expire_fail | pool[e.buf_id].reached then
      free_buf(e.buf_id, p);
      set_idle(p);
    endif;
    ctx := CtxIdle;
    undefine cur_pid;

  case OpTimeout:
    b := s3.tbuf;
    if pool[b].alloc & pool[b].owner = p & !pool[b].locked & pool[b].reached &
       e.state = Active & e.buf_id = b then
      free_buf(b, p);
      set_idle(p);
    endif;

  case OpFlush:
    if e.state = Active then
      assert !pool[e.buf_id].locked "flush of a locked buffer";
      free_buf(e.buf_id, p);
    endif;
    set_idle(p);
  endswitch;
end;

startstate
begin
  for p: pid_t do
    table[p].state := Idle;
    undefine table[p].buf_id;
  endfor;
  for b: buf_t do
    pool[b].alloc := false;
    pool[b].locked := false;
    pool[b].reached := false;
    undefine pool[b].owner;
  endfor;
  clear_stage(s1);
  clear_stage(s2);
  clear_stage(s3);
  clear_stage(s4);
  tcand_valid := false;
  undefine tcand_buf;
  undefine tcand_pid;
  for l: link_t do
    owed_link_q[l] := Share;
  endfor;
  owed_total_q := NumLinks * Share;
  ctx := CtxIdle;
  undefine cur_pid;
  desc_valid := false;
  undefine desc_pid;
  release_valid := false;
  flush_active := false;
  undefine flush_link;
  undefine flush_slot;
  flush_issued := false;
end;

-- environment

ruleset p: pid_t do
  rule "descriptor arrives"
    ctx = CtxIdle & !desc_valid
  ==>
  begin
    desc_valid := true;
    desc_pid := p;
  end;
endruleset;

rule "combine done, job taken"
  ctx = CtxCombine
==>
begin
  ctx := CtxDecode;
end;

rule "decode outcome returned"
  ctx = CtxDecode
==>
begin
  ctx := CtxRelease;
  release_valid := true;
end;

ruleset b: buf_t do
  rule "buffer age reaches the lifetime"
    pool[b].alloc & !pool[b].reached
  ==>
  begin
    pool[b].reached := true;
  end;
endruleset;

ruleset l: link_t do
  rule "flush starts"
    !flush_active
  ==>
  begin
    flush_active := true;
    flush_link := l;
    flush_slot := 0;
    flush_issued := false;
  end;
endruleset;

-- one clock edge

ruleset row: row_e; pass: boolean; expire_fail: boolean do
  rule "clock"
    (s3.valid | (!pass & !expire_fail & row = RowNoChange)) &
    (!s3.valid | ((s3.op = OpBurst | row = RowNoChange) &
                  (s3.op = OpRelease | (!pass & !expire_fail)) &
                  !(pass & expire_fail)))
  ==>
  var
    n1: stage_t;
    port_free: boolean;
    release_go: boolean;
    burst_wait: boolean;
    burst_go: boolean;
    timeout_go: boolean;
    flush_pid: pid_t;
    flush_go: boolean;
    old_pool: array [buf_t] of pool_t;
    old_owed: array [link_t] of owed_t;
    next_owed: array [link_t] of owed_t;
  begin
    old_pool := pool;
    old_owed := owed_link_q;
    for l: link_t do
      next_owed[l] := owed(l);
    endfor;

    -- issue, using this cycle's registers
    clear_stage(n1);
    port_free := !s3.valid;
    release_go := port_free & release_valid & !in_flight(cur_pid);
    burst_wait := desc_valid & ctx = CtxIdle;
    burst_go := !release_go & port_free & burst_wait & !s1.valid & !s2.valid;
    timeout_go := !release_go & !burst_wait & port_free & tcand_valid &
                  !in_flight(tcand_pid);
    if flush_active & !flush_issued then
      flush_pid := flush_link * ProcsPerLink + flush_slot;
      flush_go := !release_go & !burst_wait & !timeout_go & port_free &
                  !in_flight(flush_pid) & !(ctx != CtxIdle & cur_pid = flush_pid);
    else
      flush_go := false;
    endif;

    if release_go then
      n1.valid := true;
      n1.op := OpRelease;
      n1.pid := cur_pid;
      release_valid := false;
    elsif burst_go then
      n1.valid := true;
      n1.op := OpBurst;
      n1.pid := desc_pid;
      cur_pid := desc_pid;
      ctx := CtxResolve;
      desc_valid := false;
      undefine desc_pid;
    elsif timeout_go then
      n1.valid := true;
      n1.op := OpTimeout;
      n1.pid := tcand_pid;
      n1.tbuf := tcand_buf;
    elsif flush_go then
      n1.valid := true;
      n1.op := OpFlush;
      n1.pid := flush_pid;
      if flush_slot = ProcsPerLink - 1 then
        flush_issued := true;
      else
        flush_slot := flush_slot + 1;
      endif;
    endif;
    if n1.valid then
      n1.entry := table[n1.pid];
    endif;

    -- decision in s3
    if s3.valid then
      decide(row, pass, expire_fail);
    endif;

    -- flush done once its last step is decided
    if flush_active & flush_issued & s3.valid & s3.op = OpFlush &
       s3.pid = flush_link * ProcsPerLink + ProcsPerLink - 1 then
      flush_active := false;
      undefine flush_link;
      undefine flush_slot;
      flush_issued := false;
    endif;

    -- registered summaries from the pool before this edge
    tcand_valid := false;
    undefine tcand_buf;
    undefine tcand_pid;
    for b: buf_t do
      if !tcand_valid & old_pool[b].alloc & !old_pool[b].locked & old_pool[b].reached then
        tcand_valid := true;
        tcand_buf := b;
        tcand_pid := old_pool[b].owner;
      endif;
    endfor;
    owed_total_q := 0;
    for l: link_t do
      owed_total_q := owed_total_q + old_owed[l];
    endfor;
    owed_link_q := next_owed;

    -- advance
    s4 := s3;
    if s4.valid then
      undefine s4.op;
      undefine s4.tbuf;
      undefine s4.entry;
    endif;
    s3 := s2;
    s2 := s1;
    s1 := n1;
  end;
endruleset;

invariant "no buffer is held by two processes"
  forall p: pid_t do
    forall q: pid_t do
      (p != q & table[p].state = Active & table[q].state = Active) ->
        table[p].buf_id != table[q].buf_id
    endforall
  endforall;

invariant "table and pool agree"
  forall b: buf_t do
    pool[b].alloc ->
      (table[pool[b].owner].state = Active & table[pool[b].owner].buf_id = b)
  endforall &
  forall p: pid_t do
    table[p].state = Active ->
      (pool[table[p].buf_id].alloc & pool[table[p].buf_id].owner = p)
  endforall;

invariant "only the buffer of the burst in flight is locked"
  forall b: buf_t do
    pool[b].locked ->
      (pool[b].alloc & ctx != CtxIdle & pool[b].owner = cur_pid)
  endforall;

liveness "the burst in flight is answered"
  ctx = CtxIdle;

liveness "a flush ends"
  !flush_active;

liveness "a buffer past its lifetime is freed"
  forall b: buf_t do
    !(pool[b].alloc & pool[b].reached)
  endforall;
