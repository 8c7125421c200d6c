-- =============================================================================
-- hmk_link_pipe.m
-- Link transmit and receive pipelines, cycle by cycle
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes, timers and fault budgets
-- -----------------------------------------------------------------------------

const
  SEQ_N       : 4;
  WINDOW      : 2;
  NUM_VCS     : 1;
  CREDITS     : 1;
  FLITS       : 2;
  WIRE_N      : 1;
  NAK_TIMER   : 9;
  HEARTBEAT   : 6;
  ACK_STEP    : 2;

  LOSS_MAX    : 0;
  CORRUPT_MAX : 0;

-- -----------------------------------------------------------------------------
-- Types
-- -----------------------------------------------------------------------------

type
  side_t   : 0..1;
  seq_t    : 0..SEQ_N-1;
  vc_t     : 0..NUM_VCS-1;
  id_t     : 0..FLITS-1;
  count_t  : 0..FLITS;
  credit_t : 0..CREDITS;
  wire_t   : 0..WIRE_N-1;
  timer_t  : 0..NAK_TIMER;
  beat_t   : 0..HEARTBEAT;

  kind_t   : enum { NONE, DATA, NULLW, CTRL };
  ctype_t  : enum { ACK, NAK, REPLAY };
  rx_t     : enum { UP, UP_DISCARD };

  word_t : record
    kind   : kind_t;
    ctx    : seq_t;
    bad    : boolean;
    vc     : vc_t;
    id     : id_t;
    cvalid : boolean;
    cvc    : vc_t;
    ctype  : ctype_t;
    ack    : seq_t;
  end;

  entry_t : record
    kind   : kind_t;
    vc     : vc_t;
    id     : id_t;
    cvalid : boolean;
    cvc    : vc_t;
  end;

  side_state_t : record
    -- receive pipeline
    rx_reg      : word_t;
    rx          : rx_t;
    expected    : seq_t;
    nak_timer   : timer_t;

    -- receive to transmit hand-off, registered
    nak_req     : boolean;
    ack_in      : boolean;
    ack_value   : seq_t;
    nak_in      : boolean;

    -- transmit pipeline
    base        : seq_t;
    next        : seq_t;
    ptr         : seq_t;
    replay_due  : boolean;
    read_valid  : boolean;
    read_seq    : seq_t;
    buf         : array [seq_t] of entry_t;
    ack_sent    : seq_t;
    tail_due    : boolean;
    beat        : beat_t;
    tx_reg      : word_t;

    -- credits
    pending     : array [vc_t] of credit_t;
    mirror      : array [vc_t] of credit_t;
    inbuf       : array [vc_t] of credit_t;

    -- ghost
    sent        : count_t;
    last        : count_t;
  end;

var
  side     : array [side_t] of side_state_t;
  wire     : array [side_t] of array [wire_t] of word_t;
  losses   : 0..LOSS_MAX;
  corrupts : 0..CORRUPT_MAX;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------

function dist(a : seq_t; b : seq_t) : seq_t;
begin
  return (b + SEQ_N - a) % SEQ_N;
end;

function inc(a : seq_t) : seq_t;
begin
  return (a + 1) % SEQ_N;
end;

function in_window(i : side_t; s : seq_t) : boolean;
begin
  return dist(side[i].base, s) <= dist(side[i].base, side[i].next);
end;

function idle_word() : word_t;
var w : word_t;
begin
  undefine w;
  w.kind := NONE;
  return w;
end;

-- The context of a control word is the number of the next sequenced word
-- to leave, which is the one waiting in the replay read stage if any
function context(i : side_t) : seq_t;
begin
  if side[i].read_valid then
    return side[i].read_seq;
  else
    return side[i].ptr;
  end;
end;

function control(i : side_t; t : ctype_t) : word_t;
var w : word_t;
begin
  undefine w;
  w.kind := CTRL;
  w.ctx := context(i);
  w.bad := false;
  w.cvalid := false;
  w.ctype := t;
  w.ack := side[i].expected;
  return w;
end;

function sequenced(i : side_t; s : seq_t) : word_t;
var w : word_t;
    e : entry_t;
begin
  undefine w;
  e := side[i].buf[s];
  w.kind := e.kind;
  w.ctx := s;
  w.bad := false;
  if e.kind = DATA then
    w.vc := e.vc;
    w.id := e.id;
  end;
  w.cvalid := e.cvalid;
  if e.cvalid then
    w.cvc := e.cvc;
  end;
  return w;
end;

function any_pending(i : side_t) : boolean;
begin
  return exists v : vc_t do side[i].pending[v] > 0 endexists;
end;

-- -----------------------------------------------------------------------------
-- Receive stage (cycle 1 of a word)
-- -----------------------------------------------------------------------------

procedure fail_check(i : side_t);
begin
  if side[i].rx = UP then
    side[i].rx := UP_DISCARD;
    side[i].nak_req := true;
    side[i].nak_timer := NAK_TIMER;
  end;
end;

procedure take_control(i : side_t; w : word_t);
begin
  side[i].ack_in := true;
  side[i].ack_value := w.ack;
  side[i].nak_in := w.ctype = NAK;
end;

procedure receive(i : side_t);
var w : word_t;
    j : side_t;
begin
  j := 1 - i;
  w := side[i].rx_reg;
  side[i].ack_in := false;
  side[i].nak_in := false;

  -- NAK suppression timer
  if side[i].rx = UP_DISCARD & side[i].nak_timer > 0 then
    side[i].nak_timer := side[i].nak_timer - 1;
    if side[i].nak_timer = 0 then
      side[i].nak_req := true;
      side[i].nak_timer := NAK_TIMER;
    end;
  end;

  if w.kind = NONE then
    return;
  end;

  if side[i].rx = UP then
    if w.bad | w.ctx != side[i].expected then
      fail_check(i);
    elsif w.kind = CTRL then
      take_control(i, w);
    else
      if w.kind = DATA then
        assert side[i].inbuf[w.vc] < CREDITS "credit violation at the buffer";
        assert w.id = side[j].last "flit lost, repeated or reordered";
        side[j].last := side[j].last + 1;
        side[i].inbuf[w.vc] := side[i].inbuf[w.vc] + 1;
      end;
      if w.cvalid then
        assert side[i].mirror[w.cvc] > 0 "credit returned twice";
        side[i].mirror[w.cvc] := side[i].mirror[w.cvc] - 1;
      end;
      side[i].expected := inc(side[i].expected);
    end;
  elsif w.kind = CTRL & !w.bad then
    take_control(i, w);
    if w.ctype = REPLAY & w.ctx = side[i].expected then
      side[i].rx := UP;
      side[i].nak_timer := 0;
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Transmit stage (tx register loaded at the end of the cycle)
-- -----------------------------------------------------------------------------

procedure take_ack(i : side_t; a : seq_t);
begin
  if in_window(i, a) then
    for s : seq_t do
      if in_window(i, s) & dist(side[i].base, s) < dist(side[i].base, a) then
        undefine side[i].buf[s];
      end;
    end;
    if side[i].read_valid & dist(side[i].base, side[i].read_seq) < dist(side[i].base, a) then
      side[i].read_valid := false;
      undefine side[i].read_seq;
    end;
    if dist(side[i].base, side[i].ptr) < dist(side[i].base, a) then
      side[i].ptr := a;
    end;
    side[i].base := a;
  end;
end;

procedure transmit(i : side_t; offer : boolean; release : 0..NUM_VCS);
var e : entry_t;
    w : word_t;
    s : seq_t;
    v : vc_t;
    consumed : boolean;
    behind : boolean;
begin
  -- Acknowledgement and NAK from the own receiver, one cycle old
  if side[i].ack_in then
    if side[i].nak_in & in_window(i, side[i].ack_value) then
      take_ack(i, side[i].ack_value);
      side[i].ptr := side[i].ack_value;
      side[i].read_valid := false;
      undefine side[i].read_seq;
      side[i].replay_due := true;
    else
      take_ack(i, side[i].ack_value);
    end;
  end;

  -- Word select
  undefine e;
  w := idle_word();
  consumed := false;
  behind := side[i].read_valid | side[i].ptr != side[i].next;
  if side[i].beat > 0 then
    side[i].beat := side[i].beat - 1;
  end;

  if side[i].nak_req then
    w := control(i, NAK);
    side[i].nak_req := false;
  elsif side[i].replay_due then
    w := control(i, REPLAY);
    side[i].replay_due := false;
  elsif dist(side[i].ack_sent, side[i].expected) >= ACK_STEP then
    w := control(i, ACK);
  elsif side[i].read_valid then
    w := sequenced(i, side[i].read_seq);
    consumed := true;
  elsif !behind & offer & side[i].sent < FLITS
        & dist(side[i].base, side[i].next) < WINDOW
        & side[i].mirror[side[i].sent % NUM_VCS] < CREDITS then
    undefine e;
    e.kind := DATA;
    e.vc := side[i].sent % NUM_VCS;
    e.id := side[i].sent;
    side[i].sent := side[i].sent + 1;
    side[i].mirror[e.vc] := side[i].mirror[e.vc] + 1;
  elsif !behind & any_pending(i) & dist(side[i].base, side[i].next) < WINDOW then
    undefine e;
    e.kind := NULLW;
  elsif side[i].ack_sent != side[i].expected | side[i].tail_due
        | side[i].beat = 0 then
    w := control(i, ACK);
  end;

  -- New sequenced word takes one pending credit and enters the replay buffer
  if !isundefined(e.kind) then
    e.cvalid := any_pending(i);
    if e.cvalid then
      e.cvc := 0;
      for u : vc_t do
        if side[i].pending[u] > 0 then
          e.cvc := u;
        end;
      end;
      side[i].pending[e.cvc] := side[i].pending[e.cvc] - 1;
    end;
    s := side[i].next;
    side[i].buf[s] := e;
    side[i].next := inc(s);
    side[i].ptr := side[i].next;
    w := sequenced(i, s);
  end;

  -- A control word follows the last sequenced word before an idle cycle,
  -- so a lost last word is found without waiting for the heartbeat
  if w.kind = CTRL then
    side[i].ack_sent := w.ack;
    side[i].beat := HEARTBEAT;
    side[i].tail_due := false;
  elsif w.kind != NONE then
    side[i].tail_due := true;
  end;

  -- Replay read stage: the RAM holds its data until the next read
  if consumed then
    side[i].read_valid := false;
    undefine side[i].read_seq;
  end;
  if !side[i].read_valid & side[i].ptr != side[i].next then
    side[i].read_valid := true;
    side[i].read_seq := side[i].ptr;
    side[i].ptr := inc(side[i].ptr);
  end;

  -- Credit released by the input buffer this cycle
  if release > 0 then
    v := release - 1;
    side[i].inbuf[v] := side[i].inbuf[v] - 1;
    assert side[i].pending[v] < CREDITS "pending credit overflow";
    side[i].pending[v] := side[i].pending[v] + 1;
  end;

  side[i].tx_reg := w;
end;

-- -----------------------------------------------------------------------------
-- Start state
-- -----------------------------------------------------------------------------

startstate
begin
  undefine side;
  undefine wire;
  for i : side_t do
    side[i].rx_reg := idle_word();
    side[i].tx_reg := idle_word();
    side[i].rx := UP;
    side[i].expected := 0;
    side[i].nak_timer := 0;
    side[i].nak_req := false;
    side[i].ack_in := false;
    side[i].nak_in := false;
    side[i].base := 0;
    side[i].next := 0;
    side[i].ptr := 0;
    side[i].replay_due := false;
    side[i].read_valid := false;
    side[i].ack_sent := 0;
    side[i].tail_due := false;
    side[i].beat := HEARTBEAT;
    for v : vc_t do
      side[i].pending[v] := 0;
      side[i].mirror[v] := 0;
      side[i].inbuf[v] := 0;
    end;
    side[i].sent := 0;
    side[i].last := 0;
    for k : wire_t do
      wire[i][k] := idle_word();
    end;
  end;
  losses := 0;
  corrupts := 0;
end;

-- -----------------------------------------------------------------------------
-- One clock cycle of both ends
-- -----------------------------------------------------------------------------

-- fault: 0 none, 1 lose, 2 corrupt, applied to the word leaving side f
ruleset offer0 : boolean; offer1 : boolean;
        release0 : 0..NUM_VCS; release1 : 0..NUM_VCS;
        fault : 0..2; f : side_t do
  rule "clock"
    (release0 = 0 | side[0].inbuf[release0 - 1] > 0)
    & (release1 = 0 | side[1].inbuf[release1 - 1] > 0)
    & (fault = 0 & f = 0
       | fault = 1 & losses < LOSS_MAX & side[f].tx_reg.kind != NONE
       | fault = 2 & corrupts < CORRUPT_MAX & side[f].tx_reg.kind != NONE)
  ==>
  var leaving : array [side_t] of word_t;
  begin
    -- Wire faults on the words leaving the tx registers
    for i : side_t do
      leaving[i] := side[i].tx_reg;
    end;
    if fault = 1 then
      losses := losses + 1;
      leaving[f] := idle_word();
    elsif fault = 2 then
      corrupts := corrupts + 1;
      leaving[f].bad := true;
    end;

    -- Transmit sees the receive hand-off registered last cycle
    transmit(0, offer0, release0);
    transmit(1, offer1, release1);

    -- Receive stage reads the rx register loaded last cycle
    for i : side_t do
      receive(i);
    end;

    -- Wire and rx register shift
    for i : side_t do
      side[1 - i].rx_reg := wire[i][WIRE_N - 1];
      for k : wire_t do
        if k > 0 then
          wire[i][k] := wire[i][k - 1];
        end;
      end;
      wire[i][0] := leaving[i];
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

invariant "window bounded"
  forall i : side_t do
    dist(side[i].base, side[i].next) <= WINDOW
  endforall;

liveness "traffic completes"
  forall i : side_t do
    side[i].sent = FLITS & side[1 - i].last = FLITS
    & side[i].base = side[i].next & side[i].rx = UP
    & (forall v : vc_t do
         side[i].pending[v] = 0 & side[i].inbuf[v] = 0 & side[i].mirror[v] = 0
       endforall)
  endforall;
