-- Tag cache pipeline

-- One bank with one set of WAYS ways, LINES tag lines of CHUNKS chunks, and GRANS granules of a
-- 1-bit tag a chunk. The stages t1 to t6 of the design advance together in one clock rule,
-- which also dispatches at most one operation into t1. A fill outranks every other dispatch,
-- and the rest are chosen freely. The tag-line memory serves reads and writes from two separate
-- in-order queues, so a read that passed a write of its own line would return old tags. The
-- checker keeps at most one lookup a chunk that the cache has not accepted and at most MAX_OUT
-- lookups outstanding, and the ghost holds the last tag stored to every granule. A check or fetch
-- that waits on a miss buffer is accepted, and the checker may then send later lookups of its
-- chunk. The checker sends LOOKS lookups in all, the walker runs only with WALK, and PROGRESS adds
-- the proof that every lookup can always finish. With RAW_FILL an accepted lookup is answered from
-- the nibbles it found valid and the raw fill, and without it from the merged row, as the cache
-- did before lookups were accepted.

-- The cache never looks at a tag value, so only one granule (WATCH_LINE, WATCH_CHUNK,
-- WATCH_GRAN) is stored with both values and every other store writes zero. A lost or stale tag
-- of any granule has a twin run in which the watched granule plays its part, because lines,
-- chunks and granules are symmetric.

const
  WAYS: 2;
  LINES: 3;
  CHUNKS: 2;
  GRANS: 2;
  MSHRS: 2;
  MAX_OUT: 2;
  LOOKS: 5;
  RQ_N: 3;
  WATCH_LINE: 0;
  WATCH_CHUNK: 0;
  WATCH_GRAN: 0;
  WALK: true;
  PROGRESS: true;
  RAW_FILL: true;

type
  way_t: 0..WAYS-1;
  line_t: 0..LINES-1;
  chunk_t: 0..CHUNKS-1;
  gran_t: 0..GRANS-1;
  nib_t: 0..CHUNKS*GRANS-1;
  mshr_t: 0..MSHRS-1;
  stage_t: 1..6;
  count_t: 0..MAX_OUT;
  waiter_t: 0..MAX_OUT-1;
  bits_t: array [nib_t] of boolean;
  cbits_t: array [gran_t] of boolean;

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
    gran: gran_t;
    val: boolean;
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
    known: cbits_t;
    kval: cbits_t;
  end;

  slot_state_t: enum {L_IDLE, L_PIPE, L_READY};

  slot_t: record
    st: slot_state_t;
    store: boolean;
    gran: gran_t;
    val: boolean;
  end;

  -- Accepted lookup waiting on a fill, with the nibbles of its chunk that it found valid
  waiter_rec_t: record
    valid: boolean;
    line: line_t;
    chunk: chunk_t;
    mshr: mshr_t;
    known: cbits_t;
    kval: cbits_t;
    expect: cbits_t;
  end;

  mshr_state_t: enum {M_WAIT, M_SENT, M_FILLING};

  mshr_rec_t: record
    valid: boolean;
    line: line_t;
    way: way_t;
    st: mshr_state_t;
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
  waiter: array [waiter_t] of waiter_rec_t;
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

function outstanding(): count_t;
var n: count_t;
begin
  n := 0;
  for x: line_t do for c: chunk_t do
    if slot[x][c].st != L_IDLE then n := n + 1; endif;
  endfor endfor;
  for i: waiter_t do
    if waiter[i].valid then n := n + 1; endif;
  endfor;
  return n;
end;

function nib(c: chunk_t; g: gran_t): nib_t;
begin
  return c * GRANS + g;
end;

-- A miss buffer holds the line, so its fill is outstanding
function fill_held(x: line_t): boolean;
begin
  for m: mshr_t do
    if mshr[m].valid then
      if mshr[m].line = x then return true; endif;
    endif;
  endfor;
  return false;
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
  assert !fill_held(x) "a line with a fill outstanding is never written back";
  vb.valid := true;
  vb.line := x;
  vb.vmask := r.mask;
  for n: nib_t do
    vb.data[n] := r.mask[n] & r.data[n];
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
        if valid[w] then
          assert !fill_held(tags[w]) "a line with a fill outstanding is never evicted";
        endif;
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
        assert !fill_held(tags[op.way]) "a line with a fill outstanding is never flushed";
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
      for n: nib_t do
        op.row.mask[n] := op.store & n = nib(op.chunk, op.gran);
        op.row.data[n] := op.store & n = nib(op.chunk, op.gran) & op.val;
      endfor;
      op.wen := true;
      op.done := op.store;
    elsif op.store then
      op.row := r;
      op.row.mask[nib(op.chunk, op.gran)] := true;
      op.row.data[nib(op.chunk, op.gran)] := op.val;
      op.wen := true;
      op.done := true;
    endif;
    -- the nibbles of the chunk as this lookup found them
    if !op.store then
      op.done := true;
      for g: gran_t do
        op.known[g] := !op.alloc & r.mask[nib(op.chunk, g)];
        op.kval[g] := op.known[g] & r.data[nib(op.chunk, g)];
        if !op.known[g] then op.done := false; endif;
      endfor;
    endif;
  elsif op.kind = OP_FILL then
    for n: nib_t do
      op.row.mask[n] := true;
      if r.mask[n] then op.row.data[n] := r.data[n]; else op.row.data[n] := op.fill[n]; endif;
    endfor;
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
    w: waiter_t;
    answer: boolean;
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
        for g: gran_t do
          assert op.kval[g] = ghost[x][nib(c, g)] "a check sees the last tag stored to its granule";
        endfor;
      endif;
      clear_slot(x, c);
    else
      -- wait on the line's miss buffer, or on a new one
      found := false;
      for i: mshr_t do
        if mshr[i].valid then
          if mshr[i].way = op.way then
            assert mshr[i].line = x "a waiting lookup finds the miss buffer of its line";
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
        endif;
      endfor;
      if found then
        -- accepted: its place in the order is fixed and the checker may send the chunk again
        w := 0;
        for i: waiter_t do
          if !waiter[i].valid then w := i; endif;
        endfor;
        assert !waiter[w].valid "an accepted lookup has a ticket";
        waiter[w].valid := true;
        waiter[w].line := x;
        waiter[w].chunk := c;
        waiter[w].mshr := m;
        waiter[w].known := op.known;
        waiter[w].kval := op.kval;
        for g: gran_t do waiter[w].expect[g] := ghost[x][nib(c, g)]; endfor;
        clear_slot(x, c);
      else
        slot[x][c].st := L_READY;
      endif;
    endif;

  elsif op.kind = OP_FILL then
    m := op.mshr;
    for i: waiter_t do
      if waiter[i].valid then
        if waiter[i].mshr = m then
          assert waiter[i].line = op.line "an answered lookup waited on its own line";
          for g: gran_t do
            if RAW_FILL then
              if waiter[i].known[g] then
                answer := waiter[i].kval[g];
              else
                answer := op.fill[nib(waiter[i].chunk, g)];
              endif;
            else
              answer := op.row.data[nib(waiter[i].chunk, g)];
            endif;
            assert answer = waiter[i].expect[g] "an answered check sees the last tag stored to its granule before it";
          endfor;
          undefine waiter[i];
          waiter[i].valid := false;
        endif;
      endif;
    endfor;
    undefine op.fill;
    free_mshr(m);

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

ruleset x: line_t; c: chunk_t; st: boolean; g: gran_t; v: boolean do
  rule "clock with a new lookup from the checker"
    !fillreg.valid & slot[x][c].st = L_IDLE & outstanding() < MAX_OUT & issued < LOOKS &
    (st | (!v & g = 0)) & (!v | (x = WATCH_LINE & c = WATCH_CHUNK & g = WATCH_GRAN))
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
      op.gran := g;
      op.val := v;
      slot[x][c].gran := g;
      slot[x][c].val := v;
      ghost[x][nib(c, g)] := v;
      if walker.busy & x = WATCH_LINE & c = WATCH_CHUNK & g = WATCH_GRAN then since := true; endif;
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
    if op.store then
      op.gran := slot[x][c].gran;
      op.val := slot[x][c].val;
    endif;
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
    since := slot[WATCH_LINE][WATCH_CHUNK].st != L_IDLE & slot[WATCH_LINE][WATCH_CHUNK].store &
      slot[WATCH_LINE][WATCH_CHUNK].gran = WATCH_GRAN;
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
  assert since | mem[WATCH_LINE][nib(WATCH_CHUNK, WATCH_GRAN)] = ghost[WATCH_LINE][nib(WATCH_CHUNK, WATCH_GRAN)]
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
    for n: nib_t do
      if !vb.vmask[n] then vb.data[n] := mem[head.line][n]; endif;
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
  undefine waiter;
  undefine since;
  for w: way_t do
    valid[w] := false;
    dirty[w] := false;
    dir[w] := 0;
    for n: nib_t do
      rows[w].mask[n] := false;
      rows[w].data[n] := false;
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
  for i: waiter_t do waiter[i].valid := false; endfor;
  for x: line_t do
    for n: nib_t do
      mem[x][n] := false;
      ghost[x][n] := false;
    endfor;
    for c: chunk_t do
      slot[x][c].st := L_IDLE;
    endfor;
  endfor;
end;

-- Properties

-- The newest tag of every granule can be found: in a valid line that holds the nibble, else in
-- the write-back buffer, else in the write on its way, else in the carve-out.
function visible(x: line_t; n: nib_t): boolean;
begin
  for w: way_t do
    if valid[w] & dir[w] = x & rows[w].mask[n] then return rows[w].data[n]; endif;
  endfor;
  if vb.valid then
    if vb.line = x & (vb.vmask[n] | vb.st = V_READY | vb.st = V_WSENT) then return vb.data[n]; endif;
  endif;
  if wq_valid then
    if wq_line = x then return wq_data[n]; endif;
  endif;
  return mem[x][n];
end;

invariant "no stored tag is lost"
  !pipe_empty() |
  forall x: line_t do forall n: nib_t do
    (slot[x][n / GRANS].st != L_IDLE & slot[x][n / GRANS].store & slot[x][n / GRANS].gran = n % GRANS) |
    visible(x, n) = ghost[x][n]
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
  !PROGRESS | !walker.busy & outstanding() = 0;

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

cover "a fetch waits on a fill while a store to its granule passes t5"
  exists i: waiter_t do
    waiter[i].valid & busy_op(5) & pipe[5].kind = OP_LOOK & pipe[5].store & !pipe[5].retry &
    pipe[5].line = waiter[i].line & pipe[5].chunk = waiter[i].chunk
  endexists;

cover "an accepted lookup found a nibble of its chunk valid"
  exists i: waiter_t do
    waiter[i].valid & exists g: gran_t do waiter[i].known[g] endexists
  endexists;
