-- ============================================================================
-- frer_pipeline.m : recovery pipeline with bypass, cycle by cycle
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------
const
  FUNCTIONS : 2;
  SEQ_SPACE : 8;
  HISTORY   : 2;
  WINDOW    : 4;   -- release window slots, at least 2 x HISTORY - 1
  FRAME_IDS : 4;   -- frame identifiers, reused round robin
  OPS       : 4;   -- events and timer requests per run

type
  fn_t    : 0..FUNCTIONS-1;
  seq_t   : 0..SEQ_SPACE-1;
  slot_t  : 0..WINDOW-1;
  hist_t  : 0..HISTORY-1;
  frame_t : 0..FRAME_IDS-1;

  op_e : enum { OP_EVENT, OP_RELEASE, OP_HOLD_TIMEOUT, OP_RESET_TIMEOUT };

  state_s : record
    take_any      : boolean;
    recov         : seq_t;
    hist          : array [hist_t] of boolean;
    rel           : seq_t;
    held          : array [slot_t] of boolean;
    held_count    : 0..WINDOW;
    flushing      : boolean;
    flush_to      : seq_t;
    reset_pending : boolean;
  end;

  -- result of one operation
  result_s : record
    emit      : boolean;   -- an event leaves with this frame
    frame     : frame_t;
    hold      : boolean;   -- write the frame into the window
    hold_slot : slot_t;
    read      : boolean;   -- read a held frame out of the window
    read_slot : slot_t;
  end;

  stage_s : record
    valid : boolean;
    op    : op_e;
    fn    : fn_t;
    seq   : seq_t;
    frame : frame_t;
    ram   : state_s;   -- state read from the RAM
    st    : state_s;   -- state after the operation, stages D and E
    res   : result_s;
    ref_frame : frame_t;  -- frame the reference releases
  end;

var
  ram        : array [fn_t] of state_s;
  window     : array [fn_t] of array [slot_t] of frame_t;
  ref        : array [fn_t] of state_s;
  ref_window : array [fn_t] of array [slot_t] of frame_t;
  sb, sr, sc, sd, se, sf : stage_s;  -- sr holds the registered RAM word
  pending    : array [fn_t] of boolean;
  fifo       : array [0..FUNCTIONS-1] of fn_t;
  fifo_count : 0..FUNCTIONS;
  ops_left   : 0..OPS;
  next_id    : frame_t;

-- ----------------------------------------------------------------------------
-- Sequence arithmetic
-- ----------------------------------------------------------------------------
function dist(a : seq_t; b : seq_t) : -SEQ_SPACE..SEQ_SPACE;
var d : 0..SEQ_SPACE-1;
begin
  d := (a - b + SEQ_SPACE) % SEQ_SPACE;
  if d >= SEQ_SPACE / 2 then
    return d - SEQ_SPACE;
  end;
  return d;
end;

function add(a : seq_t; n : 0..SEQ_SPACE) : seq_t;
begin
  return (a + n) % SEQ_SPACE;
end;

-- ----------------------------------------------------------------------------
-- One operation on one function, as the sequential algorithm defines it
-- ----------------------------------------------------------------------------
procedure reset_now(var st : state_s);
begin
  st.take_any      := true;
  st.reset_pending := false;
  st.flushing      := false;
  for i : hist_t do st.hist[i] := false; end;
  undefine st.recov;
  undefine st.rel;
  undefine st.flush_to;
end;

procedure start_flush(var st : state_s; target : seq_t);
begin
  if !st.reset_pending then
    if !st.flushing | dist(target, st.flush_to) > 0 then
      st.flush_to := target;
    end;
    st.flushing := true;
  end;
end;

function work_left(st : state_s) : boolean;
begin
  if st.take_any then
    return false;
  end;
  return st.held[st.rel % WINDOW] | st.flushing;
end;

procedure clear_result(var res : result_s);
begin
  res.emit := false;
  res.hold := false;
  res.read := false;
  undefine res.frame;
  undefine res.hold_slot;
  undefine res.read_slot;
end;

procedure step(op : op_e; s : seq_t; f : frame_t; var st : state_s; var res : result_s);
var d : -SEQ_SPACE..SEQ_SPACE; r : -SEQ_SPACE..SEQ_SPACE; pass : boolean;
    k : 0..WINDOW; lim : -SEQ_SPACE..SEQ_SPACE; target : seq_t; top : seq_t;
begin
  clear_result(res);
  switch op
  case OP_EVENT:
    if st.take_any then
      st.take_any := false;
      st.recov := s;
      for i : hist_t do st.hist[i] := true; end;
      st.rel := add(s, 1);
      res.emit := true;
      res.frame := f;
      return;
    end;
    pass := false;
    top := st.recov;
    d := dist(s, st.recov);
    if d >= HISTORY | d <= -HISTORY then
      pass := false;
    elsif d <= 0 then
      if !st.hist[-d] then
        st.hist[-d] := true;
        pass := true;
      end;
    else
      for i := HISTORY-1 to 0 by -1 do
        if i >= d then
          st.hist[i] := st.hist[i - d];
        else
          st.hist[i] := false;
        end;
      end;
      st.hist[0] := true;
      st.recov := s;
      pass := true;
    end;
    if pass & st.reset_pending then
      st.reset_pending := false;
      st.flush_to := add(top, 1);
    end;
    if pass then
      if st.flushing then
        r := dist(s, st.flush_to);
      else
        r := dist(s, st.rel);
      end;
      if r = 0 & !st.flushing then
        st.rel := add(s, 1);
        res.emit := true;
        res.frame := f;
      elsif r >= 0 & !st.held[s % WINDOW] then
        st.held[s % WINDOW] := true;
        st.held_count := st.held_count + 1;
        res.hold := true;
        res.hold_slot := s % WINDOW;
        res.frame := f;
        if dist(s, st.rel) >= HISTORY then
          start_flush(st, add(s, SEQ_SPACE - HISTORY + 1));
        end;
      end;
    end;

    -- only a release ends a flush
    if st.flushing & !st.reset_pending then
      assert dist(st.flush_to, st.rel) > 0 "an event reached the flush target";
    end;

  case OP_RELEASE:
    if st.take_any then
      return;
    end;
    k := WINDOW;
    for i := WINDOW-1 to 0 by -1 do
      if st.held[add(st.rel, i) % WINDOW] then
        k := i;
      end;
    end;
    if st.reset_pending then
      target := add(st.recov, 1);
    else
      target := st.flush_to;
    end;
    if st.flushing then
      lim := dist(target, st.rel);
    else
      lim := 0;
    end;
    if k = 0 | (st.flushing & k < lim) then
      res.read := true;
      res.read_slot := add(st.rel, k) % WINDOW;
      st.held[add(st.rel, k) % WINDOW] := false;
      st.held_count := st.held_count - 1;
      st.rel := add(st.rel, k + 1);
    elsif st.flushing then
      st.rel := target;
    end;
    if st.flushing & st.rel = target then
      st.flushing := false;
      undefine st.flush_to;
      if st.reset_pending then
        assert st.held_count = 0 "reset completes with frames held";
        reset_now(st);
      end;
    end;

  case OP_HOLD_TIMEOUT:
    if !st.take_any & st.held_count > 0 & !st.flushing & !st.reset_pending then
      start_flush(st, add(st.recov, 1));
    end;

  case OP_RESET_TIMEOUT:
    if !st.take_any & !st.reset_pending then
      if st.held_count = 0 & !st.flushing then
        reset_now(st);
      else
        st.reset_pending := true;
        st.flushing := true;
        undefine st.flush_to;
      end;
    end;
  endswitch;
end;

-- ----------------------------------------------------------------------------
-- Comparison that never reads an undefined field
-- ----------------------------------------------------------------------------
function same(a : state_s; b : state_s) : boolean;
begin
  if a.take_any != b.take_any | a.held_count != b.held_count
     | a.flushing != b.flushing | a.reset_pending != b.reset_pending then
    return false;
  end;
  for i : slot_t do
    if a.held[i] != b.held[i] then return false; end;
  end;
  for i : hist_t do
    if a.hist[i] != b.hist[i] then return false; end;
  end;
  if !a.take_any then
    if a.recov != b.recov | a.rel != b.rel then return false; end;
  end;
  if a.flushing & !a.reset_pending then
    if a.flush_to != b.flush_to then return false; end;
  end;
  return true;
end;

procedure idle(var s : stage_s);
begin
  undefine s;
  s.valid := false;
end;

-- ----------------------------------------------------------------------------
-- One clock cycle: the new operation enters stage B
-- ----------------------------------------------------------------------------
procedure clock(enter : boolean; op : op_e; fn : fn_t; s : seq_t);
var nb, nr, nc, nd, ne, nf : stage_s; cur : state_s; ref_res : result_s;
begin
  -- stage F leaves, the others move on
  nf := se;
  ne := sd;

  -- stage D: window read data arrives, state is written back
  nd := sc;
  if sc.valid then
    -- bypass: the three writes that the registered RAM word cannot show
    if sd.valid & sd.fn = sc.fn then
      cur := sd.st;
    elsif se.valid & se.fn = sc.fn then
      cur := se.st;
    elsif sf.valid & sf.fn = sc.fn then
      cur := sf.st;
    else
      cur := sc.ram;
    end;
    assert same(cur, ref[sc.fn]) "bypassed state differs from the sequential state";

    -- reference applies the operation in order
    step(sc.op, sc.seq, sc.frame, ref[sc.fn], ref_res);
    if ref_res.read then
      nd.ref_frame := ref_window[sc.fn][ref_res.read_slot];
    end;
    if ref_res.hold then
      ref_window[sc.fn][ref_res.hold_slot] := sc.frame;
    end;

    -- pipeline applies it to the bypassed state
    step(sc.op, sc.seq, sc.frame, cur, nd.res);
    nd.st := cur;
    undefine nd.ram;
  end;

  -- pending release work, decided in stage D
  if sd.valid then
    if sd.op = OP_RELEASE then
      if work_left(sd.st) then
        assert fifo_count < FUNCTIONS "release queue overflow";
        fifo[fifo_count] := sd.fn;
        fifo_count := fifo_count + 1;
      else
        pending[sd.fn] := false;
      end;
    elsif work_left(sd.st) & !pending[sd.fn] then
      assert fifo_count < FUNCTIONS "release queue overflow";
      fifo[fifo_count] := sd.fn;
      fifo_count := fifo_count + 1;
      pending[sd.fn] := true;
    end;
    -- the window read issued in stage C returns the frame
    if sd.res.read then
      sd.res.frame := window[sd.fn][sd.res.read_slot];
      sd.res.emit := true;
      assert sd.res.frame = sd.ref_frame "released frame differs from the sequential one";
    end;
    ne := sd;
  end;

  -- window writes and RAM writes land at the end of the cycle
  if sc.valid & nd.res.hold then
    window[sc.fn][nd.res.hold_slot] := sc.frame;
  end;

  -- stage B reads the RAM before this cycle's write lands, and the word is
  -- registered in stage R
  nc := sr;
  nr := sb;
  if sb.valid then
    nr.ram := ram[sb.fn];
  end;
  if sd.valid then
    ram[sd.fn] := sd.st;
  end;

  -- entry
  idle(nb);
  if enter then
    nb.valid := true;
    nb.op := op;
    nb.fn := fn;
    nb.seq := s;
    nb.frame := next_id;
    next_id := (next_id + 1) % FRAME_IDS;
  elsif fifo_count > 0 then
    nb.valid := true;
    nb.op := OP_RELEASE;
    nb.fn := fifo[0];
    for i : 0..FUNCTIONS-2 do
      if i + 1 < fifo_count then
        fifo[i] := fifo[i + 1];
      end;
    end;
    fifo_count := fifo_count - 1;
    undefine fifo[fifo_count];
  end;

  sb := nb;
  sr := nr;
  sc := nc;
  sd := nd;
  se := ne;
  sf := nf;
end;

-- ----------------------------------------------------------------------------
-- Rules
-- ----------------------------------------------------------------------------
ruleset fn : fn_t; s : seq_t do
  rule "event"
    ops_left > 0
  ==>
  begin
    ops_left := ops_left - 1;
    clock(true, OP_EVENT, fn, s);
  end;
end;

ruleset fn : fn_t; reset : boolean do
  rule "timer"
    ops_left > 0
  ==>
  begin
    ops_left := ops_left - 1;
    if reset then
      clock(true, OP_RESET_TIMEOUT, fn, 0);
    else
      clock(true, OP_HOLD_TIMEOUT, fn, 0);
    end;
  end;
end;

rule "idle cycle"
  sb.valid | sr.valid | sc.valid | sd.valid | se.valid | sf.valid | fifo_count > 0
==>
begin
  clock(false, OP_EVENT, 0, 0);
end;

-- a drained pipeline leaves no release work behind
rule "run complete"
  !(sb.valid | sr.valid | sc.valid | sd.valid | se.valid | sf.valid | fifo_count > 0)
==>
begin
  for f : fn_t do
    assert !work_left(ref[f]) "release work left with nothing queued";
    assert same(ram[f], ref[f]) "RAM differs from the sequential state";
  end;
  ops_left := OPS;
  for f : fn_t do
    reset_now(ram[f]);
    reset_now(ref[f]);
    for j : slot_t do
      ram[f].held[j] := false;
      ref[f].held[j] := false;
    end;
  end;
  undefine window;
  undefine ref_window;
  next_id := 0;
end;

startstate
begin
  undefine ram;
  undefine ref;
  for f : fn_t do
    reset_now(ram[f]);
    reset_now(ref[f]);
    ram[f].held_count := 0;
    ref[f].held_count := 0;
    for j : slot_t do
      ram[f].held[j] := false;
      ref[f].held[j] := false;
    end;
    pending[f] := false;
  end;
  undefine window;
  undefine ref_window;
  idle(sb);
  idle(sr);
  idle(sc);
  idle(sd);
  idle(se);
  idle(sf);
  undefine fifo;
  fifo_count := 0;
  ops_left := OPS;
  next_id := 0;
end;

invariant "pending marks queued or running release work"
  forall f : fn_t do
    work_left(ref[f]) & !(sc.valid & sc.fn = f) & !(sd.valid & sd.fn = f)
      -> pending[f]
  end;
