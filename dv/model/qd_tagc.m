-- Tag cache pipeline

-- One bank with one set of WAYS ways, LINES tag lines of CHUNKS chunks, and one granule of a
-- 1-bit tag a chunk. The stages t1 to t6 of the design advance together in one clock rule,
-- which also dispatches at most one operation into t1. A fill outranks every other dispatch,
-- and the rest are chosen freely. The tag-line memory serves reads and writes from two separate
-- in-order queues, so a read that passed a write of its own line would return old tags. The
-- checker keeps at most one lookup a chunk and at most MAX_OUT lookups outstanding, and the
-- ghost holds the last tag stored to every chunk. The checker sends LOOKS lookups in all, the
-- walker runs only with WALK, and PROGRESS adds the proof that every lookup can always finish.
-- With ANSWER the lookups waiting on a fill are answered from the merged row as the fill
-- passes t5, and without it they are woken and run the pipeline again.

-- The cache never looks at a tag value, so only one chunk (WATCH_LINE, WATCH_CHUNK) is stored
-- with both values and every other store writes zero. A lost or stale tag of any chunk has a
-- twin run in which the watched chunk plays its part, because lines and chunks are symmetric.

const
  WAYS: 2;
  LINES: 3;
  CHUNKS: 2;
  MSHRS: 2;
  MAX_OUT: 2;
  LOOKS: 5;
  RQ_N: 3;
  WATCH_LINE: 0;
  WATCH_CHUNK: 0;
  WALK: true;
  PROGRESS: true;
  ANSWER: true;

type
  way_t: 0..WAYS-1;
  line_t: 0..LINES-1;
  chunk_t: 0..CHUNKS-1;
  mshr_t: 0..MSHRS-1;
  stage_t: 1..6;
  wait_t: 0..LINES*CHUNKS;
  bits_t: array [chunk_t] of boolean;

  row_t: record
    mask: bits_t;
    data: bits_t;
  end;

  kind_t: enum {OP_LOOK, OP_FILL, OP_WALK};

  op_t: record
    kind: kind_t;
    line: line_t;
    chunk: chunk_t;
    store: boolean;
    val: boolean;
    woken: mshr_t;
    way: way_t;
    mshr: mshr_t;
    fill: bits_t;
    dsnap: array [way_t] of line_t;
    alloc: boolean;
    evict: boolean;
    vline: line_t;
    retry: boolean;
    act: boolean;
    rsnap: row_t;
    wen: boolean;
    row: row_t;
    copy: row_t;
    done: boolean;
    rval: boolean;
  end;

  slot_state_t: enum {L_IDLE, L_PIPE, L_WAIT, L_READY};

  slot_t: record
    st: slot_state_t;
    store: boolean;
    val: boolean;
    mshr: mshr_t;
    woken: mshr_t;
  end;

  mshr_state_t: enum {M_WAIT, M_SENT, M_FILLING, M_FILLED};

  mshr_rec_t: record
    valid: boolean;
    line: line_t;
    way: way_t;
    st: mshr_state_t;
    waiters: wait_t;
  end;

  vb_state_t: enum {V_FILL, V_FSENT, V_READY, V_WSENT};

  vb_t: record
    valid: boolean;
    line: line_t;
    st: vb_state_t;
    data: bits_t;
    vmask: bits_t;
  end;

  rsrc_t: record
    to_vb: boolean;
    mshr: mshr_t;
    line: line_t;
  end;

  walk_kind_t: enum {W_FLUSH, W_FLUSH_INVALIDATE};

  walker_t: record
    busy: boolean;
    kind: walk_kind_t;
    next: 0..WAYS;
    inflight: boolean;
  end;

  fillreg_t: record
    valid: boolean;
    mshr: mshr_t;
    data: bits_t;
  end;

var
  -- cache
  valid: array [way_t] of boolean;
  dirty: array [way_t] of boolean;
  dir: array [way_t] of line_t;
  rows: array [way_t] of row_t;
  lru: way_t;
  mshr: array [mshr_t] of mshr_rec_t;
  vb: vb_t;
  fillreg: fillreg_t;
  pipe: array [stage_t] of op_t;
  walker: walker_t;

  -- tag-line memory
  mem: array [line_t] of bits_t;
  rq_n: 0..RQ_N;
  rq: array [0..RQ_N-1] of rsrc_t;
  wq_valid: boolean;
  wq_line: line_t;
  wq_data: bits_t;

  -- checker and ghost
  slot: array [line_t] of array [chunk_t] of slot_t;
  ghost: array [line_t] of bits_t;
  since: boolean;
  issued: 0..LOOKS;

-- Helpers

function busy_op(s: stage_t): boolean;
begin
  return !isundefined(pipe[s].kind);
end;

function has_way(s: stage_t): boolean;
begin
  if !busy_op(s) then return false; endif;
  return !pipe[s].retry;
end;

function outstanding(): wait_t;
var n: wait_t;
begin
  n := 0;
  for x: line_t do for c: chunk_t do
    if slot[x][c].st != L_IDLE then n := n + 1; endif;
  endfor endfor;
  return n;
end;

function pinned(w: way_t): boolean;
begin
  for s := 3 to 5 do
    if has_way(s) then
      if pipe[s].way = w then return true; endif;
    endif;
  endfor;
  return false;
end;

function held(w: way_t): boolean;
begin
  for m: mshr_t do
    if mshr[m].valid then
      if mshr[m].way = w then return true; endif;
    endif;
  endfor;
  return false;
end;

function vb_taken(): boolean;
begin
  if vb.valid then return true; endif;
  for s := 3 to 5 do
    if busy_op(s) then
      if pipe[s].evict | pipe[s].act then return true; endif;
    endif;
  endfor;
  return false;
end;

function full(b: bits_t): boolean;
begin
  for c: chunk_t do
    if !b[c] then return false; endif;
  endfor;
  return true;
end;

function pipe_empty(): boolean;
begin
  for s: stage_t do
    if busy_op(s) then return false; endif;
  endfor;
  return !fillreg.valid;
end;

-- A clock that moves nothing only stutters, so it is left out, and a state in which lookups wait
-- and no rule applies is a deadlock
function clock_moves(): boolean;
begin
  for s: stage_t do
    if busy_op(s) then return true; endif;
  endfor;
  for m: mshr_t do
    if mshr[m].valid then
      if mshr[m].st = M_WAIT then return true; endif;
    endif;
  endfor;
  if vb.valid then
    if vb.st = V_FILL | vb.st = V_READY then return true; endif;
  endif;
  return false;
end;

procedure free_mshr(m: mshr_t);
begin
  undefine mshr[m];
  mshr[m].valid := false;
end;

procedure clear_slot(x: line_t; c: chunk_t);
begin
  undefine slot[x][c];
  slot[x][c].st := L_IDLE;
end;

procedure new_op(var op: op_t; k: kind_t);
begin
  undefine op;
  op.kind := k;
  op.alloc := false;
  op.evict := false;
  op.retry := false;
  op.act := false;
  op.wen := false;
  op.done := false;
end;

procedure vb_take(x: line_t; r: row_t);
begin
  assert !vb.valid "the write-back buffer has room";
  vb.valid := true;
  vb.line := x;
  vb.vmask := r.mask;
  for c: chunk_t do
    vb.data[c] := r.mask[c] & r.data[c];
  endfor;
  if full(r.mask) then vb.st := V_READY; else vb.st := V_FILL; endif;
end;

-- Stage t2: compare, victim and allocation

procedure stage_t2(var op: op_t);
var tags: array [way_t] of line_t;
    hit: boolean;
    found: boolean;
    w: way_t;
begin
  -- forward the directory writes of t4, then of t3
  for i: way_t do tags[i] := op.dsnap[i]; endfor;
  undefine op.dsnap;
  for s := 4 to 3 by -1 do
    if has_way(s) then
      if pipe[s].alloc then tags[pipe[s].way] := pipe[s].line; endif;
    endif;
  endfor;

  if op.kind = OP_LOOK then
    hit := false;
    for i: way_t do
      if valid[i] & tags[i] = op.line then hit := true; w := i; endif;
    endfor;

    if !isundefined(op.woken) then
      assert hit "a woken lookup finds its line";
      mshr[op.woken].waiters := mshr[op.woken].waiters - 1;
      if mshr[op.woken].waiters = 0 & mshr[op.woken].st = M_FILLED then
        free_mshr(op.woken);
      endif;
      undefine op.woken;
    endif;

    if hit then
      op.way := w;
      lru := (w + 1) % WAYS;
    else
      -- victim: an invalid way, else the LRU way, else any, never pinned or held
      found := false;
      for i: way_t do
        if !found & !valid[i] & !pinned(i) & !held(i) then found := true; w := i; endif;
      endfor;
      if !found & !pinned(lru) & !held(lru) & (!dirty[lru] | !vb_taken()) then
        found := true;
        w := lru;
      endif;
      for i: way_t do
        if !found & !pinned(i) & !held(i) & (!dirty[i] | !vb_taken()) then
          found := true;
          w := i;
        endif;
      endfor;
      if found then
        op.way := w;
        op.alloc := true;
        op.evict := valid[w] & dirty[w];
        if op.evict then op.vline := tags[w]; endif;
        valid[w] := true;
        lru := (w + 1) % WAYS;
      else
        op.retry := true;
      endif;
    endif;

  elsif op.kind = OP_WALK then
    -- every line is in the range
    if valid[op.way] then
      if held(op.way) | pinned(op.way) | vb_taken() then
        op.retry := true;
      else
        op.act := true;
        op.line := tags[op.way];
        if walker.kind = W_FLUSH_INVALIDATE then valid[op.way] := false; endif;
      endif;
    endif;
  endif;
end;

-- Stage t4: forwarding, merge and outcome

procedure stage_t4(var op: op_t);
var r: row_t;
begin
  r := op.rsnap;
  undefine op.rsnap;
  for s := 6 to 5 by -1 do
    if has_way(s) then
      if pipe[s].wen & pipe[s].way = op.way then r := pipe[s].row; endif;
    endif;
  endfor;

  if op.kind = OP_LOOK then
    if op.alloc then
      if op.evict then op.copy := r; endif;
      for c: chunk_t do
        op.row.mask[c] := op.store & c = op.chunk;
        op.row.data[c] := op.store & c = op.chunk & op.val;
      endfor;
      op.wen := true;
      op.done := op.store;
    elsif op.store then
      op.row := r;
      op.row.mask[op.chunk] := true;
      op.row.data[op.chunk] := op.val;
      op.wen := true;
      op.done := true;
    elsif r.mask[op.chunk] then
      op.done := true;
      op.rval := r.data[op.chunk];
    endif;
  elsif op.kind = OP_FILL then
    for c: chunk_t do
      op.row.mask[c] := true;
      if r.mask[c] then op.row.data[c] := r.data[c]; else op.row.data[c] := op.fill[c]; endif;
    endfor;
    undefine op.fill;
    op.wen := true;
  elsif op.act then
    op.copy := r;
  endif;
end;

-- Stage t5: row write, state updates and results

procedure stage_t5(var op: op_t);
var x: line_t;
    c: chunk_t;
    found: boolean;
    m: mshr_t;
begin
  if op.wen then rows[op.way] := op.row; endif;

  if op.kind = OP_LOOK then
    x := op.line;
    c := op.chunk;
    if op.evict then vb_take(op.vline, op.copy); endif;
    if op.alloc then dirty[op.way] := op.store; endif;

    if op.retry then
      slot[x][c].st := L_READY;
    elsif op.done then
      if op.store then
        dirty[op.way] := true;
      else
        assert op.rval = ghost[x][c] "a check sees the last tag stored to its chunk";
      endif;
      clear_slot(x, c);
    else
      -- wait on the line's miss buffer, or on a new one
      found := false;
      for i: mshr_t do
        if mshr[i].valid then
          if mshr[i].way = op.way then
            assert mshr[i].st != M_FILLED & mshr[i].line = x "a waiting lookup finds an unfilled miss buffer of its line";
            found := true;
            m := i;
          endif;
        endif;
      endfor;
      for i: mshr_t do
        if !found & !mshr[i].valid then
          found := true;
          m := i;
          mshr[i].valid := true;
          mshr[i].line := x;
          mshr[i].way := op.way;
          mshr[i].st := M_WAIT;
          mshr[i].waiters := 0;
        endif;
      endfor;
      if found then
        mshr[m].waiters := mshr[m].waiters + 1;
        slot[x][c].st := L_WAIT;
        slot[x][c].mshr := m;
      else
        slot[x][c].st := L_READY;
      endif;
    endif;

  elsif op.kind = OP_FILL then
    m := op.mshr;
    mshr[m].st := M_FILLED;
    for y: line_t do for d: chunk_t do
      if slot[y][d].st = L_WAIT then
        if slot[y][d].mshr = m then
          if ANSWER then
            assert y = op.line & op.row.mask[d] "an answered lookup waited on the merged line";
            assert op.row.data[d] = ghost[y][d] "an answered check sees the last tag stored to its chunk";
            mshr[m].waiters := mshr[m].waiters - 1;
            clear_slot(y, d);
          else
            slot[y][d].st := L_READY;
            undefine slot[y][d].mshr;
            slot[y][d].woken := m;
          endif;
        endif;
      endif;
    endfor endfor;
    if mshr[m].waiters = 0 then free_mshr(m); endif;

  else
    walker.inflight := false;
    if !op.retry then
      if op.act & dirty[op.way] then
        vb_take(op.line, op.copy);
      endif;
      if op.act then dirty[op.way] := false; endif;
      walker.next := walker.next + 1;
    endif;
  endif;
end;

-- Tag-line requests of a cycle: one request, writes first, and a fill from the write-back buffer

procedure tl_side();
var sent: boolean;
begin
  sent := false;
  if vb.valid then
    if vb.st = V_READY & !wq_valid then
      wq_valid := true;
      wq_line := vb.line;
      wq_data := vb.data;
      vb.st := V_WSENT;
      sent := true;
    elsif vb.st = V_FILL & rq_n < RQ_N then
      rq[rq_n].to_vb := true;
      rq[rq_n].line := vb.line;
      rq_n := rq_n + 1;
      vb.st := V_FSENT;
      sent := true;
    endif;
  endif;
  for m: mshr_t do
    if mshr[m].valid then
      if mshr[m].st = M_WAIT then
        if vb.valid & vb.line = mshr[m].line then
          if !fillreg.valid & (vb.st = V_READY | vb.st = V_WSENT) then
            fillreg.valid := true;
            fillreg.mshr := m;
            fillreg.data := vb.data;
            mshr[m].st := M_FILLING;
          endif;
        elsif !sent & rq_n < RQ_N then
          rq[rq_n].to_vb := false;
          rq[rq_n].mshr := m;
          rq[rq_n].line := mshr[m].line;
          rq_n := rq_n + 1;
          mshr[m].st := M_SENT;
          sent := true;
        endif;
      endif;
    endif;
  endfor;
end;

-- One clock: every stage moves on and op enters t1

procedure clock(op: op_t);
begin
  -- the array reads of a cycle return the contents from before its writes
  if busy_op(1) then
    for i: way_t do pipe[1].dsnap[i] := dir[i]; endfor;
  endif;
  if has_way(3) then
    pipe[3].rsnap := rows[pipe[3].way];
  endif;

  if busy_op(2) then stage_t2(pipe[2]); endif;
  if has_way(4) then stage_t4(pipe[4]); endif;
  if busy_op(5) then stage_t5(pipe[5]); endif;
  if has_way(3) then
    if pipe[3].alloc then dir[pipe[3].way] := pipe[3].line; endif;
  endif;

  -- t6 keeps only its row write for forwarding
  undefine pipe[6];
  if busy_op(5) then
    if pipe[5].wen then
      pipe[6].kind := pipe[5].kind;
      pipe[6].retry := false;
      pipe[6].wen := true;
      pipe[6].way := pipe[5].way;
      pipe[6].row := pipe[5].row;
    endif;
  endif;
  for s := 5 to 2 by -1 do
    pipe[s] := pipe[s - 1];
  endfor;
  pipe[1] := op;
  tl_side();
end;

-- Clock with a dispatch

rule "clock with a fill"
  fillreg.valid
==>
var op: op_t;
begin
  new_op(op, OP_FILL);
  op.mshr := fillreg.mshr;
  op.way := mshr[fillreg.mshr].way;
  op.line := mshr[fillreg.mshr].line;
  op.fill := fillreg.data;
  undefine fillreg;
  fillreg.valid := false;
  clock(op);
end;

ruleset x: line_t; c: chunk_t; st: boolean; v: boolean do
  rule "clock with a new lookup from the checker"
    !fillreg.valid & slot[x][c].st = L_IDLE & outstanding() < MAX_OUT & issued < LOOKS & (st | !v) &
    (!v | (x = WATCH_LINE & c = WATCH_CHUNK))
  ==>
  var op: op_t;
  begin
    new_op(op, OP_LOOK);
    issued := issued + 1;
    op.line := x;
    op.chunk := c;
    op.store := st;
    slot[x][c].st := L_PIPE;
    slot[x][c].store := st;
    if st then
      op.val := v;
      slot[x][c].val := v;
      ghost[x][c] := v;
      if walker.busy & x = WATCH_LINE & c = WATCH_CHUNK then since := true; endif;
    endif;
    clock(op);
  end;
endruleset;

ruleset x: line_t; c: chunk_t do
  rule "clock with a lookup that runs again"
    !fillreg.valid & slot[x][c].st = L_READY
  ==>
  var op: op_t;
  begin
    new_op(op, OP_LOOK);
    op.line := x;
    op.chunk := c;
    op.store := slot[x][c].store;
    if op.store then op.val := slot[x][c].val; endif;
    if !isundefined(slot[x][c].woken) then op.woken := slot[x][c].woken; endif;
    undefine slot[x][c].woken;
    slot[x][c].st := L_PIPE;
    clock(op);
  end;
endruleset;

rule "clock with a walker operation"
  !fillreg.valid & walker.busy & !walker.inflight & walker.next < WAYS
==>
var op: op_t;
begin
  new_op(op, OP_WALK);
  op.way := walker.next;
  walker.inflight := true;
  clock(op);
end;

rule "clock with nothing dispatched"
  !fillreg.valid & clock_moves()
==>
var op: op_t;
begin
  undefine op;
  clock(op);
end;

-- A run ends when the checker has sent all its lookups and they are done
rule "checker done"
  issued = LOOKS & !walker.busy & outstanding() = 0
==>
begin
end;

-- Range walker

ruleset k: walk_kind_t do
  rule "range command"
    WALK & !walker.busy
  ==>
  begin
    walker.busy := true;
    walker.kind := k;
    walker.next := 0;
    walker.inflight := false;
    since := slot[WATCH_LINE][WATCH_CHUNK].st != L_IDLE & slot[WATCH_LINE][WATCH_CHUNK].store;
  end;
endruleset;

rule "walker skips a way with nothing to do"
  walker.busy & !walker.inflight & walker.next < WAYS
==>
begin
  if valid[walker.next] & (walker.kind = W_FLUSH_INVALIDATE | dirty[walker.next]) then
    -- the way is a candidate, so the walker must dispatch it
    return;
  endif;
  walker.next := walker.next + 1;
end;

rule "range done"
  walker.busy & !walker.inflight & walker.next = WAYS & !vb.valid
==>
begin
  assert since | mem[WATCH_LINE][WATCH_CHUNK] = ghost[WATCH_LINE][WATCH_CHUNK]
    "a flush writes back every store that reached the cache";
  undefine walker;
  walker.busy := false;
  undefine since;
end;

-- Tag-line memory

rule "memory returns a read"
  rq_n > 0
==>
var head: rsrc_t;
begin
  head := rq[0];
  if !head.to_vb & fillreg.valid then return; endif;
  for i := 0 to RQ_N - 2 do rq[i] := rq[i + 1]; endfor;
  undefine rq[RQ_N - 1];
  rq_n := rq_n - 1;
  if head.to_vb then
    assert vb.valid & vb.st = V_FSENT & vb.line = head.line "read data completes its write-back entry";
    for c: chunk_t do
      if !vb.vmask[c] then vb.data[c] := mem[head.line][c]; endif;
    endfor;
    vb.st := V_READY;
  else
    fillreg.valid := true;
    fillreg.mshr := head.mshr;
    fillreg.data := mem[head.line];
    mshr[head.mshr].st := M_FILLING;
  endif;
end;

rule "memory takes a write"
  wq_valid
==>
begin
  mem[wq_line] := wq_data;
  wq_valid := false;
  undefine wq_line;
  undefine wq_data;
  assert vb.valid & vb.st = V_WSENT "a write response frees the write-back entry";
  undefine vb;
  vb.valid := false;
end;

startstate "empty cache, carve-out all zero"
begin
  undefine mshr;
  undefine vb;
  undefine fillreg;
  undefine pipe;
  undefine walker;
  undefine rq;
  undefine wq_line;
  undefine wq_data;
  undefine slot;
  undefine since;
  for w: way_t do
    valid[w] := false;
    dirty[w] := false;
    dir[w] := 0;
    for c: chunk_t do
      rows[w].mask[c] := false;
      rows[w].data[c] := false;
    endfor;
  endfor;
  lru := 0;
  issued := 0;
  for m: mshr_t do mshr[m].valid := false; endfor;
  vb.valid := false;
  fillreg.valid := false;
  walker.busy := false;
  rq_n := 0;
  wq_valid := false;
  for x: line_t do
    for c: chunk_t do
      mem[x][c] := false;
      ghost[x][c] := false;
      slot[x][c].st := L_IDLE;
    endfor;
  endfor;
end;

-- Properties

-- The newest tag of every chunk can be found: in a valid line that holds the nibble, else in the
-- write-back buffer, else in the write on its way, else in the carve-out.
function visible(x: line_t; c: chunk_t): boolean;
begin
  for w: way_t do
    if valid[w] & dir[w] = x & rows[w].mask[c] then return rows[w].data[c]; endif;
  endfor;
  if vb.valid then
    if vb.line = x & (vb.vmask[c] | vb.st = V_READY | vb.st = V_WSENT) then return vb.data[c]; endif;
  endif;
  if wq_valid then
    if wq_line = x then return wq_data[c]; endif;
  endif;
  return mem[x][c];
end;

invariant "no stored tag is lost"
  !pipe_empty() |
  forall x: line_t do forall c: chunk_t do
    (slot[x][c].st != L_IDLE & slot[x][c].store) | visible(x, c) = ghost[x][c]
  endforall endforall;

invariant "a miss buffer holds a valid line of its own"
  forall m: mshr_t do
    !mshr[m].valid | valid[mshr[m].way]
  endforall;

invariant "no read of a line while its write waits for its response"
  forall i: 0..RQ_N-1 do
    i >= rq_n | !wq_valid | rq[i].line != wq_line
  endforall;

liveness "every lookup can get its result and every walk can end"
  !PROGRESS |
  !walker.busy & forall x: line_t do forall c: chunk_t do slot[x][c].st = L_IDLE endforall endforall;

-- Coverage of the cases the properties must meet

cover "a store hits a line whose fill and victim write-back are both pending"
  LOOKS < 4 |
  exists m: mshr_t do
    mshr[m].valid & (mshr[m].st = M_WAIT | mshr[m].st = M_SENT) & vb.valid &
    busy_op(5) & pipe[5].kind = OP_LOOK & pipe[5].store & !pipe[5].retry & pipe[5].way = mshr[m].way
  endexists;

cover "a miss takes its line from the write-back buffer"
  fillreg.valid & vb.valid & mshr[fillreg.mshr].line = vb.line;

cover "a row is forwarded from t5"
  has_way(4) & has_way(5) & pipe[4].way = pipe[5].way & pipe[5].wen;

cover "a row is forwarded from t6"
  has_way(4) & has_way(6) & pipe[4].way = pipe[6].way & pipe[6].wen;

cover "a partial dirty victim is completed by a read"
  vb.valid & vb.st = V_FSENT;
