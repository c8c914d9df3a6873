-- Link replay, ack and resynchronization

-- Sequence numbers are kept relative to their sender's oldest unacknowledged flit, and epochs
-- relative to the side that is behind, so states that differ only by a rotation of the number
-- space are one state. Every protocol decision still uses the wire value modulo SEQ_N or
-- EPOCH_N, and the exact relative value checks that the wire value never aliases.

-- Side A sends messages that take credits from a pool of POOL_N, and with OTHER_FLITS also
-- payload flits whose slots hold traffic the model does not follow, which fill the replay
-- buffer. Side B sends payload flits that return credits. The rules are the same for both sides.
-- With RETRAIN the PHY may retrain the link at any point. That covers every point at which the
-- replay count could ask for a retrain, so the count itself is not kept. With ONE_SIDED the PHY
-- retrains side A alone, side B stays active and joins the round when A's SEQ_SYNC arrives, and
-- only side B sends payload, flits of other traffic, so its sequence can run far ahead while that
-- SEQ_SYNC waits on the sideband. A flit on the main band is overtaken by at most AGE_MAX new
-- flits of the other direction. The real main band holds about 15 flits each way against a window
-- of 64, and a flit held back for ever would bring an ack that aliases in the model's small
-- sequence space only.

const
  SEQ_N: 8;
  RB_N: 4;
  CH_N: 1;
  SB_N: 4;
  POOL_N: 2;
  EPOCH_N: 4;
  REL_MIN: -8;
  AGE_MAX: 2;
  ACK_CAP: SEQ_N - 2 * RB_N;
  OTHER_FLITS: true;
  RETRAIN: false;
  ONE_SIDED: false;
  SIDE_A: 0;
  SIDE_B: 1;

type
  side_t: SIDE_A..SIDE_B;
  rel_t: REL_MIN..RB_N;
  wire_t: 0..SEQ_N-1;
  cnt_t: 0..RB_N;
  crd_t: 0..POOL_N;
  erel_t: -3..2;

  flit_t: record
    payload: boolean;
    seq: rel_t;
    ack: rel_t;
    nak: boolean;
    msg: boolean;
    ret: crd_t;
    age: 0..AGE_MAX;
  end;

  main_t: record
    n: 0..CH_N;
    f: array [0..CH_N-1] of flit_t;
  end;

  entry_t: record
    msg: boolean;
    ret: crd_t;
  end;

  sb_kind_t: enum {SEQ_SYNC, DRAINED, CRD_INIT, CRD_DONE};

  sb_msg_t: record
    kind: sb_kind_t;
    epoch: erel_t;
    sync: rel_t;
    crd: crd_t;
  end;

  sb_t: record
    n: 0..SB_N;
    m: array [0..SB_N-1] of sb_msg_t;
  end;

  link_t: enum {ACTIVE, RESYNC};

  rx_outcome_t: enum {GOOD, BAD_H0, BAD_H1};

  new_kind_t: enum {K_MSG, K_OTHER, K_RET};

  side_rec_t: record
    -- transmit and replay, relative to base
    count: cnt_t;
    buf: array [0..RB_N-1] of entry_t;
    rp_on: boolean;
    rp_ptr: cnt_t;
    credits: crd_t;

    -- receive, expect relative to the peer's base
    expect: rel_t;
    episode: boolean;
    nak_pend: boolean;
    hold: boolean;
    hold_ack: rel_t;
    in_use: crd_t;
    pend_ret: crd_t;

    -- link state
    link: link_t;
    epoch: erel_t;
    retrain_pend: boolean;
    sync_rcvd: boolean;
    drained_sent: boolean;
    drained_rcvd: boolean;
    init_sent: boolean;
    init_loaded: boolean;
    done_sent: boolean;
    done_rcvd: boolean;

    -- checking only
    msg_flight: cnt_t;
    ret_flight: crd_t;
    init_val: crd_t;
    crd_valid: boolean;
  end;

var
  side: array [side_t] of side_rec_t;
  main: array [side_t] of main_t;
  sb: array [side_t] of sb_t;

-- Wire values

function wire(x: rel_t): wire_t;
begin
  return (x + 2 * SEQ_N) % SEQ_N;
end;

function wire_dist(a: rel_t; b: rel_t): wire_t;
begin
  return (wire(a) + SEQ_N - wire(b)) % SEQ_N;
end;

function epoch_dist(a: erel_t; b: erel_t): 0..EPOCH_N-1;
begin
  return (a - b + 2 * EPOCH_N) % EPOCH_N;
end;

function main_up(): boolean;
begin
  return forall s: side_t do !side[s].retrain_pend endforall;
end;

function sb_room(s: side_t): boolean;
begin
  return sb[s].n < SB_N;
end;

-- Sideband and main band queues

procedure sb_send(s: side_t; k: sb_kind_t; v: rel_t; c: crd_t);
var m: sb_msg_t;
begin
  assert sb_room(s) "sideband overflow";
  undefine m;
  m.kind := k;
  m.epoch := side[s].epoch;
  if k = SEQ_SYNC then
    m.sync := v;
  elsif k = CRD_INIT then
    m.crd := c;
  endif;
  sb[s].m[sb[s].n] := m;
  sb[s].n := sb[s].n + 1;
end;

procedure sb_pop(s: side_t);
begin
  for i: 0..SB_N-1 do
    if i + 1 < sb[s].n then
      sb[s].m[i] := sb[s].m[i + 1];
    endif;
  endfor;
  undefine sb[s].m[sb[s].n - 1];
  sb[s].n := sb[s].n - 1;
end;

procedure main_push(s: side_t; f: flit_t);
begin
  assert main[s].n < CH_N "main band overflow";
  main[s].f[main[s].n] := f;
  main[s].n := main[s].n + 1;
end;

procedure main_pop(s: side_t);
begin
  for i: 0..CH_N-1 do
    if i + 1 < main[s].n then
      main[s].f[i] := main[s].f[i + 1];
    endif;
  endfor;
  undefine main[s].f[main[s].n - 1];
  main[s].n := main[s].n - 1;
end;

-- Renumber everything that refers to the flits of s after k of them are freed
procedure rebase(s: side_t; p: side_t; k: cnt_t);
begin
  for i: 0..RB_N-1 do
    if i + k < side[s].count then
      side[s].buf[i] := side[s].buf[i + k];
    elsif i < side[s].count then
      undefine side[s].buf[i];
    endif;
  endfor;
  side[s].count := side[s].count - k;
  if side[s].count = 0 then
    side[s].rp_on := false;
    undefine side[s].rp_ptr;
  elsif side[s].rp_on then
    side[s].rp_ptr := side[s].rp_ptr > k ? side[s].rp_ptr - k : 0;
  endif;
  side[p].expect := side[p].expect - k;
  if side[p].hold then
    side[p].hold_ack := side[p].hold_ack - k;
  endif;
  for i: 0..CH_N-1 do
    if i < main[s].n & main[s].f[i].payload then
      main[s].f[i].seq := main[s].f[i].seq - k;
    endif;
    if i < main[p].n then
      main[p].f[i].ack := main[p].f[i].ack - k;
    endif;
  endfor;
  for i: 0..SB_N-1 do
    if i < sb[p].n & sb[p].m[i].kind = SEQ_SYNC then
      sb[p].m[i].sync := sb[p].m[i].sync - k;
    endif;
  endfor;
end;

-- Start a go-back-N replay from the oldest unacknowledged flit
procedure start_replay(s: side_t);
begin
  if side[s].count > 0 then
    side[s].rp_on := true;
    side[s].rp_ptr := 0;
  endif;
end;

-- Free every flit up to and including ack. An ack outside the window is stale and ignored.
procedure take_ack(s: side_t; p: side_t; ack: rel_t; var in_window: boolean);
var k: wire_t;
begin
  k := wire(ack + 1);
  in_window := k <= side[s].count;
  if in_window & ack + 1 != k then
    error "ack aliases";
  endif;
  if ack + 1 > side[s].count then
    error "ack of a flit never sent";
  endif;
  if k >= 1 & in_window then
    rebase(s, p, k);
  endif;
end;

-- Open an error episode, one NAK each
procedure rx_error(s: side_t);
begin
  if !side[s].episode then
    side[s].episode := true;
    side[s].nak_pend := true;
  endif;
end;

-- Fill ack and nak of an outgoing flit
procedure stamp(s: side_t; var f: flit_t);
begin
  if side[s].hold & side[s].expect - 1 > side[s].hold_ack + ACK_CAP then
    f.ack := side[s].hold_ack + ACK_CAP;
  else
    f.ack := side[s].expect - 1;
  endif;
  f.age := 0;
  f.nak := side[s].nak_pend;
  side[s].nak_pend := false;
end;

-- Bring both epochs back next to zero
procedure epoch_normalize();
begin
  if forall s: side_t do side[s].epoch > 0 endforall then
    for s: side_t do
      side[s].epoch := side[s].epoch - 1;
      for i: 0..SB_N-1 do
        if i < sb[s].n then
          sb[s].m[i].epoch := sb[s].m[i].epoch - 1;
        endif;
      endfor;
    endfor;
  endif;
end;

procedure clear_round(s: side_t);
begin
  side[s].sync_rcvd := false;
  side[s].drained_sent := false;
  side[s].drained_rcvd := false;
  side[s].init_sent := false;
  side[s].init_loaded := false;
  side[s].done_sent := false;
  side[s].done_rcvd := false;
end;

-- Start a round and cap the sent ack at ACK_CAP past the number before its SEQ_SYNC, unless already
-- capped by an earlier round
procedure start_round(s: side_t);
begin
  side[s].link := RESYNC;
  clear_round(s);
  if !side[s].hold then
    side[s].hold := true;
    side[s].hold_ack := side[s].expect - 1;
  endif;
  sb_send(s, SEQ_SYNC, side[s].expect, 0);
end;

-- Resynchronization steps that follow from the state alone
procedure advance(s: side_t; p: side_t);
begin
  if side[s].link = RESYNC then
    if !side[s].drained_sent & side[s].count = 0 & sb_room(s) then
      sb_send(s, DRAINED, 0, 0);
      side[s].drained_sent := true;
    endif;
    if side[s].drained_sent & side[s].drained_rcvd & !side[s].init_sent & sb_room(s) then
      sb_send(s, CRD_INIT, 0, POOL_N - side[s].in_use);
      side[s].init_val := POOL_N - side[s].in_use;
      side[s].pend_ret := 0;
      side[s].init_sent := true;
      side[p].crd_valid := false;
    endif;
    if side[s].init_loaded & !side[s].done_sent & sb_room(s) then
      sb_send(s, CRD_DONE, 0, 0);
      side[s].done_sent := true;
    endif;
    if side[s].init_loaded & side[s].done_sent & side[s].done_rcvd then
      side[s].link := ACTIVE;
      clear_round(s);
    endif;
  endif;
end;

procedure advance_both(s: side_t; p: side_t);
begin
  advance(s, p);
  advance(p, s);
end;

-- Transmit

ruleset s: side_t; p: side_t; k: new_kind_t do
  rule "send new payload flit"
    s != p & main_up() & side[s].link = ACTIVE & !side[s].rp_on & side[s].count < RB_N &
    main[s].n < CH_N &
    forall i: 0..CH_N-1 do i >= main[p].n | main[p].f[i].age < AGE_MAX endforall &
    (k = K_MSG & s = SIDE_A & side[s].credits > 0 & !ONE_SIDED |
     k = K_OTHER & (s = SIDE_A & OTHER_FLITS | s = SIDE_B & ONE_SIDED) |
     k = K_RET & side[s].pend_ret > 0)
  ==>
  var f: flit_t;
  var m: boolean;
  begin
    undefine f;
    m := k = K_MSG;
    f.payload := true;
    f.seq := side[s].count;
    f.msg := m;
    f.ret := side[s].pend_ret;
    side[s].buf[side[s].count].msg := m;
    side[s].buf[side[s].count].ret := side[s].pend_ret;
    if m then
      side[s].credits := side[s].credits - 1;
      side[s].msg_flight := side[s].msg_flight + 1;
    endif;
    side[s].ret_flight := side[s].ret_flight + side[s].pend_ret;
    side[s].pend_ret := 0;
    side[s].count := side[s].count + 1;
    stamp(s, f);
    main_push(s, f);
    for i: 0..CH_N-1 do
      if i < main[p].n then
        main[p].f[i].age := main[p].f[i].age + 1;
      endif;
    endfor;
    advance_both(s, p);
  end;
endruleset;

ruleset s: side_t; p: side_t do
  rule "send replayed flit"
    s != p & main_up() & side[s].rp_on & main[s].n < CH_N
  ==>
  var f: flit_t;
  begin
    undefine f;
    f.payload := true;
    f.seq := side[s].rp_ptr;
    f.msg := side[s].buf[side[s].rp_ptr].msg;
    f.ret := side[s].buf[side[s].rp_ptr].ret;
    stamp(s, f);
    main_push(s, f);
    if side[s].rp_ptr + 1 = side[s].count then
      side[s].rp_on := false;
      undefine side[s].rp_ptr;
    else
      side[s].rp_ptr := side[s].rp_ptr + 1;
    endif;
  end;

  -- An idle flit that brings the peer no new ack or nak changes nothing, so none is sent
  rule "send idle flit"
    s != p & main_up() & !side[s].rp_on & main[s].n < CH_N &
    (side[s].nak_pend | side[s].expect > 0)
  ==>
  var f: flit_t;
  begin
    undefine f;
    f.payload := false;
    stamp(s, f);
    main_push(s, f);
  end;

  rule "replay timer expires"
    s != p & main_up() & side[s].count > 0
  ==>
  begin
    start_replay(s);
  end;

  rule "receive queue frees an entry"
    s != p & side[s].in_use > 0
  ==>
  begin
    side[s].in_use := side[s].in_use - 1;
    side[s].pend_ret := side[s].pend_ret + 1;
  end;
endruleset;

-- Receive on s from the main band of p

ruleset s: side_t; p: side_t; o: rx_outcome_t do
  rule "receive flit"
    s != p & main_up() & main[p].n > 0
  ==>
  var f: flit_t;
  var d: wire_t;
  var current: boolean;
  begin
    f := main[p].f[0];
    main_pop(p);

    -- Take ack and nak from a good half 0. A NAK with a stale ack is obsolete.
    if o = GOOD | o = BAD_H1 then
      take_ack(s, p, f.ack, current);
      if f.nak & current then
        start_replay(s);
      endif;
    endif;

    -- Accept, drop or open an error episode
    if o = BAD_H0 | o = BAD_H1 then
      rx_error(s);
    elsif o = GOOD & f.payload then
      d := wire_dist(f.seq, side[s].expect);
      if d = 0 then
        if f.seq != side[s].expect then
          error "sequence number aliases";
        endif;
        side[s].expect := side[s].expect + 1;
        side[s].episode := false;
        if f.msg then
          if side[s].in_use = POOL_N then
            error "receive queue overflow";
          endif;
          side[s].in_use := side[s].in_use + 1;
          side[p].msg_flight := side[p].msg_flight - 1;
        endif;
        if side[s].credits + f.ret > POOL_N then
          error "credit overflow";
        endif;
        side[s].credits := side[s].credits + f.ret;
        side[p].ret_flight := side[p].ret_flight - f.ret;
      elsif d < RB_N then
        if f.seq < side[s].expect then
          error "old flit looks new";
        endif;
        rx_error(s);
      elsif f.seq > side[s].expect then
        error "new flit looks old";
      endif;
    endif;
    advance_both(s, p);
  end;
endruleset;

-- Sideband

-- A message one epoch ahead waits while this side has a retrain to enter, which then takes
-- that epoch. Otherwise the side restarts its round at the peer's epoch at once.
ruleset s: side_t; p: side_t do
  rule "receive sideband message"
    s != p & sb[p].n > 0 &
    (epoch_dist(sb[p].m[0].epoch, side[s].epoch) != 1 | !side[s].retrain_pend & sb_room(s))
  ==>
  var m: sb_msg_t;
  var current: boolean;
  begin
    m := sb[p].m[0];
    sb_pop(p);
    if m.epoch - side[s].epoch < 2 - EPOCH_N | m.epoch - side[s].epoch > 1 then
      error "epoch aliases";
    endif;
    if epoch_dist(m.epoch, side[s].epoch) = 1 then
      side[s].epoch := m.epoch;
      start_round(s);
      epoch_normalize();
      m.epoch := side[s].epoch;
    endif;
    if epoch_dist(m.epoch, side[s].epoch) = 0 then
      switch m.kind
      case SEQ_SYNC:
        if !(side[s].link = RESYNC & !side[s].sync_rcvd) then
          error "unexpected SEQ_SYNC";
        endif;
        side[s].sync_rcvd := true;
        side[s].hold := false;
        undefine side[s].hold_ack;
        take_ack(s, p, m.sync - 1, current);
        start_replay(s);
      case DRAINED:
        if !(side[s].link = RESYNC & side[s].sync_rcvd & !side[s].drained_rcvd) then
          error "unexpected DRAINED";
        endif;
        side[s].drained_rcvd := true;
      case CRD_INIT:
        if !(side[s].link = RESYNC & side[s].drained_sent & side[s].drained_rcvd &
             side[s].init_sent & !side[s].init_loaded) then
          error "unexpected CRD_INIT";
        endif;
        side[s].credits := m.crd;
        side[s].init_loaded := true;
        side[s].crd_valid := true;
        undefine side[p].init_val;
      case CRD_DONE:
        if !(side[s].link = RESYNC & side[s].init_sent & side[s].init_loaded &
             !side[s].done_rcvd) then
          error "unexpected CRD_DONE";
        endif;
        side[s].done_rcvd := true;
      endswitch;
    endif;
    advance_both(s, p);
  end;
endruleset;

-- Retrain

-- The PHY may start a retrain only while no sideband message is two rounds old. With a
-- 2-bit epoch an older message would alias, and the real sideband is far faster than a retrain.
rule "PHY retrains the link"
  RETRAIN &
  forall s: side_t do !side[s].retrain_pend endforall &
  forall s: side_t do forall p: side_t do
    s = p |
    forall i: 0..SB_N-1 do
      i >= sb[p].n | sb[p].m[i].epoch - side[s].epoch > -2
    endforall
  endforall endforall
==>
begin
  for s: side_t do
    main[s].n := 0;
    undefine main[s].f;
    side[s].retrain_pend := true;
  endfor;
end;

-- Side A alone retrains, while it is not ahead of side B, so that its epoch stays within one round
rule "PHY retrains side A alone"
  ONE_SIDED &
  forall s: side_t do !side[s].retrain_pend endforall &
  side[SIDE_A].epoch <= side[SIDE_B].epoch &
  forall i: 0..SB_N-1 do
    i >= sb[SIDE_B].n | sb[SIDE_B].m[i].epoch - side[SIDE_A].epoch > -2
  endforall
==>
begin
  for s: side_t do
    main[s].n := 0;
    undefine main[s].f;
  endfor;
  side[SIDE_A].retrain_pend := true;
end;

ruleset s: side_t; p: side_t do
  rule "side enters resynchronization"
    s != p & side[s].retrain_pend & sb_room(s)
  ==>
  begin
    side[s].retrain_pend := false;
    side[s].epoch := side[s].epoch + 1;
    start_round(s);
    epoch_normalize();
    advance_both(s, p);
  end;
endruleset;

startstate "link active and empty"
begin
  undefine side;
  undefine main;
  undefine sb;
  for s: side_t do
    side[s].count := 0;
    side[s].rp_on := false;
    side[s].credits := POOL_N;
    side[s].expect := 0;
    side[s].episode := false;
    side[s].nak_pend := false;
    side[s].hold := false;
    side[s].in_use := 0;
    side[s].pend_ret := 0;
    side[s].link := ACTIVE;
    side[s].epoch := 0;
    side[s].retrain_pend := false;
    clear_round(s);
    side[s].msg_flight := 0;
    side[s].ret_flight := 0;
    side[s].crd_valid := true;
    main[s].n := 0;
    sb[s].n := 0;
  endfor;
end;

-- Properties

invariant "the peer has accepted every freed flit and no flit beyond the last sent"
  forall s: side_t do forall p: side_t do
    s = p | (side[p].expect >= 0 & side[p].expect <= side[s].count)
  endforall endforall;

function unaccepted_msgs(s: side_t; p: side_t): cnt_t;
var n: cnt_t;
begin
  n := 0;
  for i: 0..RB_N-1 do
    if i < side[s].count then
      if side[p].expect <= i & side[s].buf[i].msg then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

invariant "messages in flight are the unaccepted flits that carry one"
  forall s: side_t do forall p: side_t do
    s = p | side[s].msg_flight = unaccepted_msgs(s, p)
  endforall endforall;

invariant "credits conserved"
  forall s: side_t do forall p: side_t do
    s = p |
    (side[s].crd_valid
     ? side[s].credits + side[s].msg_flight + side[p].in_use + side[p].pend_ret +
       side[p].ret_flight = POOL_N
     : side[p].init_val + side[p].in_use + side[p].pend_ret = POOL_N &
       side[s].msg_flight = 0 & side[p].ret_flight = 0)
  endforall endforall;

liveness "link can always return to active and empty with every credit home"
  forall s: side_t do
    side[s].link = ACTIVE & side[s].count = 0 & side[s].credits = POOL_N
  endforall;

-- Coverage of the cases the properties must meet

cover "replay buffer full"
  !OTHER_FLITS | exists s: side_t do side[s].count = RB_N endexists;

cover "retrain while resynchronizing"
  !RETRAIN | exists s: side_t do side[s].retrain_pend & side[s].link = RESYNC endexists;

cover "newer epoch reaches a side"
  !RETRAIN | exists s: side_t do exists p: side_t do
    s != p & sb[p].n > 0 & epoch_dist(sb[p].m[0].epoch, side[s].epoch) = 1
  endexists endexists;

cover "stale sideband message"
  !RETRAIN | exists s: side_t do exists p: side_t do
    s != p & sb[p].n > 0 & sb[p].m[0].epoch < side[s].epoch & !side[s].retrain_pend
  endexists endexists;

cover "side B far ahead while A's SEQ_SYNC waits"
  !ONE_SIDED | (side[SIDE_A].hold & side[SIDE_B].link = ACTIVE & side[SIDE_B].count = RB_N);

cover "one side active while the other loads credits"
  !RETRAIN | exists s: side_t do exists p: side_t do
    s != p & side[s].link = ACTIVE & side[p].link = RESYNC & side[s].count > 0 & !side[s].retrain_pend
  endexists endexists;
