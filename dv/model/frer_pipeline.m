-- ============================================================================
-- frer_pipeline.m : side-by-side recovery pipeline, cycle by cycle
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------
const
  SEQ_SPACE  : 8;   -- sequence numbers wrap at this value
  HISTORY    : 3;   -- history length, IN_ORDER set
  WINDOW     : 8;   -- window slots, at least 2 x HISTORY - 1
  FRAMES     : 4;   -- numbers sent on both paths per run
  FIRST      : 6;   -- first number of a run, so that the numbers wrap
  SKEW       : 2;   -- HISTORY - 1, numbers between the two paths
  PARK_DEPTH : 5;   -- park queue entries
  RESETS     : 1;   -- reset timeouts per run
  HOLDS      : 0;   -- hold timeouts per run before the paths run dry
  REDS       : 1;   -- copies turned red per run
  OTHERS     : 1;   -- events of other streams per run
  LOSSES     : 3;   -- copies lost per run

type
  seq_t   : 0..SEQ_SPACE-1;
  slot_t  : 0..WINDOW-1;
  hist_t  : 0..HISTORY-1;
  path_t  : scalarset(2);
  count_t : 0..FRAMES;
  stage_t : 1..6;
  park_t  : 0..PARK_DEPTH-1;

  op_e      : enum { OP_EVENT, OP_RELEASE, OP_HOLD_TIMER, OP_RESET_TIMER };
  verdict_e : enum { V_NONE, V_PASS, V_HOLD, V_DISCARD };

  -- state RAM word of the recovery function, counters and stamps left out
  state_s : record
    take_any      : boolean;
    recov         : seq_t;
    hist          : array [hist_t] of boolean;  -- hist[i]: recov - i seen
    rel           : seq_t;
    held          : array [slot_t] of boolean;
    held_count    : 0..WINDOW;
    flushing      : boolean;
    flush_to      : seq_t;
    reset_pending : boolean;
  end;

  result_s : record
    verdict : verdict_e;
    release : boolean;  -- a held frame leaves
    number  : seq_t;    -- its number
  end;

  -- one operation in stages 1 to 6
  stage_s : record
    valid   : boolean;
    op      : op_e;
    seq     : seq_t;      -- number of an event
    red     : boolean;    -- meter color of an event, seen in stage 6
    view    : slot_t;     -- release view, read in stage 0
    frame   : seq_t;      -- window read of a release in stage 3
    ram     : state_s;    -- state word read in stage 3
    st      : state_s;    -- state after the operation
    res     : result_s;
    abort   : boolean;    -- a release whose slot moved
  end;

  -- committed states of stages 7 and 8, for the bypass
  copy_s : record
    valid : boolean;
    st    : state_s;
  end;

  park_s : record
    slot  : slot_t;
    frame : seq_t;
  end;

  -- window write given in one cycle, latched at the end of the next
  given_s : record
    valid : boolean;
    slot  : slot_t;
    frame : seq_t;
  end;

var
  s           : array [stage_t] of stage_s;
  w7, w8      : copy_s;
  ram         : state_s;
  view        : slot_t;
  window      : array [slot_t] of seq_t;
  park        : array [park_t] of park_s;
  parked      : 0..PARK_DEPTH;
  given       : given_s;
  queued      : boolean;   -- release queue of one function
  pending     : boolean;

  -- checks and stimulus
  ref         : state_s;   -- state after every committed operation, in order
  owed        : 0..WINDOW; -- frames held and not yet released
  occupied    : array [slot_t] of boolean;
  any_out     : boolean;
  last_out    : count_t;
  sent        : array [path_t] of count_t;
  resets_left : 0..RESETS;
  holds_left  : 0..HOLDS;
  reds_left   : 0..REDS;
  others_left : 0..OTHERS;
  losses_left : 0..LOSSES;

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

function add(a : seq_t; n : 0..2*SEQ_SPACE) : seq_t;
begin
  return (a + n) % SEQ_SPACE;
end;

function index_of(n : seq_t) : count_t;
begin
  return (n - FIRST + SEQ_SPACE) % SEQ_SPACE;
end;

-- ----------------------------------------------------------------------------
-- Recovery state
-- ----------------------------------------------------------------------------
procedure take_any_state(var st : state_s);
begin
  st.take_any      := true;
  st.reset_pending := false;
  st.flushing      := false;
  undefine st.recov;
  undefine st.hist;
  undefine st.rel;
  undefine st.flush_to;
end;

-- a run starts with FIRST as the next number to leave
procedure reset_state(var st : state_s);
begin
  st.take_any      := false;
  st.reset_pending := false;
  st.flushing      := false;
  st.recov         := add(FIRST, SEQ_SPACE - 1);
  st.rel           := FIRST;
  for i : hist_t do st.hist[i] := true; end;
  undefine st.flush_to;
  st.held_count := 0;
  for i : slot_t do st.held[i] := false; end;
end;

function work_left(st : state_s) : boolean;
begin
  if st.take_any then
    return false;
  end;
  return st.held[st.rel % WINDOW] | st.flushing;
end;

function hold_armed(st : state_s) : boolean;
begin
  return !st.take_any & st.held_count > 0 & !st.flushing & !st.reset_pending;
end;

function reset_armed(st : state_s) : boolean;
begin
  return !st.take_any & !st.reset_pending;
end;

-- first held number at or after the release point, WINDOW when none
function first_held(st : state_s) : 0..WINDOW;
var k : 0..WINDOW;
begin
  k := WINDOW;
  for i := WINDOW-1 to 0 by -1 do
    if st.held[add(st.rel, i) % WINDOW] then
      k := i;
    end;
  end;
  return k;
end;

-- release view word written at each commit
function next_slot(st : state_s) : slot_t;
var k : 0..WINDOW;
begin
  k := first_held(st);
  return add(st.rel, k) % WINDOW;
end;

-- comparison that reads no field left undefined
function same(a : state_s; b : state_s) : boolean;
begin
  if a.take_any != b.take_any | a.held_count != b.held_count
     | a.flushing != b.flushing | a.reset_pending != b.reset_pending then
    return false;
  end;
  for i : slot_t do
    if a.held[i] != b.held[i] then return false; end;
  end;
  if !a.take_any then
    if a.recov != b.recov | a.rel != b.rel then return false; end;
    for i : hist_t do
      if a.hist[i] != b.hist[i] then return false; end;
    end;
  end;
  if a.flushing & !a.reset_pending then
    if a.flush_to != b.flush_to then return false; end;
  end;
  return true;
end;

-- ----------------------------------------------------------------------------
-- One recovery operation, as stage 5 computes it
-- ----------------------------------------------------------------------------
procedure step(op : op_e; n : seq_t; var st : state_s; var res : result_s);
var d     : -SEQ_SPACE..SEQ_SPACE;
    base  : -SEQ_SPACE..SEQ_SPACE;
    top   : seq_t;
    slot  : slot_t;
    was_flushing : boolean;
    k     : 0..WINDOW;
    target: seq_t;
    limit : 0..SEQ_SPACE;
    over  : seq_t;
begin
  res.verdict := V_NONE;
  res.release := false;
  undefine res.number;

  switch op
  case OP_EVENT:
    -- vector recovery
    if st.take_any then
      assert st.held_count = 0 "TakeAny with frames held";
      st.take_any := false;
      st.recov := n;
      for i : hist_t do st.hist[i] := true; end;
      st.rel := add(n, 1);
      res.verdict := V_PASS;
      return;
    end;
    d := dist(n, st.recov);
    if d >= HISTORY | d <= -HISTORY then
      res.verdict := V_DISCARD;
      return;
    end;
    top := st.recov;
    if d <= 0 then
      if st.hist[-d] then
        res.verdict := V_DISCARD;
        return;
      end;
      st.hist[-d] := true;
    else
      for i := HISTORY-1 to 0 by -1 do
        if i >= d then
          st.hist[i] := st.hist[i - d];
        else
          st.hist[i] := false;
        end;
      end;
      st.hist[0] := true;
      st.recov := n;
    end;

    -- a passing frame withdraws a waiting reset
    was_flushing := st.flushing;
    if st.reset_pending then
      st.reset_pending := false;
      st.flush_to := add(top, 1);
    end;

    -- in-order release
    slot := n % WINDOW;
    if was_flushing then
      base := dist(n, st.flush_to);
    else
      base := dist(n, st.rel);
    end;
    if base = 0 & !was_flushing then
      st.rel := add(n, 1);
      res.verdict := V_PASS;
    elsif base < 0 | st.held[slot] then
      res.verdict := V_DISCARD;
    else
      st.held[slot] := true;
      st.held_count := st.held_count + 1;
      res.verdict := V_HOLD;
      -- After a withdrawn reset the target is compared with the withdrawn
      -- one (top + 1), where the design compares with the old state word.
      if (n - st.rel + SEQ_SPACE) % SEQ_SPACE >= HISTORY then
        over := add(n, SEQ_SPACE - HISTORY + 1);
        if !was_flushing then
          st.flush_to := over;
        elsif dist(over, st.flush_to) >= 0 then
          st.flush_to := over;
        end;
        st.flushing := true;
      end;
    end;

  case OP_RELEASE:
    if st.take_any then
      return;
    end;
    k := first_held(st);
    if st.flushing then
      if st.reset_pending then
        target := add(st.recov, 1);
      else
        target := st.flush_to;
      end;
      limit := (target - st.rel + SEQ_SPACE) % SEQ_SPACE;
    else
      limit := 0;
    end;
    if k = 0 | k < limit then
      res.release := true;
      res.number := add(st.rel, k);
      st.held[res.number % WINDOW] := false;
      st.held_count := st.held_count - 1;
      st.rel := add(st.rel, k + 1);
    elsif st.flushing then
      st.rel := target;
    end;
    if st.flushing then
      if st.rel = target then
        if st.reset_pending then
          assert st.held_count = 0 "reset completes with frames held";
          take_any_state(st);
        else
          st.flushing := false;
          undefine st.flush_to;
        end;
      end;
    end;

  case OP_HOLD_TIMER:
    if hold_armed(st) then
      st.flushing := true;
      st.flush_to := add(st.recov, 1);
    end;

  case OP_RESET_TIMER:
    if reset_armed(st) then
      if st.held_count = 0 & !st.flushing then
        take_any_state(st);
      else
        st.reset_pending := true;
        st.flushing := true;
        undefine st.flush_to;
      end;
    end;
  endswitch;
end;

-- ----------------------------------------------------------------------------
-- Pipeline
-- ----------------------------------------------------------------------------
-- an event of another stream leaves its stages idle here
function recovery(x : stage_s) : boolean;
begin
  return x.valid;
end;

procedure idle(var x : stage_s);
begin
  undefine x;
  x.valid := false;
end;

-- strictly rising numbers also rule out a second delivery
procedure deliver(n : seq_t);
begin
  if any_out then
    assert index_of(n) > last_out "a number leaves twice or out of order";
  end;
  any_out := true;
  last_out := index_of(n);
end;

procedure clock(e : stage_s);
var
  nx       : array [stage_t] of stage_s;
  commit   : boolean;
  park_now : boolean;
  park_slot: slot_t;
  push     : boolean;
  cur      : state_s;
  read     : boolean;
  frame    : seq_t;
  head     : boolean;
  wait     : boolean;
  new_ram  : state_s;
  new_view : slot_t;
  slot     : slot_t;
begin
  -- stage 6: commit under the pass bit, output, release queue
  commit := false;
  if recovery(s[6]) then
    commit := !s[6].abort;
    if s[6].op = OP_EVENT then
      commit := commit & !s[6].red;
    end;
  end;
  park_now := commit & s[6].res.verdict = V_HOLD;
  push := false;
  if commit then
    ref := s[6].st;
    new_ram := s[6].st;
    if s[6].st.take_any then
      undefine new_view;
    else
      new_view := next_slot(s[6].st);
    end;
    if s[6].res.verdict = V_PASS | s[6].res.verdict = V_HOLD then
      owed := owed + 1;
    end;
    if s[6].res.verdict = V_PASS then
      deliver(s[6].seq);
      owed := owed - 1;
    end;
    if s[6].res.release then
      assert !isundefined(s[6].frame) "a release reads an empty slot";
      assert s[6].frame = s[6].res.number "a release reads another frame";
      deliver(s[6].frame);
      owed := owed - 1;
      occupied[s[6].res.number % WINDOW] := false;
    end;
    if work_left(s[6].st) then
      push := s[6].op = OP_RELEASE | !pending;
      pending := true;
    elsif s[6].op = OP_RELEASE then
      pending := false;
    end;
  end;
  if recovery(s[6]) & s[6].op = OP_RELEASE then
    if s[6].abort then
      push := true;
    end;
  end;
  if park_now then
    park_slot := s[6].seq % WINDOW;
    assert !occupied[park_slot] "a frame parks in a taken slot";
    occupied[park_slot] := true;
  end;

  -- stage 5: bypass of stages 6, 7 and 8, then the operation
  nx[6] := s[5];
  if recovery(s[5]) then
    if recovery(s[6]) & commit then
      cur := s[6].st;
    elsif w7.valid then
      cur := w7.st;
    elsif w8.valid then
      cur := w8.st;
    else
      cur := s[5].ram;
    end;
    assert same(cur, ref) "bypassed state differs from the committed state";
    -- A release takes its slot from the view and checks it against the map.
    -- When the slot is not the first held one it changes nothing and goes
    -- back into the queue. A view left undefined may hold any slot, so the
    -- check is taken to fail.
    nx[6].abort := false;
    if s[5].op = OP_RELEASE & !cur.take_any & cur.held_count > 0 then
      if isundefined(s[5].view) then
        nx[6].abort := true;
      else
        nx[6].abort := next_slot(cur) != s[5].view;
      end;
    end;
    if s[5].op = OP_EVENT then
      step(s[5].op, s[5].seq, cur, nx[6].res);
    else
      step(s[5].op, 0, cur, nx[6].res);
    end;
    nx[6].st := cur;
    undefine nx[6].ram;
    if nx[6].res.release & !nx[6].abort then
      assert nx[6].res.number % WINDOW = s[5].view "a release takes another slot than its view";
    end;
  end;

  -- stage 3: state read, and the window read given in stage 2 is latched.
  -- The window holds the writes given two or more cycles ago and none was
  -- given in the cycle before, so the waiting parks and the park of this
  -- cycle are the writes it misses.
  nx[4] := s[3];
  if recovery(s[3]) then
    nx[4].ram := ram;
  end;
  if s[3].valid & s[3].op = OP_RELEASE then
    assert !given.valid "a window write lands on the edge of a read";
    if !isundefined(s[3].view) then
      if isundefined(window[s[3].view]) then
        undefine frame;
      else
        frame := window[s[3].view];
      end;
      for i : park_t do
        if i < parked then
          if park[i].slot = s[3].view then
            frame := park[i].frame;
          end;
        end;
      end;
      if park_now then
        if park_slot = s[3].view then
          frame := s[6].seq;
        end;
      end;
      if !isundefined(frame) then
        nx[4].frame := frame;
      end;
    end;
  end;

  -- the write given in the last cycle lands
  if given.valid then
    window[given.slot] := given.frame;
  end;
  undefine given;
  given.valid := false;

  -- window port: a read given from stage 2 first, then the oldest waiting
  -- park, then the park of this cycle
  read := s[2].valid & s[2].op = OP_RELEASE;
  head := !read & parked > 0;
  wait := park_now & (read | parked > 0);
  if head then
    given.valid := true;
    given.slot := park[0].slot;
    given.frame := park[0].frame;
    for i : park_t do
      if i + 1 < parked then
        park[i] := park[i + 1];
      end;
    end;
    parked := parked - 1;
    undefine park[parked];
  end;
  if wait then
    park[parked].slot := park_slot;
    park[parked].frame := s[6].seq;
    parked := parked + 1;
    assert parked < PARK_DEPTH "more than four parks wait";
  end;
  if park_now & !wait then
    given.valid := true;
    given.slot := park_slot;
    given.frame := s[6].seq;
  end;
  if commit then
    if s[6].res.release then
      slot := s[6].res.number % WINDOW;
      if !occupied[slot] then
        undefine window[slot];
      end;
    end;
  end;

  -- stages 1 to 4 move on, stage 0 reads the release view
  nx[5] := s[4];
  nx[3] := s[2];
  nx[2] := s[1];
  nx[1] := e;
  if e.valid & e.op = OP_RELEASE then
    if !isundefined(view) then
      nx[1].view := view;
    end;
  end;

  -- copies for the bypass
  w8 := w7;
  w7.valid := commit;
  if commit then
    w7.st := s[6].st;
  else
    undefine w7.st;
  end;

  -- writes land at the end of the cycle
  if commit then
    ram := new_ram;
    if isundefined(new_view) then
      undefine view;
    else
      view := new_view;
    end;
  end;
  if push then
    assert !queued "release queue overflow";
    queued := true;
  end;

  for k : stage_t do
    s[k] := nx[k];
    if !s[k].valid then
      idle(s[k]);
    end;
  end;

  -- a copy that no operation will reach is dropped, so that states merge
  if !recovery(s[5]) then
    undefine w8;
    w8.valid := false;
    if !recovery(s[4]) then
      undefine w7;
      w7.valid := false;
    end;
  end;
end;

function entry(op : op_e) : stage_s;
var x : stage_s;
begin
  undefine x;
  x.valid := true;
  x.op := op;
  return x;
end;

function busy() : boolean;
begin
  for k : stage_t do
    if s[k].valid then return true; end;
  end;
  return queued | parked > 0 | given.valid;
end;

function may_send(p : path_t; lost : 0..LOSSES) : boolean;
begin
  if sent[p] + lost >= FRAMES then
    return false;
  end;
  for q : path_t do
    if q != p & sent[p] + lost - sent[q] >= SKEW then
      return false;
    end;
  end;
  return true;
end;

function paths_dry() : boolean;
begin
  return forall p : path_t do sent[p] = FRAMES end;
end;

function paths_even() : boolean;
begin
  return forall p : path_t do forall q : path_t do sent[p] = sent[q] end end;
end;

procedure start_run();
begin
  for k : stage_t do idle(s[k]); end;
  undefine w7;
  undefine w8;
  w7.valid := false;
  w8.valid := false;
  undefine ram;
  reset_state(ram);
  undefine ref;
  reset_state(ref);
  undefine view;
  undefine window;
  undefine park;
  parked := 0;
  undefine given;
  given.valid := false;
  queued := false;
  pending := false;
  for p : path_t do sent[p] := 0; end;
  resets_left := RESETS;
  holds_left := HOLDS;
  reds_left := REDS;
  others_left := OTHERS;
  losses_left := LOSSES;
  owed := 0;
  for i : slot_t do occupied[i] := false; end;
  any_out := false;
  undefine last_out;
end;

-- ----------------------------------------------------------------------------
-- Rules
-- ----------------------------------------------------------------------------
-- A path loses the next few copies and delivers the one after them, so
-- that a loss never stands alone between two cycles.
ruleset p : path_t; lost : 0..LOSSES; red : boolean do
  rule "copy arrives"
    may_send(p, lost) & lost <= losses_left & (!red | reds_left > 0)
  ==>
  var x : stage_s;
  begin
    losses_left := losses_left - lost;
    sent[p] := sent[p] + lost;
    if red then
      reds_left := reds_left - 1;
    end;
    x := entry(OP_EVENT);
    x.seq := add(FIRST, sent[p]);
    x.red := red;
    sent[p] := sent[p] + 1;
    clock(x);
  end;
end;

ruleset p : path_t do
  rule "last copies lost"
    sent[p] < FRAMES & FRAMES - sent[p] <= losses_left
    & forall q : path_t do q = p | sent[q] = FRAMES end
  ==>
  begin
    losses_left := losses_left - (FRAMES - sent[p]);
    sent[p] := FRAMES;
  end;
end;

-- an event of another stream, or a START, keeps a queued release out
rule "other event"
  queued & others_left > 0
==>
var x : stage_s;
begin
  others_left := others_left - 1;
  idle(x);
  clock(x);
end;

-- Releases enter at most every second cycle, and never right behind an
-- operation of their function. Every operation here is of the one function.
rule "no event"
  busy()
==>
var x : stage_s;
begin
  if queued & !s[1].valid then
    x := entry(OP_RELEASE);
    queued := false;
  else
    idle(x);
  end;
  clock(x);
end;

-- once the paths have run dry, the hold timeout is what releases held frames
rule "hold timeout"
  hold_armed(ram) & paths_even() & (holds_left > 0 | paths_dry())
==>
begin
  if holds_left > 0 then
    holds_left := holds_left - 1;
  end;
  clock(entry(OP_HOLD_TIMER));
end;

-- only once every copy of the numbers taken so far has arrived or been lost
rule "reset timeout"
  resets_left > 0 & reset_armed(ram) & paths_even()
==>
begin
  resets_left := resets_left - 1;
  clock(entry(OP_RESET_TIMER));
end;

rule "run complete"
  paths_dry() & !busy() & ram.held_count = 0 & !ram.flushing
==>
begin
  start_run();
end;

startstate
begin
  undefine s;
  start_run();
end;

-- ----------------------------------------------------------------------------
-- Invariants
-- ----------------------------------------------------------------------------
invariant "every held frame is owed a release"
  owed = ram.held_count;

invariant "release work is queued or running"
  work_left(ref) -> pending;

invariant "pending marks the queued or running release"
  pending = (queued | exists k : stage_t do s[k].valid & s[k].op = OP_RELEASE end);

cover "a park waits behind a release read"
  parked > 0;

cover "a frame held while a flush runs"
  s[6].valid & s[6].op = OP_EVENT & s[6].res.verdict = V_HOLD & s[6].st.flushing;

cover "a reset waits for held frames"
  ref.reset_pending;

cover "a hold timeout flush"
  s[6].valid & s[6].op = OP_HOLD_TIMER & s[6].st.flushing;

cover "a red copy ahead in the bypass"
  s[6].valid & s[6].op = OP_EVENT & s[6].red & s[5].valid & s[5].op = OP_EVENT;
