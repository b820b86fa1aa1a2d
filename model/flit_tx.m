-- transmit pipeline of the adapter, cycle by cycle, at the proof size
-- (3-bit sequence numbers, 4-entry replay window): slot choice in S0, replay
-- table write or read in S1, beat 0 in S2 and beat 1 in S3, then the
-- receiver's CRC and sequence check and its one-piece-per-cycle unpacking

const
  SEQ_MOD: 8;
  WINDOW: 4;
  QUEUE_MAX: 4;
  MAX_FAULTS: 2;
  REPLAY_LIMIT: 3;

type
  seq_t: 0..SEQ_MOD-1;
  entry_t: 0..WINDOW-1;
  pieces_t: 1..3;

  stage_t: record
    valid: boolean;
    seq: seq_t;
    pieces: pieces_t;
    first: boolean;
    content: seq_t;
  end;

var
  faults: 0..MAX_FAULTS;
  phase: 0..1;

  -- replay table: what S1 wrote for each entry
  table_content: array [entry_t] of seq_t;
  table_pieces: array [entry_t] of pieces_t;

  -- transmit state
  next_seq: seq_t;
  base: seq_t;
  replay_ptr: seq_t;
  debt: 0..1;
  replay_count: 0..REPLAY_LIMIT;
  s0: stage_t;
  s1: stage_t;
  s2: stage_t;
  s3: stage_t;

  -- receive state
  expected: seq_t;
  nak_blocked: boolean;
  queue: 0..QUEUE_MAX;
  ack_valid: boolean;
  ack_seq: seq_t;
  ack_nak: boolean;

function seq_sub(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function outstanding(): seq_t;
begin
  return seq_sub(next_seq, base);
end;

procedure clear_stage(var st: stage_t);
begin
  st.valid := false;
  undefine st.seq;
  undefine st.pieces;
  undefine st.first;
  undefine st.content;
end;

-- receiver: beat 1 of a flit has arrived with or without a CRC error
procedure receive(st: stage_t; corrupt: boolean);
var d: seq_t;
begin
  if corrupt then
    if !nak_blocked then
      ack_valid := true;
      ack_seq := (expected + SEQ_MOD - 1) % SEQ_MOD;
      ack_nak := true;
      nak_blocked := true;
    endif;
  else
    d := seq_sub(st.seq, expected);
    if d = 0 then
      assert st.content = st.seq "replay table returned another flit";
      assert queue + st.pieces <= QUEUE_MAX "receiver piece queue overflow";
      queue := queue + st.pieces;
      expected := (expected + 1) % SEQ_MOD;
      nak_blocked := false;
      ack_valid := true;
      ack_seq := st.seq;
      ack_nak := false;
    elsif d < WINDOW then
      if !nak_blocked then
        ack_valid := true;
        ack_seq := (expected + SEQ_MOD - 1) % SEQ_MOD;
        ack_nak := true;
        nak_blocked := true;
      endif;
    else
      ack_valid := true;
      ack_seq := (expected + SEQ_MOD - 1) % SEQ_MOD;
      ack_nak := false;
    endif;
  endif;
end;

-- transmitter: an ack field arrives; a NAK restarts the replay from ack + 1,
-- abandoning any replay in progress
procedure take_ack();
var acked: seq_t;
begin
  acked := seq_sub((ack_seq + 1) % SEQ_MOD, base);
  if acked <= outstanding() then
    if acked > 0 then
      replay_count := 0;
    endif;
    base := (ack_seq + 1) % SEQ_MOD;
    if seq_sub(replay_ptr, base) > outstanding() then
      replay_ptr := base;
    endif;
    if ack_nak then
      replay_ptr := base;
      if replay_count < REPLAY_LIMIT then
        replay_count := replay_count + 1;
      endif;
    endif;
  endif;
  ack_valid := false;
end;

-- slot choice: replay first, then new data, within the piece debt
procedure choose(new_pieces: pieces_t);
var p: 0..3;
begin
  clear_stage(s0);
  if phase = 0 then
    if replay_ptr != next_seq then
      p := table_pieces[replay_ptr % WINDOW];
      if debt + p <= 3 then
        s0.valid := true;
        s0.seq := replay_ptr;
        s0.pieces := p;
        s0.first := false;
        replay_ptr := (replay_ptr + 1) % SEQ_MOD;
      endif;
    elsif outstanding() < WINDOW then
      -- a new flit is closed early so the debt never passes one
      if new_pieces + debt > 3 then
        p := 3 - debt;
      else
        p := new_pieces;
      endif;
      s0.valid := true;
      s0.seq := next_seq;
      s0.pieces := p;
      s0.first := true;
      next_seq := (next_seq + 1) % SEQ_MOD;
      replay_ptr := next_seq;
    endif;
    if s0.valid then
      if debt + s0.pieces >= 2 then
        debt := debt + s0.pieces - 2;
      else
        debt := 0;
      endif;
    else
      debt := 0;
    endif;
  endif;
end;

ruleset corrupt: boolean; deliver: boolean; expire: boolean; new_pieces: pieces_t do
  rule "cycle"
    (!corrupt | (s3.valid & faults < MAX_FAULTS))
    & (!deliver | ack_valid)
    & (!expire | outstanding() > 0)
    & (new_pieces = 1 | (phase = 0 & replay_ptr = next_seq & outstanding() < WINDOW))
  ==>
    -- receiver takes beat 1 of the flit in S3, then unpacks one piece
    if s3.valid then
      if corrupt then
        faults := faults + 1;
      endif;
      receive(s3, corrupt);
    endif;
    if queue > 0 then
      queue := queue - 1;
    endif;

    -- ack path and replay timer
    if deliver then
      take_ack();
    endif;
    if expire & replay_ptr = next_seq then
      replay_ptr := base;
      if replay_count < REPLAY_LIMIT then
        replay_count := replay_count + 1;
      endif;
    endif;

    -- replay table write for a new flit, read for a replayed one, in S1
    if s1.valid then
      if s1.first then
        table_content[s1.seq % WINDOW] := s1.seq;
        table_pieces[s1.seq % WINDOW] := s1.pieces;
        s1.content := s1.seq;
      else
        s1.content := table_content[s1.seq % WINDOW];
      endif;
    endif;

    s3 := s2;
    s2 := s1;
    s1 := s0;
    choose(new_pieces);
    phase := 1 - phase;
  endrule;
endruleset;

startstate
  faults := 0;
  phase := 0;
  undefine table_content;
  undefine table_pieces;
  next_seq := 0;
  base := 0;
  replay_ptr := 0;
  debt := 0;
  replay_count := 0;
  clear_stage(s0);
  clear_stage(s1);
  clear_stage(s2);
  clear_stage(s3);
  expected := 0;
  nak_blocked := false;
  queue := 0;
  ack_valid := false;
  undefine ack_seq;
  ack_nak := false;
endstartstate;

invariant "window"
  outstanding() <= WINDOW;

invariant "replay pointer inside the window"
  seq_sub(replay_ptr, base) <= outstanding();

invariant "receiver inside the window"
  seq_sub(expected, base) <= outstanding();

liveness "everything delivered"
  base = next_seq & next_seq = 0 & !s1.valid & !s2.valid & !s3.valid & queue = 0;
