-- =============================================================================
-- hmk_link_msg.m
-- Link retry, credit and retrain message model
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes and fault budgets
-- -----------------------------------------------------------------------------

const
  SEQ_N       : 4;
  WINDOW      : 2;
  NUM_VCS     : 1;
  CREDITS     : 1;
  CHAN_N      : 2;
  FLITS       : 1;

  LOSS_MAX    : 0;
  CORRUPT_MAX : 0;
  INSERT_MAX  : 0;
  ALIAS_MAX   : 0;
  ALIAS_ANY   : 0;
  DROP_MAX    : 0;
  DEATH_MAX   : 0;
  RESTART_MAX : 0;
  RESET_MAX   : 0;
  TOKEN_N     : 4;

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
  fill_t   : 0..CHAN_N;
  slot_t   : 0..CHAN_N-1;
  token_t  : 0..TOKEN_N-1;

  kind_t   : enum { DATA, NULLW, CTRL };
  ctype_t  : enum { ACK, NAK, REPLAY, INIT, INIT_ACK };
  rx_t     : enum { TRAINING, UP, UP_DISCARD };

  -- token counts training entries; an INIT_ACK echoes the token of the
  -- INIT it answers
  init_t : record
    token    : token_t;
    expected : seq_t;
    lost     : boolean;
    held     : array [vc_t] of credit_t;
  end;

  -- ctx is the CRC-8 context the word was sent with
  word_t : record
    kind   : kind_t;
    ctx    : seq_t;
    bad    : boolean;
    aliased : boolean;
    vc     : vc_t;
    id     : id_t;
    cvalid : boolean;
    cvc    : vc_t;
    ctype  : ctype_t;
    ack    : seq_t;
    init   : init_t;
    echo   : token_t;
  end;

  entry_t : record
    kind   : kind_t;
    vc     : vc_t;
    id     : id_t;
    cvalid : boolean;
    cvc    : vc_t;
  end;

  channel_t : record
    fill : fill_t;
    word : array [slot_t] of word_t;
  end;

  side_state_t : record
    rx         : rx_t;
    expected   : seq_t;
    nak_due    : boolean;
    nak_wait   : boolean;
    ack_due    : boolean;

    base       : seq_t;
    next       : seq_t;
    ptr        : seq_t;
    replay_due : boolean;
    buf        : array [seq_t] of entry_t;

    pending    : array [vc_t] of credit_t;
    mirror     : array [vc_t] of credit_t;
    inbuf      : array [vc_t] of credit_t;

    lost       : boolean;
    token      : token_t;
    got_init   : boolean;
    got_ack    : boolean;
    peer       : init_t;
    answering  : boolean;
    peer_up    : boolean;
    mine       : init_t;

    -- ghost state for the checks
    sent       : count_t;
    last       : count_t;
    maybe_lost : array [id_t] of boolean;
  end;

var
  side      : array [side_t] of side_state_t;
  chan      : array [side_t] of channel_t;
  losses    : 0..LOSS_MAX;
  corrupts  : 0..CORRUPT_MAX;
  inserts   : 0..INSERT_MAX;
  aliases   : 0..ALIAS_MAX;
  drops     : 0..DROP_MAX;
  deaths    : 0..DEATH_MAX;
  restarts  : 0..RESTART_MAX;
  resets    : 0..RESET_MAX;

-- -----------------------------------------------------------------------------
-- Sequence arithmetic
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

-- -----------------------------------------------------------------------------
-- Channel
-- -----------------------------------------------------------------------------

procedure push(c : side_t; w : word_t);
begin
  assert chan[c].fill < CHAN_N "channel overflow";
  chan[c].word[chan[c].fill] := w;
  chan[c].fill := chan[c].fill + 1;
end;

procedure remove(c : side_t; k : slot_t);
begin
  for m : slot_t do
    if m >= k & m + 1 < chan[c].fill then
      chan[c].word[m] := chan[c].word[m + 1];
    end;
  end;
  chan[c].fill := chan[c].fill - 1;
  undefine chan[c].word[chan[c].fill];
end;

procedure flush_channel(c : side_t);
begin
  chan[c].fill := 0;
  undefine chan[c].word;
end;

-- -----------------------------------------------------------------------------
-- Credits and held counts
-- -----------------------------------------------------------------------------

-- Credits of vc v carried by replay words of side i from seq first onward
function replay_credits(i : side_t; first : seq_t; v : vc_t) : count_t;
var n : count_t;
begin
  n := 0;
  for s : seq_t do
    if dist(first, s) < dist(first, side[i].next) & in_window(i, s) then
      if side[i].buf[s].cvalid & side[i].buf[s].cvc = v then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function replay_flits(i : side_t; first : seq_t; v : vc_t) : count_t;
var n : count_t;
begin
  n := 0;
  for s : seq_t do
    if dist(first, s) < dist(first, side[i].next) & in_window(i, s) then
      if side[i].buf[s].kind = DATA & side[i].buf[s].vc = v then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- Held: flits in the own buffer plus credits still pending. Credits carried
-- by replay words are left out, because they are dropped with the replay
-- buffer whenever the peer restarts its mirror from this count.
function held(i : side_t; v : vc_t) : credit_t;
var n : count_t;
begin
  n := side[i].inbuf[v] + side[i].pending[v];
  assert n <= CREDITS "held count above the credit limit";
  return n;
end;

function snapshot(i : side_t) : init_t;
var m : init_t;
begin
  m.token := side[i].token;
  m.expected := side[i].expected;
  m.lost := side[i].lost;
  for v : vc_t do
    m.held[v] := held(i, v);
  end;
  return m;
end;

-- -----------------------------------------------------------------------------
-- State changes
-- -----------------------------------------------------------------------------

procedure enter_training(i : side_t);
begin
  side[i].token := (side[i].token + 1) % TOKEN_N;
  side[i].rx := TRAINING;
  side[i].nak_due := false;
  side[i].nak_wait := false;
  side[i].ack_due := false;
  side[i].replay_due := false;
  side[i].got_init := false;
  side[i].got_ack := false;
  side[i].answering := false;
  side[i].peer_up := false;
  undefine side[i].peer;
  undefine side[i].mine;
  side[i].ptr := side[i].next;
end;

-- Every flit still in the replay buffer may be lost without error
procedure mark_replay_lost(i : side_t);
begin
  for s : seq_t do
    if in_window(i, s) & s != side[i].next then
      if side[i].buf[s].kind = DATA then
        side[i].maybe_lost[side[i].buf[s].id] := true;
      end;
    end;
  end;
end;

-- Credits of discarded replay words are dropped with them
procedure discard_replay(i : side_t);
begin
  mark_replay_lost(i);
  undefine side[i].buf;
end;

procedure go_up(i : side_t);
var p : init_t;
begin
  p := side[i].peer;
  side[i].mine := snapshot(i);

  if p.lost then
    discard_replay(i);
    side[i].base := p.expected;
    side[i].next := p.expected;
  elsif side[i].lost then
    discard_replay(i);
    side[i].base := p.expected;
    side[i].next := p.expected;
  else
    assert in_window(i, p.expected) "peer expects a number outside the window";
    for s : seq_t do
      if in_window(i, s) & dist(side[i].base, s) < dist(side[i].base, p.expected) then
        undefine side[i].buf[s];
      end;
    end;
    side[i].base := p.expected;
  end;
  side[i].ptr := side[i].base;

  if p.lost | side[i].lost then
    for v : vc_t do
      side[i].mirror[v] := p.held[v];
    end;
  end;

  side[i].rx := UP;
  side[i].answering := true;
  side[i].peer_up := false;
  side[i].got_init := false;
  side[i].got_ack := false;
end;

procedure restart(i : side_t);
begin
  mark_replay_lost(i);
  enter_training(i);
  side[i].lost := true;
  side[i].expected := 0;
  side[i].base := 0;
  side[i].next := 0;
  side[i].ptr := 0;
  undefine side[i].buf;
  for v : vc_t do
    side[i].pending[v] := 0;
    side[i].inbuf[v] := 0;
    side[i].mirror[v] := 0;
  end;
end;

-- Cumulative acknowledgement from the peer
procedure take_ack(i : side_t; a : seq_t);
begin
  assert in_window(i, a) "acknowledgement outside the window";
  for s : seq_t do
    if in_window(i, s) & dist(side[i].base, s) < dist(side[i].base, a) then
      undefine side[i].buf[s];
    end;
  end;
  if dist(side[i].base, side[i].ptr) < dist(side[i].base, a) then
    side[i].ptr := a;
  end;
  side[i].base := a;
end;

procedure take_nak(i : side_t; n : seq_t);
begin
  take_ack(i, n);
  side[i].ptr := n;
  side[i].replay_due := true;
end;

-- -----------------------------------------------------------------------------
-- Receiver
-- -----------------------------------------------------------------------------

procedure fail_check(i : side_t);
begin
  if side[i].rx = UP then
    side[i].rx := UP_DISCARD;
    side[i].nak_due := true;
    side[i].nak_wait := false;
  end;
end;

procedure deliver(i : side_t; w : word_t);
var j : side_t;
begin
  j := 1 - i;
  if w.kind = DATA then
    assert side[i].inbuf[w.vc] < CREDITS "credit violation at the buffer";
    assert side[j].last <= w.id "flit delivered twice or out of order";
    for k : id_t do
      if k >= side[j].last & k < w.id then
        assert side[j].maybe_lost[k] "flit lost";
      end;
    end;
    side[j].last := w.id + 1;
    side[i].inbuf[w.vc] := side[i].inbuf[w.vc] + 1;
  end;
  if w.cvalid then
    assert side[i].mirror[w.cvc] > 0 "credit returned twice";
    side[i].mirror[w.cvc] := side[i].mirror[w.cvc] - 1;
  end;
end;

procedure receive_init(i : side_t; w : word_t);
var same : boolean;
begin
  if side[i].rx = TRAINING then
    side[i].got_init := true;
    side[i].peer := w.init;
    if w.ctype = INIT_ACK & w.echo = side[i].token then
      side[i].got_ack := true;
    end;
    if side[i].got_ack then
      go_up(i);
    end;
  else
    -- A repeat of the INIT the link came up on is answered, not retrained on
    same := w.init = side[i].peer;
    if !same | (w.ctype = INIT & side[i].peer_up) then
      enter_training(i);
      side[i].got_init := true;
      side[i].peer := w.init;
    end;
  end;
end;

-- The own lost_state flag is kept until the peer is seen up, because the
-- peer may have missed the INIT that carried it
procedure peer_is_up(i : side_t);
begin
  side[i].peer_up := true;
  side[i].lost := false;
end;

procedure receive(i : side_t; w : word_t);
var j : side_t;
    crc8_ok : boolean;
begin
  j := 1 - i;
  crc8_ok := !w.bad & w.ctx = side[i].expected | w.aliased;

  if w.kind = CTRL & (w.ctype = INIT | w.ctype = INIT_ACK) then
    if !w.bad then
      receive_init(i, w);
    elsif side[i].rx = UP then
      fail_check(i);
    end;
    return;
  end;

  switch side[i].rx
  case TRAINING:
    -- everything else is dropped while training

  case UP:
    if !crc8_ok then
      fail_check(i);
    elsif w.kind = CTRL then
      peer_is_up(i);
      switch w.ctype
      case ACK:
        take_ack(i, w.ack);
      case NAK:
        take_nak(i, w.ack);
      case REPLAY:
        take_ack(i, w.ack);
      end;
    else
      deliver(i, w);
      side[i].expected := inc(side[i].expected);
      side[i].ack_due := true;
      side[i].answering := false;
      peer_is_up(i);
    end;

  case UP_DISCARD:
    if w.kind = CTRL & !w.bad then
      peer_is_up(i);
      switch w.ctype
      case ACK:
        take_ack(i, w.ack);
      case NAK:
        take_nak(i, w.ack);
      case REPLAY:
        take_ack(i, w.ack);
        if w.ctx = side[i].expected then
          side[i].rx := UP;
          side[i].nak_due := false;
          side[i].nak_wait := false;
        end;
      end;
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Transmitter words
-- -----------------------------------------------------------------------------

function control(i : side_t; t : ctype_t) : word_t;
var w : word_t;
begin
  undefine w;
  w.kind := CTRL;
  w.ctx := side[i].ptr;
  w.bad := false;
  w.aliased := false;
  w.cvalid := false;
  w.ctype := t;
  w.ack := side[i].expected;
  return w;
end;

-- Once up, answers repeat the contents the link came up with
function init_word(i : side_t; t : ctype_t) : word_t;
var w : word_t;
begin
  undefine w;
  w.kind := CTRL;
  w.ctx := 0;
  w.bad := false;
  w.aliased := false;
  w.cvalid := false;
  w.ctype := t;
  if side[i].rx = TRAINING then
    w.init := snapshot(i);
  else
    w.init := side[i].mine;
  end;
  if t = INIT_ACK then
    w.echo := side[i].peer.token;
  end;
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
  w.aliased := false;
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

function window_full(i : side_t) : boolean;
begin
  return dist(side[i].base, side[i].next) = WINDOW;
end;

function any_pending(i : side_t) : boolean;
begin
  return exists v : vc_t do side[i].pending[v] > 0 endexists;
end;

procedure new_word(i : side_t; var e : entry_t);
var s : seq_t;
begin
  if any_pending(i) then
    e.cvalid := true;
    for v : vc_t do
      if side[i].pending[v] > 0 then
        e.cvc := v;
      end;
    end;
    side[i].pending[e.cvc] := side[i].pending[e.cvc] - 1;
  else
    e.cvalid := false;
  end;
  s := side[i].next;
  side[i].buf[s] := e;
  side[i].next := inc(s);
  side[i].ptr := side[i].next;
  push(i, sequenced(i, s));
end;

-- -----------------------------------------------------------------------------
-- Start state
-- -----------------------------------------------------------------------------

startstate
begin
  undefine side;
  for i : side_t do
    side[i].base := 0;
    side[i].next := 0;
    side[i].token := 0;
    restart(i);
    for k : id_t do
      side[i].maybe_lost[k] := false;
    end;
    side[i].sent := 0;
    side[i].last := 0;
    side[i].lost := false;
    flush_channel(i);
  end;
  losses := 0;
  corrupts := 0;
  inserts := 0;
  aliases := 0;
  drops := 0;
  deaths := 0;
  restarts := 0;
  resets := 0;
end;

-- -----------------------------------------------------------------------------
-- Protocol rules
-- -----------------------------------------------------------------------------

ruleset i : side_t do

  rule "send INIT"
    side[i].rx = TRAINING & chan[i].fill = 0
  ==>
  begin
    if side[i].got_init then
      push(i, init_word(i, INIT_ACK));
    else
      push(i, init_word(i, INIT));
    end;
  end;

  -- Periodic sends are offered only while the peer needs them, which keeps
  -- the state space finite without hiding any order of arrival
  rule "answer INIT"
    side[i].rx != TRAINING & side[i].answering & chan[i].fill = 0
    & side[1 - i].rx = TRAINING
  ==>
  begin
    push(i, init_word(i, INIT_ACK));
  end;

  rule "send NAK"
    side[i].rx = UP_DISCARD & side[i].nak_due & chan[i].fill < CHAN_N
  ==>
  begin
    push(i, control(i, NAK));
    side[i].nak_due := false;
    side[i].nak_wait := true;
  end;

  rule "send REPLAY"
    side[i].rx != TRAINING & side[i].replay_due & chan[i].fill < CHAN_N
  ==>
  begin
    push(i, control(i, REPLAY));
    side[i].replay_due := false;
  end;

  rule "send ACK"
    side[i].rx != TRAINING & chan[i].fill < CHAN_N
    & (side[i].ack_due
       | chan[i].fill = 0
         & (side[i].base != side[i].next | side[1 - i].base != side[1 - i].next))
  ==>
  begin
    push(i, control(i, ACK));
    side[i].ack_due := false;
  end;

  rule "replay word"
    side[i].rx != TRAINING & !side[i].replay_due
    & side[i].ptr != side[i].next & chan[i].fill < CHAN_N
  ==>
  begin
    push(i, sequenced(i, side[i].ptr));
    side[i].ptr := inc(side[i].ptr);
  end;

  -- Flit k travels on VC k mod NUM_VCS
  rule "send flit"
    side[i].rx != TRAINING & !side[i].replay_due
    & side[i].ptr = side[i].next & !window_full(i)
    & chan[i].fill < CHAN_N & side[i].sent < FLITS
    & side[i].mirror[side[i].sent % NUM_VCS] < CREDITS
  ==>
  var e : entry_t;
  begin
    undefine e;
    e.kind := DATA;
    e.vc := side[i].sent % NUM_VCS;
    e.id := side[i].sent;
    side[i].sent := side[i].sent + 1;
    side[i].mirror[e.vc] := side[i].mirror[e.vc] + 1;
    new_word(i, e);
  end;

  rule "send null"
    side[i].rx != TRAINING & !side[i].replay_due
    & side[i].ptr = side[i].next & !window_full(i)
    & chan[i].fill < CHAN_N & any_pending(i)
  ==>
  var e : entry_t;
  begin
    undefine e;
    e.kind := NULLW;
    new_word(i, e);
  end;

  -- The NAK timer is longer than the replay round trip, so it can only
  -- expire once both channels are quiet
  rule "NAK timer"
    side[i].rx = UP_DISCARD & side[i].nak_wait
    & chan[0].fill = 0 & chan[1].fill = 0 & !side[1 - i].replay_due
  ==>
  begin
    side[i].nak_due := true;
    side[i].nak_wait := false;
  end;

  rule "receive word"
    chan[1 - i].fill > 0
  ==>
  var w : word_t;
  begin
    w := chan[1 - i].word[0];
    remove(1 - i, 0);
    receive(i, w);
  end;

  ruleset v : vc_t do
    rule "buffer frees a slot"
      side[i].inbuf[v] > 0
    ==>
    begin
      side[i].inbuf[v] := side[i].inbuf[v] - 1;
      assert side[i].pending[v] < CREDITS "pending credit overflow";
      side[i].pending[v] := side[i].pending[v] + 1;
    end;
  end;

  -- ---------------------------------------------------------------------------
  -- Faults
  -- ---------------------------------------------------------------------------

  ruleset k : slot_t do
    rule "word lost"
      losses < LOSS_MAX & k < chan[i].fill
    ==>
    begin
      losses := losses + 1;
      remove(i, k);
    end;

    rule "word corrupted"
      corrupts < CORRUPT_MAX & k < chan[i].fill & !chan[i].word[k].bad
    ==>
    begin
      corrupts := corrupts + 1;
      chan[i].word[k].bad := true;
    end;

    -- An aliased word passes the CRC-8 against any context. By default it
    -- only follows a corrupted word, as in a burst. ALIAS_ANY also lets it
    -- follow a lost or discarded word.
    rule "word aliases"
      aliases < ALIAS_MAX & k < chan[i].fill & chan[i].word[k].kind != CTRL
      & (ALIAS_ANY = 1 | k > 0 & chan[i].word[k - 1].bad)
    ==>
    begin
      aliases := aliases + 1;
      chan[i].word[k].aliased := true;
    end;
  end;

  rule "word inserted"
    inserts < INSERT_MAX & chan[i].fill < CHAN_N
  ==>
  var w : word_t;
  begin
    inserts := inserts + 1;
    undefine w;
    w.kind := NULLW;
    w.ctx := 0;
    w.bad := true;
    w.aliased := false;
    w.cvalid := false;
    push(i, w);
  end;

  -- A dead side drops its replay buffer at once and retrains as a side that
  -- lost its state, so no old word is sent again after the link recovers
  rule "watchdog expires"
    deaths < DEATH_MAX & side[i].rx != TRAINING
  ==>
  begin
    deaths := deaths + 1;
    discard_replay(i);
    side[i].base := side[i].next;
    side[i].ptr := side[i].next;
    side[i].lost := true;
    enter_training(i);
  end;

  rule "port restart"
    restarts < RESTART_MAX
  ==>
  begin
    restarts := restarts + 1;
    restart(i);
  end;

  -- A core reset also clears the token. It must outlast the one-way link
  -- latency, so every word already on the way in is dropped during it.
  rule "core reset"
    resets < RESET_MAX
  ==>
  begin
    resets := resets + 1;
    restart(i);
    side[i].token := 0;
    flush_channel(1 - i);
  end;

end;

rule "link drop"
  drops < DROP_MAX
==>
begin
  drops := drops + 1;
  flush_channel(0);
  flush_channel(1);
  for i : side_t do
    if side[i].rx != TRAINING then
      enter_training(i);
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

-- Per VC, the sender's count of uncredited flits equals its flits not yet
-- accepted plus the flits buffered downstream plus credits not yet accepted
invariant "credits conserved"
  forall i : side_t do forall v : vc_t do
    (side[i].rx = TRAINING | side[1 - i].rx = TRAINING)
    | (in_window(i, side[1 - i].expected) & in_window(1 - i, side[i].expected)
       & side[i].mirror[v] =
           replay_flits(i, side[1 - i].expected, v)
           + side[1 - i].inbuf[v] + side[1 - i].pending[v]
           + replay_credits(1 - i, side[i].expected, v))
  endforall endforall;

liveness "traffic completes"
  forall i : side_t do
    side[i].rx = UP & chan[i].fill = 0
    & side[i].sent = FLITS & side[i].base = side[i].next
    & (forall v : vc_t do
         side[i].pending[v] = 0 & side[i].inbuf[v] = 0 & side[i].mirror[v] = 0
       endforall)
    & (forall k : id_t do
         k < side[i].last | side[i].maybe_lost[k]
       endforall)
  endforall;
