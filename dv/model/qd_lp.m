-- Low-power drain and wake

-- Each side issues up to REQ_N requests at its port, and the peer answers each with a response. A
-- consumed message owes a credit return, which goes out in a payload flit of its own. Flits are
-- counted exactly and never lost, because replay is the other model's subject. A die transmits,
-- and so delivers acks, only outside low power. Each side may ask for low power up to LP_N times,
-- the drain timer may expire at any point of a drain, and a retrain ends every drain and wakes
-- every sleeping die, as the wake does on the real link. A sleeping die may also wake with a retrain
-- that only its own link sees. It then runs a round of a new epoch, which its peer must join from
-- the round's SYNC alone, because the peer's link stays up.

const
  REQ_N: 1;
  LP_N: 1;
  CH_N: 1;
  SB_N: 3;
  SEQ_MAX: 12;
  HOST: 0;
  NUM_N: 2;
  EPOCH_MAX: 2;

type
  side_t: 0..1;
  seq_t: 0..SEQ_MAX;
  num_t: 0..NUM_N-1;
  tag_t: 0..2*NUM_N-1;
  epoch_t: 0..EPOCH_MAX;
  state_t: enum {ACTIVE, DRAIN, LOW, RESYNC};
  kind_t: enum {REQ, RSP, RET};
  sb_kind_t: enum {LP_REQ, LP_ACK, LP_NAK, DRAINED, SYNC};

  flit_t: record
    kind: kind_t;
  end;

  main_t: record
    n: 0..CH_N;
    f: array [0..CH_N-1] of flit_t;
  end;

  sb_msg_t: record
    kind: sb_kind_t;
    seq: seq_t;
    tag: tag_t;
    epoch: epoch_t;
  end;

  sb_t: record
    n: 0..SB_N;
    m: array [0..SB_N-1] of sb_msg_t;
  end;

  side_rec_t: record
    state: state_t;
    issued: 0..REQ_N;
    asks: 0..LP_N;
    txq_req: 0..REQ_N;
    txq_rsp: 0..REQ_N;
    owed_ret: 0..2 * REQ_N;
    tracked: 0..REQ_N;
    rxq_req: 0..REQ_N;
    rxq_msg: 0..2 * REQ_N;
    next: seq_t;
    expect: seq_t;
    acked: seq_t;
    asked: boolean;
    ack_pend: boolean;
    nak_pend: boolean;
    req_num: num_t;
    drain_tag: tag_t;
    nak_tag: tag_t;
    drained_sent: boolean;
    drained_seq: seq_t;
    peer_drained: boolean;
    peer_seq: seq_t;
    epoch: epoch_t;
    peer_sync: boolean;
  end;

var
  side: array [side_t] of side_rec_t;
  main: array [side_t] of main_t;
  sb: array [side_t] of sb_t;

function quiet(s: side_t): boolean;
begin
  return side[s].txq_req = 0 & side[s].txq_rsp = 0 & side[s].owed_ret = 0 & side[s].tracked = 0 &
         side[s].rxq_req = 0 & side[s].rxq_msg = 0 & side[s].acked = side[s].next;
end;

procedure sb_send(s: side_t; k: sb_kind_t; v: seq_t; t: tag_t);
var m: sb_msg_t;
begin
  assert sb[s].n < SB_N "sideband overflow";
  undefine m;
  m.kind := k;
  if k = DRAINED then
    m.seq := v;
  endif;
  if k != SYNC then
    m.tag := t;
  endif;
  m.epoch := side[s].epoch;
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

procedure clear_drain(s: side_t);
begin
  side[s].drained_sent := false;
  side[s].peer_drained := false;
  undefine side[s].drained_seq;
  undefine side[s].peer_seq;
end;

procedure to_active(s: side_t);
begin
  side[s].state := ACTIVE;
  side[s].asked := false;
  clear_drain(s);
end;

function req_tag(s: side_t): tag_t;
begin
  return s * NUM_N + side[s].req_num;
end;

procedure to_drain(s: side_t; t: tag_t);
begin
  side[s].state := DRAIN;
  side[s].asked := false;
  clear_drain(s);
  side[s].drain_tag := t;
end;

procedure forget_lp(s: side_t);
begin
  side[s].ack_pend := false;
  side[s].nak_pend := false;
  undefine side[s].nak_tag;
end;

-- A retrain of both dies ends every drain and low-power state, and its new epoch drops every message
-- of the old one. No message outlives it, so the epoch restarts at zero on both dies, which keeps the
-- state space small.
procedure retrain();
begin
  for s: side_t do
    to_active(s);
    forget_lp(s);
    side[s].epoch := 0;
    side[s].peer_sync := false;
    sb[s].n := 0;
    undefine sb[s].m;
  endfor;
end;

-- Start a round of epoch e, which sends SYNC and leaves every LP attempt behind
procedure start_round(s: side_t; e: epoch_t);
begin
  to_active(s);
  forget_lp(s);
  side[s].state := RESYNC;
  side[s].epoch := e;
  side[s].peer_sync := false;
  sb_send(s, SYNC, 0, 0);
end;

-- Port traffic

ruleset s: side_t do
  rule "request arrives at the port"
    side[s].issued < REQ_N & side[s].state != RESYNC
  ==>
  begin
    switch side[s].state
    case ACTIVE:
      side[s].issued := side[s].issued + 1;
      side[s].txq_req := side[s].txq_req + 1;
      side[s].tracked := side[s].tracked + 1;
    case DRAIN:
      -- A request at a closed port abandons the drain, and is taken once the port reopens
      side[s].nak_pend := true;
      side[s].nak_tag := side[s].drain_tag;
      to_active(s);
      side[s].issued := side[s].issued + 1;
      side[s].txq_req := side[s].txq_req + 1;
      side[s].tracked := side[s].tracked + 1;
    case LOW:
      retrain();
    endswitch;
  end;
endruleset;

-- Main band

ruleset s: side_t; p: side_t; k: kind_t do
  rule "send payload flit"
    s != p & (side[s].state = ACTIVE | side[s].state = DRAIN) & main[s].n < CH_N & side[s].next < SEQ_MAX &
    (k = REQ & side[s].txq_req > 0 | k = RSP & side[s].txq_rsp > 0 | k = RET & side[s].owed_ret > 0)
  ==>
  var f: flit_t;
  begin
    f.kind := k;
    switch k
    case REQ: side[s].txq_req := side[s].txq_req - 1;
    case RSP: side[s].txq_rsp := side[s].txq_rsp - 1;
    case RET: side[s].owed_ret := side[s].owed_ret - 1;
    endswitch;
    side[s].next := side[s].next + 1;
    main[s].f[main[s].n] := f;
    main[s].n := main[s].n + 1;
  end;
endruleset;

ruleset s: side_t; p: side_t do
  rule "receive payload flit"
    s != p & main[p].n > 0
  ==>
  var f: flit_t;
  begin
    f := main[p].f[0];
    for i: 0..CH_N-1 do
      if i + 1 < main[p].n then
        main[p].f[i] := main[p].f[i + 1];
      endif;
    endfor;
    undefine main[p].f[main[p].n - 1];
    main[p].n := main[p].n - 1;
    side[s].expect := side[s].expect + 1;
    switch f.kind
    case REQ:
      side[s].rxq_req := side[s].rxq_req + 1;
    case RSP:
      side[s].rxq_msg := side[s].rxq_msg + 1;
    case RET:
    endswitch;
  end;

  -- Acks ride on every flit, so only a die that transmits delivers them
  rule "ack reaches the peer"
    s != p & side[s].state != LOW & side[p].acked < side[s].expect
  ==>
  begin
    side[p].acked := side[s].expect;
  end;

  rule "consumer takes a request and answers it"
    s != p & side[s].rxq_req > 0
  ==>
  begin
    side[s].rxq_req := side[s].rxq_req - 1;
    side[s].txq_rsp := side[s].txq_rsp + 1;
    side[s].owed_ret := side[s].owed_ret + 1;
  end;

  rule "consumer takes a response"
    s != p & side[s].rxq_msg > 0
  ==>
  begin
    side[s].rxq_msg := side[s].rxq_msg - 1;
    side[s].tracked := side[s].tracked - 1;
    side[s].owed_ret := side[s].owed_ret + 1;
  end;
endruleset;

-- Low power

ruleset s: side_t; p: side_t do
  rule "software or the idle timer asks for low power"
    s != p & side[s].state = ACTIVE & !side[s].asked & side[s].asks < LP_N & sb[s].n < SB_N
  ==>
  begin
    side[s].asks := side[s].asks + 1;
    side[s].asked := true;
    side[s].req_num := (side[s].req_num + 1) % NUM_N;
    sb_send(s, LP_REQ, 0, req_tag(s));
  end;

  rule "drain timer expires"
    s != p & side[s].state = DRAIN
  ==>
  begin
    side[s].nak_pend := true;
    side[s].nak_tag := side[s].drain_tag;
    to_active(s);
  end;

  rule "send a pending answer"
    s != p & (side[s].nak_pend | side[s].ack_pend) & sb[s].n < SB_N
  ==>
  begin
    if side[s].nak_pend then
      side[s].nak_pend := false;
      sb_send(s, LP_NAK, 0, side[s].nak_tag);
      undefine side[s].nak_tag;
    else
      side[s].ack_pend := false;
      sb_send(s, LP_ACK, 0, side[s].drain_tag);
    endif;
  end;

  rule "quiet die reports DRAINED"
    s != p & side[s].state = DRAIN & quiet(s) & sb[s].n < SB_N &
    (!side[s].drained_sent | side[s].drained_seq != side[s].expect)
  ==>
  begin
    side[s].drained_sent := true;
    side[s].drained_seq := side[s].expect;
    sb_send(s, DRAINED, side[s].expect, side[s].drain_tag);
  end;

  rule "die stops transmitting"
    s != p & side[s].state = DRAIN & quiet(s) & side[s].drained_sent &
    side[s].drained_seq = side[s].expect & side[s].peer_drained & side[s].peer_seq = side[s].next &
    !side[s].ack_pend & !side[s].nak_pend
  ==>
  begin
    side[s].state := LOW;
  end;

  rule "software wakes the die"
    s != p & side[s].state = LOW
  ==>
  begin
    retrain();
  end;

  -- Any wake (a port request, software or the peer's LP_NAK) with a PHY that retrains only this die
  rule "die wakes and retrains alone"
    s != p & side[s].state = LOW & side[s].epoch < EPOCH_MAX & sb[s].n < SB_N
  ==>
  begin
    start_round(s, side[s].epoch + 1);
  end;

  -- A round ends once the peer's SYNC of the same epoch has arrived. The rest of the round (DRAINED and
  -- the credit exchange) is the link model's subject.
  rule "round completes"
    s != p & side[s].state = RESYNC & side[s].peer_sync
  ==>
  begin
    side[s].state := ACTIVE;
    side[s].peer_sync := false;
  end;

  -- A SYNC of a newer epoch starts the same round here from any state, including low power, whose link
  -- did not fall
  rule "receive SYNC"
    s != p & sb[p].n > 0 & sb[p].m[0].kind = SYNC &
    (sb[p].m[0].epoch <= side[s].epoch | sb[s].n < SB_N)
  ==>
  var m: sb_msg_t;
  begin
    m := sb[p].m[0];
    sb_pop(p);
    if m.epoch > side[s].epoch then
      start_round(s, m.epoch);
      side[s].peer_sync := true;
    elsif m.epoch = side[s].epoch & side[s].state = RESYNC then
      side[s].peer_sync := true;
    endif;
  end;

  -- The answer to LP_REQ is LP_NAK when the peer's ports are busy, which may be true at any time. A
  -- refusal also withdraws the refusing die's own request, and requests that cross are joined into the
  -- host's attempt, which a host that has asked keeps. Every LP message names its attempt by the
  -- requester and a request number, so that a message of an abandoned attempt never acts on a newer one.
  rule "receive sideband message"
    s != p & sb[p].n > 0 & sb[p].m[0].kind != SYNC
  ==>
  var m: sb_msg_t;
  begin
    m := sb[p].m[0];
    sb_pop(p);
    -- Messages of another epoch, and every LP message during a round, are dropped
    if m.epoch = side[s].epoch & side[s].state != RESYNC then
      switch m.kind
      case LP_REQ:
        if side[s].state = ACTIVE & !(s = HOST & side[s].asked) then
          side[s].ack_pend := true;
          to_drain(s, m.tag);
        endif;
      case LP_ACK:
        if side[s].state = ACTIVE & side[s].asked & m.tag = req_tag(s) then
          to_drain(s, m.tag);
        endif;
      case LP_NAK:
        if side[s].state = ACTIVE then
          if side[s].asked & m.tag = req_tag(s) then
            side[s].asked := false;
          endif;
        elsif side[s].state = DRAIN & m.tag = side[s].drain_tag then
          to_active(s);
        elsif side[s].state = LOW & m.tag = side[s].drain_tag then
          retrain();
        endif;
      case DRAINED:
        if side[s].state = DRAIN & m.tag = side[s].drain_tag then
          side[s].peer_drained := true;
          side[s].peer_seq := m.seq;
        endif;
      case SYNC:
      endswitch;
    endif;
  end;

  rule "busy peer refuses"
    s != p & sb[p].n > 0 & sb[p].m[0].kind = LP_REQ & side[s].state = ACTIVE &
    sb[p].m[0].epoch = side[s].epoch & !(s = HOST & side[s].asked)
  ==>
  begin
    side[s].nak_pend := true;
    side[s].nak_tag := sb[p].m[0].tag;
    side[s].asked := false;
    sb_pop(p);
  end;
endruleset;

startstate "both active and idle"
begin
  undefine side;
  undefine main;
  undefine sb;
  for s: side_t do
    side[s].state := ACTIVE;
    side[s].issued := 0;
    side[s].asks := 0;
    side[s].txq_req := 0;
    side[s].txq_rsp := 0;
    side[s].owed_ret := 0;
    side[s].tracked := 0;
    side[s].rxq_req := 0;
    side[s].rxq_msg := 0;
    side[s].next := 0;
    side[s].expect := 0;
    side[s].acked := 0;
    side[s].asked := false;
    side[s].ack_pend := false;
    side[s].nak_pend := false;
    side[s].req_num := 0;
    side[s].drain_tag := 0;
    undefine side[s].nak_tag;
    clear_drain(s);
    side[s].epoch := 0;
    side[s].peer_sync := false;
    main[s].n := 0;
    sb[s].n := 0;
  endfor;
end;

-- Properties

invariant "a die in low power and a peer that drains or sleeps are quiet, with nothing in flight"
  forall s: side_t do forall p: side_t do
    s = p | side[s].state != LOW | side[p].state = ACTIVE |
    quiet(s) & quiet(p) & main[s].n = 0 & main[p].n = 0
  endforall endforall;

invariant "a die in low power whose peer abandoned the drain has the peer's LP_NAK on its way"
  forall s: side_t do forall p: side_t do
    s = p | side[s].state != LOW | side[p].state != ACTIVE | side[p].nak_pend |
    exists i: 0..SB_N-1 do i < sb[p].n & sb[p].m[i].kind = LP_NAK endexists
  endforall endforall;

invariant "two dies that drain or sleep at once are in the same attempt"
  side[0].state != DRAIN & side[0].state != LOW | side[1].state != DRAIN & side[1].state != LOW |
  side[0].drain_tag = side[1].drain_tag |
  exists s: side_t do side[s].nak_pend | exists i: 0..SB_N-1 do
    i < sb[s].n & sb[s].m[i].kind = LP_NAK endexists endexists;

invariant "a die in low power whose peer runs a newer round has that round's SYNC on its way"
  forall s: side_t do forall p: side_t do
    s = p | side[s].state != LOW | side[p].state != RESYNC & side[p].epoch <= side[s].epoch |
    exists i: 0..SB_N-1 do i < sb[p].n & sb[p].m[i].kind = SYNC & sb[p].m[i].epoch > side[s].epoch endexists
  endforall endforall;

invariant "two active dies are in the same epoch"
  side[0].state != ACTIVE | side[1].state != ACTIVE | side[0].epoch = side[1].epoch;

cover "a die wakes alone while its peer sleeps"
  exists s: side_t do side[s].state = RESYNC & side[1 - s].state = LOW endexists;

cover "both dies in low power"
  forall s: side_t do side[s].state = LOW endforall;

cover "a die sleeps while its peer drains"
  exists s: side_t do side[s].state = LOW & side[1 - s].state = DRAIN endexists;

cover "a drain with a request outstanding"
  exists s: side_t do side[s].state = DRAIN & side[s].tracked > 0 endexists;
