-- link message protocol of the adapter at its smallest colliding size:
-- data flows from side A to side B, acks, naks and credits flow back, and
-- both sides run the link state machine with INIT, retrain and reset

const
  SEQ_MOD: 4;
  WINDOW: 2;
  SLOTS: 1;
  CHAN_CAP: 2;
  APP_MOD: 3;
  CNT_MOD: 2;
  REPLAY_LIMIT: 2;
  MAX_FAULTS: 2;
  -- each false restores a rule from before the heard flag: a fresh side with
  -- seen clear agrees with every fresh INIT with seen set, and a fresh side
  -- takes the credit count of every INIT and ACK it receives
  HEARD_AGREE: true;
  FRESH_NO_CREDIT: true;

type
  seq_t: 0..SEQ_MOD-1;
  app_t: 0..APP_MOD-1;
  cnt_t: 0..CNT_MOD-1;
  side_t: enum { SIDE_A, SIDE_B };
  lstate_t: enum { TRAIN, INIT, ACTIVE };
  kind_t: enum { M_DATA, M_ACK, M_INIT };

  msg_t: record
    kind: kind_t;
    seq: seq_t;
    app: app_t;
    ack: seq_t;
    nak: boolean;
    credit: cnt_t;
    fresh: boolean;
    seen: boolean;
    active: boolean;
    heard: boolean;
    expected: seq_t;
    -- ghost: the sender's receive state belonged to the peer's current
    -- transmit epoch when the message was sent
    sync: boolean;
  end;

  chan_t: record
    count: 0..CHAN_CAP;
    msgs: array [0..CHAN_CAP-1] of msg_t;
  end;

  link_t: record
    state: lstate_t;
    fresh: boolean;
    seen: boolean;
    heard: boolean;
    init_due: boolean;
    reply_due: boolean;
  end;

var
  faults: 0..MAX_FAULTS;
  link: array [side_t] of link_t;
  chan: array [side_t] of chan_t;   -- chan[s] carries messages sent by s

  -- transmitter of side A
  next_seq: seq_t;
  base: seq_t;
  replay_ptr: seq_t;
  replay_app: array [seq_t] of app_t;
  next_app: app_t;
  sent_cnt: cnt_t;
  peer_freed: cnt_t;
  replay_count: 0..REPLAY_LIMIT;

  -- receiver of side B
  expected: seq_t;
  expected_app: app_t;
  nak_pending: boolean;
  nak_blocked: boolean;
  ack_news: boolean;
  occupancy: 0..SLOTS;
  freed_cnt: cnt_t;

  -- ghost state: A sent DATA since its last flush, B accepted DATA since its
  -- last flush, B's receive state belongs to A's current transmit epoch, and
  -- A's credit count came from a message sent while it did
  a_sent_any: boolean;
  b_got_any: boolean;
  sync: boolean;
  credit_sync: boolean;

function other(s: side_t): side_t;
begin
  if s = SIDE_A then return SIDE_B; else return SIDE_A; endif;
end;

function seq_sub(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function cnt_sub(a: cnt_t; b: cnt_t): cnt_t;
begin
  return (a + CNT_MOD - b) % CNT_MOD;
end;

-- with HEARD_AGREE a fresh side with seen clear takes a fresh INIT with
-- seen set only when the sender has heard from it since its last training
function agree(my_fresh: boolean; my_seen: boolean; m: msg_t): boolean;
begin
  if HEARD_AGREE & my_fresh & !my_seen & m.fresh & m.seen & !m.heard then
    return false;
  endif;
  return (my_fresh = m.fresh)
      | (!my_fresh & m.fresh & m.seen)
      | (my_fresh & my_seen & !m.fresh);
end;

-- with FRESH_NO_CREDIT a fresh side takes no credit counts
function credit_ok(s: side_t): boolean;
begin
  return !FRESH_NO_CREDIT | !link[s].fresh;
end;

procedure clear_msg(var m: msg_t);
begin
  undefine m;
end;

procedure push(s: side_t; m: msg_t);
begin
  assert chan[s].count < CHAN_CAP "channel overflow";
  chan[s].msgs[chan[s].count] := m;
  chan[s].count := chan[s].count + 1;
end;

procedure pop(s: side_t);
begin
  for i: 0..CHAN_CAP-2 do
    chan[s].msgs[i] := chan[s].msgs[i+1];
  endfor;
  undefine chan[s].msgs[CHAN_CAP-1];
  chan[s].count := chan[s].count - 1;
end;

procedure drop_at(s: side_t; k: 0..CHAN_CAP-1);
begin
  for i: 0..CHAN_CAP-2 do
    if i >= k then
      chan[s].msgs[i] := chan[s].msgs[i+1];
    endif;
  endfor;
  undefine chan[s].msgs[CHAN_CAP-1];
  chan[s].count := chan[s].count - 1;
end;

procedure flush_chan(s: side_t);
begin
  undefine chan[s].msgs;
  chan[s].count := 0;
end;

-- discard everything of the data path on one side and start fresh
procedure flush_side(s: side_t);
begin
  if s = SIDE_A then
    next_seq := 0;
    base := 0;
    replay_ptr := 0;
    undefine replay_app;
    next_app := 0;
    sent_cnt := 0;
    peer_freed := 0;
    replay_count := 0;
    a_sent_any := false;
    credit_sync := true;
    sync := !b_got_any;
  else
    expected := 0;
    expected_app := 0;
    nak_pending := false;
    nak_blocked := false;
    ack_news := false;
    occupancy := 0;
    freed_cnt := 0;
    -- the empty receive state still belongs to A's epoch when it held
    -- nothing of that epoch, or when A has sent nothing in it
    sync := (sync & !b_got_any) | !a_sent_any;
    b_got_any := false;
  endif;
end;

procedure send_init(s: side_t);
var m: msg_t;
begin
  undefine m;
  m.kind := M_INIT;
  m.fresh := link[s].fresh;
  m.seen := link[s].seen;
  m.active := link[s].state = ACTIVE;
  m.heard := link[s].heard;
  if s = SIDE_B then
    m.expected := expected;
    m.credit := freed_cnt;
    m.sync := sync;
  else
    m.expected := 0;
    m.credit := 0;
  endif;
  push(s, m);
end;

procedure go_active(s: side_t; m: msg_t);
begin
  link[s].state := ACTIVE;
  link[s].init_due := false;
  -- a handshake of two fresh sides starts from sequence zero; any other
  -- resumes from the peer's expected sequence number, and nothing is flushed
  if s = SIDE_A & !(link[s].fresh & m.fresh) then
    assert seq_sub(m.expected, base) <= seq_sub(next_seq, base) "resume outside the window";
    base := m.expected;
    replay_ptr := m.expected;
    replay_count := 0;
  endif;
  link[s].fresh := false;
end;

procedure take_credit(s: side_t; m: msg_t);
begin
  if s = SIDE_A & credit_ok(s) then
    peer_freed := m.credit;
    credit_sync := m.sync;
  endif;
end;

procedure receive_init(s: side_t; m: msg_t);
begin
  -- the counts are taken before the link decides on the INIT
  take_credit(s, m);
  link[s].heard := true;
  if m.fresh & !m.seen & !link[s].fresh then
    -- the peer was reset
    flush_side(s);
    link[s].fresh := true;
    link[s].seen := true;
    if link[s].state = ACTIVE then
      link[s].state := INIT;
    endif;
    link[s].init_due := true;
    link[s].reply_due := false;
  elsif m.fresh & !m.seen & link[s].fresh & link[s].seen then
    -- crossed first INITs or a peer reset during the handshake: flush only
    flush_side(s);
  elsif agree(link[s].fresh, link[s].seen, m) then
    link[s].seen := true;
    if m.seen then
      if link[s].state = INIT then
        go_active(s, m);
        link[s].reply_due := true;
      elsif !m.active then
        link[s].reply_due := true;
      endif;
    endif;
  endif;
end;

-- the receiver takes DATA in INIT as in ACTIVE
procedure receive_data(m: msg_t);
var d: seq_t;
begin
  if link[SIDE_B].state != TRAIN then
    d := seq_sub(m.seq, expected);
    if d = 0 then
      assert occupancy < SLOTS "segment arrived without a free slot";
      assert m.app = expected_app "data lost, duplicated or reordered";
      occupancy := occupancy + 1;
      b_got_any := true;
      expected := (expected + 1) % SEQ_MOD;
      expected_app := (expected_app + 1) % APP_MOD;
      nak_blocked := false;
      ack_news := true;
    elsif d < WINDOW then
      if !nak_blocked then
        nak_pending := true;
        nak_blocked := true;
      endif;
    else
      ack_news := true;
    endif;
  endif;
end;

procedure receive_ack(m: msg_t);
var acked: seq_t;
begin
  take_credit(SIDE_A, m);
  if link[SIDE_A].state = ACTIVE then
    acked := seq_sub((m.ack + 1) % SEQ_MOD, base);
    if acked <= seq_sub(next_seq, base) then
      if acked > 0 then
        replay_count := 0;
      endif;
      base := (m.ack + 1) % SEQ_MOD;
      if seq_sub(replay_ptr, base) > seq_sub(next_seq, base) then
        replay_ptr := base;
      endif;
      if m.nak then
        replay_ptr := base;
      endif;
    endif;
  endif;
end;

procedure start_retrain();
begin
  for s: side_t do
    link[s].state := TRAIN;
    link[s].heard := false;
    link[s].init_due := false;
    link[s].reply_due := false;
    flush_chan(s);
  endfor;
  replay_count := 0;
end;

-- ingress to side A

ruleset s: side_t do
  rule "train done"
    link[s].state = TRAIN
  ==>
    link[s].state := INIT;
    link[s].init_due := true;
  endrule;

  rule "send periodic init"
    link[s].state = INIT & chan[s].count < CHAN_CAP
  ==>
    send_init(s);
  endrule;

  rule "send init reply"
    link[s].reply_due & link[s].state = ACTIVE & chan[s].count < CHAN_CAP
  ==>
    send_init(s);
    link[s].reply_due := false;
  endrule;

  rule "receive init"
    chan[other(s)].count > 0 & chan[other(s)].msgs[0].kind = M_INIT & link[s].state != TRAIN
  ==>
    receive_init(s, chan[other(s)].msgs[0]);
    pop(other(s));
  endrule;

  rule "message arrives during training"
    chan[other(s)].count > 0 & link[s].state = TRAIN
  ==>
    pop(other(s));
  endrule;

  ruleset k: 0..CHAN_CAP-1 do
    rule "flit corrupted"
      k < chan[s].count & faults < MAX_FAULTS
    ==>
      faults := faults + 1;
      if s = SIDE_A & link[SIDE_B].state != TRAIN & !nak_blocked then
        nak_pending := true;
        nak_blocked := true;
      endif;
      drop_at(s, k);
    endrule;
  endruleset;

  -- a reset side drops its training request, so the PHY retrains both sides
  -- and the beats in flight are lost
  rule "side reset"
    faults < MAX_FAULTS
  ==>
    faults := faults + 1;
    start_retrain();
    flush_side(s);
    link[s].fresh := true;
    link[s].seen := false;
  endrule;
endruleset;

rule "retrain"
  (link[SIDE_A].state != TRAIN | link[SIDE_B].state != TRAIN) & faults < MAX_FAULTS
==>
  faults := faults + 1;
  start_retrain();
endrule;

-- transmitter

rule "send new data"
  link[SIDE_A].state = ACTIVE
  & replay_ptr = next_seq
  & seq_sub(next_seq, base) < WINDOW
  & cnt_sub(sent_cnt, peer_freed) < SLOTS
  & chan[SIDE_A].count < CHAN_CAP
==>
var m: msg_t;
begin
    undefine m;
    m.kind := M_DATA;
    m.seq := next_seq;
    m.app := next_app;
    replay_app[next_seq] := next_app;
    push(SIDE_A, m);
    next_seq := (next_seq + 1) % SEQ_MOD;
    replay_ptr := next_seq;
    next_app := (next_app + 1) % APP_MOD;
    sent_cnt := (sent_cnt + 1) % CNT_MOD;
    a_sent_any := true;
endrule;

rule "send replay"
  link[SIDE_A].state = ACTIVE
  & replay_ptr != next_seq
  & chan[SIDE_A].count < CHAN_CAP
==>
var m: msg_t;
begin
    undefine m;
    m.kind := M_DATA;
    m.seq := replay_ptr;
    m.app := replay_app[replay_ptr];
    push(SIDE_A, m);
    replay_ptr := (replay_ptr + 1) % SEQ_MOD;
endrule;

-- the timer expires only with nothing in flight either way, which keeps the
-- model within its time; an expiry with flits or acks in flight is checked in
-- model/flit_tx.m and by the go-back-N proof
rule "replay timer expires"
  link[SIDE_A].state = ACTIVE & base != next_seq
  & chan[SIDE_A].count = 0 & chan[SIDE_B].count = 0
==>
  if replay_count = REPLAY_LIMIT then
    start_retrain();
  else
    replay_count := replay_count + 1;
    replay_ptr := base;
  endif;
endrule;

rule "receive data"
  chan[SIDE_A].count > 0 & chan[SIDE_A].msgs[0].kind = M_DATA & link[SIDE_B].state != TRAIN
==>
  receive_data(chan[SIDE_A].msgs[0]);
  pop(SIDE_A);
endrule;

-- receiver

rule "egress frees a slot"
  occupancy > 0
==>
  occupancy := occupancy - 1;
  freed_cnt := (freed_cnt + 1) % CNT_MOD;
  ack_news := true;
endrule;

rule "send ack"
  link[SIDE_B].state = ACTIVE & (ack_news | nak_pending) & chan[SIDE_B].count < CHAN_CAP
==>
var m: msg_t;
begin
    undefine m;
    m.kind := M_ACK;
    m.ack := (expected + SEQ_MOD - 1) % SEQ_MOD;
    m.nak := nak_pending;
    m.credit := freed_cnt;
    m.sync := sync;
    push(SIDE_B, m);
    nak_pending := false;
    ack_news := false;
endrule;

-- the refresh period resends the full state, which covers a lost ACK; it is
-- only fired when the transmitter lacks that state, because a refresh that
-- changes nothing adds states and no behaviour
rule "refresh ack"
  link[SIDE_B].state = ACTIVE & chan[SIDE_B].count = 0
  & (peer_freed != freed_cnt | base != expected)
==>
var m: msg_t;
begin
  undefine m;
  m.kind := M_ACK;
  m.ack := (expected + SEQ_MOD - 1) % SEQ_MOD;
  m.nak := false;
  m.credit := freed_cnt;
  m.sync := sync;
  push(SIDE_B, m);
endrule;

rule "receive ack"
  chan[SIDE_B].count > 0 & chan[SIDE_B].msgs[0].kind = M_ACK & link[SIDE_A].state != TRAIN
==>
  receive_ack(chan[SIDE_B].msgs[0]);
  pop(SIDE_B);
endrule;

-- data and acks are only sent by one side each in this model
rule "unexpected message"
  chan[SIDE_B].count > 0 & chan[SIDE_B].msgs[0].kind = M_DATA
==>
  error "side B sent DATA";
endrule;

startstate
  faults := 0;
  for s: side_t do
    link[s].state := TRAIN;
    link[s].fresh := true;
    link[s].seen := false;
    link[s].heard := false;
    link[s].init_due := false;
    link[s].reply_due := false;
    flush_chan(s);
  endfor;
  a_sent_any := false;
  b_got_any := false;
  flush_side(SIDE_A);
  flush_side(SIDE_B);
endstartstate;

-- the transmitter never holds more than the window
invariant "window"
  seq_sub(next_seq, base) <= WINDOW;

-- credits in use never exceed the receiver's slots
invariant "credit bound"
  cnt_sub(sent_cnt, peer_freed) <= SLOTS;

-- the replay pointer stays inside the outstanding window
invariant "replay pointer"
  seq_sub(replay_ptr, base) <= seq_sub(next_seq, base);

-- while both sides are active in one epoch every credit is accounted for:
-- slots held plus segments sent but not yet accepted plus returns not yet seen
invariant "credit conservation"
  (link[SIDE_A].state = ACTIVE & link[SIDE_B].state = ACTIVE
   & !link[SIDE_A].fresh & !link[SIDE_B].fresh)
  ->
  cnt_sub(sent_cnt, freed_cnt) = (occupancy + seq_sub(next_seq, expected)) % CNT_MOD;

-- a side is ACTIVE only while the receive state of B belongs to the transmit
-- epoch of A, so no handshake completes on an INIT of a previous epoch
invariant "one epoch when active"
  (link[SIDE_A].state = ACTIVE | link[SIDE_B].state = ACTIVE) -> sync;

-- A holds no credit count that B sent while B's receive state belonged to an
-- earlier epoch of A
invariant "credit of the current epoch"
  credit_sync;

-- once faults stop, the link comes up and every flit is delivered
liveness "link up and drained"
  link[SIDE_A].state = ACTIVE & link[SIDE_B].state = ACTIVE
  & base = next_seq & next_app = APP_MOD - 1;
