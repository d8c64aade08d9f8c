-- ============================================================================
-- frer_messages.m : replication over two lossy paths, recovery, release
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------
const
  SEQ_SPACE   : 8;   -- sequence numbers wrap at this value
  HISTORY     : 3;   -- history length of the recovery function
  WINDOW      : 8;   -- release window slots, at least 2 x HISTORY - 1
  FRAMES      : 10;  -- frames sent by the talker, past one wrap
  PATH_DEPTH  : 2;   -- frames in flight on one path
  SKEW        : 2;   -- HISTORY - 1, oldest frame in flight to newest sent
  DUPLICATES  : 1;   -- duplicated frames per run
  ANY_RESET   : false;  -- true lets the reset timeout fire with frames in flight

type
  seq_t   : 0..SEQ_SPACE-1;
  frame_t : 0..FRAMES-1;
  count_t : 0..FRAMES;
  depth_t : 0..PATH_DEPTH;
  slot_t  : 0..WINDOW-1;
  hist_t  : 0..HISTORY-1;
  path_t  : 0..1;

  path_s : record
    count  : depth_t;
    frames : array [0..PATH_DEPTH-1] of frame_t;
  end;

  held_s : record
    valid : boolean;
    frame : frame_t;
  end;

  -- recovery function with its release stage
  rcv_s : record
    take_any      : boolean;
    recov         : seq_t;
    hist          : array [hist_t] of boolean;  -- hist[i]: recov - i seen
    rel           : seq_t;                      -- next number to release
    held          : array [slot_t] of held_s;
    held_count    : 0..WINDOW;
    flushing      : boolean;
    flush_to      : seq_t;
    reset_pending : boolean;
  end;

var
  next_frame : count_t;
  paths      : array [path_t] of path_s;
  dups_left  : 0..DUPLICATES;
  rcv        : rcv_s;
  arrived    : array [frame_t] of boolean;
  delivered  : array [frame_t] of boolean;
  gave_up    : array [frame_t] of boolean;
  any_out    : boolean;
  last_out   : frame_t;
  recov_frame: frame_t;  -- frame behind rcv.recov

-- ----------------------------------------------------------------------------
-- Arithmetic on the sequence space
-- ----------------------------------------------------------------------------
function seq_of(f : frame_t) : seq_t;
begin
  return f % SEQ_SPACE;
end;

-- signed distance a - b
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

-- the frame behind a number, while any copy of it may still exist
function frame_of(s : seq_t) : frame_t;
var f : count_t;
begin
  f := next_frame;
  while f > 0 & seq_of(f - 1) != s do
    f := f - 1;
  end;
  assert f > 0 "no frame sent with this number";
  return f - 1;
end;

-- ----------------------------------------------------------------------------
-- Listener side
-- ----------------------------------------------------------------------------
procedure deliver(f : frame_t);
begin
  assert !delivered[f] "frame delivered twice";
  assert !any_out | f > last_out "frame delivered out of order";
  delivered[f] := true;
  any_out      := true;
  last_out     := f;
end;

procedure clear_history();
begin
  for i : hist_t do
    rcv.hist[i] := false;
  end;
end;

procedure reset_now();
begin
  rcv.take_any      := true;
  rcv.reset_pending := false;
  clear_history();
  undefine rcv.recov;
  undefine rcv.rel;
  undefine rcv.flush_to;
  undefine recov_frame;
end;

-- the target of a flush in progress
function flush_target() : seq_t;
begin
  if rcv.reset_pending then
    return add(rcv.recov, 1);
  end;
  return rcv.flush_to;
end;

-- one step of the release stage
procedure release_step();
var s : seq_t;
begin
  if rcv.held[rcv.rel % WINDOW].valid then
    deliver(rcv.held[rcv.rel % WINDOW].frame);
    undefine rcv.held[rcv.rel % WINDOW];
    rcv.held[rcv.rel % WINDOW].valid := false;
    rcv.held_count := rcv.held_count - 1;
    rcv.rel := add(rcv.rel, 1);
  elsif rcv.flushing & rcv.rel != flush_target() then
    -- give up one missing number
    gave_up[frame_of(rcv.rel)] := true;
    rcv.rel := add(rcv.rel, 1);
  end;
  if rcv.flushing & rcv.rel = flush_target() then
    rcv.flushing := false;
    undefine rcv.flush_to;
  end;
  if rcv.reset_pending & !rcv.flushing then
    assert rcv.held_count = 0 "reset completes with frames held";
    reset_now();
  end;
end;

function release_work() : boolean;
begin
  if rcv.take_any then
    return false;
  end;
  return rcv.held[rcv.rel % WINDOW].valid | rcv.flushing;
end;

procedure start_flush(target : seq_t);
begin
  if rcv.reset_pending then
    return;
  end;
  if !rcv.flushing | dist(target, rcv.flush_to) > 0 then
    rcv.flush_to := target;
  end;
  rcv.flushing := true;
end;

-- vector recovery followed by the release stage
procedure receive(f : frame_t);
var s : seq_t; top : seq_t; d : -SEQ_SPACE..SEQ_SPACE; pass : boolean; r : -SEQ_SPACE..SEQ_SPACE;
begin
  s := seq_of(f);
  arrived[f] := true;
  pass := false;

  if rcv.take_any then
    rcv.take_any := false;
    rcv.recov := s;
    recov_frame := f;
    -- numbers below the first one taken count as seen
    for i : hist_t do
      rcv.hist[i] := true;
    end;
    rcv.rel := add(s, 1);
    -- earlier numbers still on the slower path are given up
    for g : frame_t do
      if g < f then
        gave_up[g] := true;
      end;
    end;
    deliver(f);
    return;
  end;

  d := dist(s, rcv.recov);
  top := rcv.recov;
  if d >= HISTORY | d <= -HISTORY then
    -- rogue, after HISTORY or more numbers were lost on both paths
    gave_up[f] := true;
  elsif d <= 0 then
    if !rcv.hist[-d] then
      rcv.hist[-d] := true;
      pass := true;
    end;
  else
    for i := HISTORY-1 to 0 by -1 do
      if i >= d then
        rcv.hist[i] := rcv.hist[i - d];
      else
        rcv.hist[i] := false;
      end;
    end;
    rcv.hist[0] := true;
    rcv.recov := s;
    recov_frame := f;
    pass := true;
  end;

  -- a frame that passes the old state withdraws a reset still waiting
  -- for its release, because the stream has resumed with its numbering
  if pass & rcv.reset_pending then
    rcv.reset_pending := false;
    rcv.flush_to      := add(top, 1);
  end;

  if !pass then
    assert delivered[f] | rcv.held[s % WINDOW].valid | gave_up[f] "discarded a frame never passed";
    return;
  end;

  -- while a flush runs, the numbers below its target are given up already
  if rcv.flushing then
    r := dist(s, rcv.flush_to);
  else
    r := dist(s, rcv.rel);
  end;
  if r < 0 then
    if rcv.flushing & dist(s, rcv.rel) >= 0 then
      gave_up[f] := true;
    end;
    assert gave_up[f] "late discard of a number not given up";
  elsif r = 0 & !rcv.flushing then
    -- every number below the release point has left already
    deliver(f);
    rcv.rel := add(s, 1);
  else
    assert !rcv.held[s % WINDOW].valid "window slot still taken";
    rcv.held[s % WINDOW].valid := true;
    rcv.held[s % WINDOW].frame := f;
    rcv.held_count := rcv.held_count + 1;
    if dist(s, rcv.rel) >= HISTORY then
      start_flush(add(s, SEQ_SPACE - HISTORY + 1));
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Talker and paths
-- ----------------------------------------------------------------------------
function oldest_in_flight() : count_t;
var m : count_t;
begin
  m := next_frame;
  for p : path_t do
    for i : 0..PATH_DEPTH-1 do
      if i < paths[p].count & paths[p].frames[i] < m then
        m := paths[p].frames[i];
      end;
    end;
  end;
  -- held frames count as in flight for the skew too
  for j : slot_t do
    if rcv.held[j].valid & rcv.held[j].frame < m then
      m := rcv.held[j].frame;
    end;
  end;
  return m;
end;

function paths_empty() : boolean;
begin
  return paths[0].count = 0 & paths[1].count = 0;
end;

procedure push(p : path_t; f : frame_t);
begin
  paths[p].frames[paths[p].count] := f;
  paths[p].count := paths[p].count + 1;
end;

procedure pop(p : path_t);
begin
  for i : 0..PATH_DEPTH-2 do
    if i + 1 < paths[p].count then
      paths[p].frames[i] := paths[p].frames[i + 1];
    end;
  end;
  paths[p].count := paths[p].count - 1;
  undefine paths[p].frames[paths[p].count];
end;

-- ----------------------------------------------------------------------------
-- Rules
-- ----------------------------------------------------------------------------
ruleset a : boolean; b : boolean do
  rule "send"
    next_frame < FRAMES
    & next_frame - oldest_in_flight() <= SKEW
    & (rcv.take_any | next_frame - recov_frame < SEQ_SPACE / 2)
    & (!a | paths[0].count < PATH_DEPTH)
    & (!b | paths[1].count < PATH_DEPTH)
  ==>
  begin
    if a then push(0, next_frame); end;
    if b then push(1, next_frame); end;
    next_frame := next_frame + 1;
  end;
end;

ruleset p : path_t do
  rule "arrive"
    paths[p].count > 0
  ==>
  begin
    receive(paths[p].frames[0]);
    pop(p);
  end;

  rule "duplicate"
    paths[p].count > 0 & paths[p].count < PATH_DEPTH & dups_left > 0
  ==>
  begin
    push(p, paths[p].frames[paths[p].count - 1]);
    dups_left := dups_left - 1;
  end;
end;

rule "release"
  release_work()
==>
begin
  release_step();
end;

rule "hold timeout"
  !rcv.take_any & rcv.held_count > 0 & !rcv.flushing & !rcv.reset_pending
==>
begin
  start_flush(add(rcv.recov, 1));
end;

rule "reset timeout"
  !rcv.take_any & !rcv.reset_pending & (ANY_RESET | paths_empty())
==>
begin
  if rcv.held_count = 0 & !rcv.flushing then
    reset_now();
  else
    rcv.reset_pending := true;
    rcv.flushing      := true;
  end;
end;

-- ----------------------------------------------------------------------------
-- End of a run
-- ----------------------------------------------------------------------------
startstate
begin
  next_frame := 0;
  for p : path_t do
    paths[p].count := 0;
    undefine paths[p].frames;
  end;
  dups_left := DUPLICATES;
  undefine rcv;
  rcv.take_any      := true;
  clear_history();
  for j : slot_t do
    rcv.held[j].valid := false;
  end;
  rcv.held_count    := 0;
  rcv.flushing      := false;
  rcv.reset_pending := false;
  for f : frame_t do
    arrived[f]   := false;
    delivered[f] := false;
    gave_up[f]   := false;
  end;
  any_out := false;
  undefine last_out;
  undefine recov_frame;
end;

rule "run complete"
  next_frame = FRAMES & paths_empty() & !release_work() & rcv.held_count = 0
==>
begin
  for f : frame_t do
    assert !arrived[f] | delivered[f] | gave_up[f] "arrived frame neither delivered nor given up";
  end;
  assert rcv.held_count = 0 "frames left held at the end";
  -- start over so that the end is not taken for a deadlock
  next_frame := 0;
  dups_left  := DUPLICATES;
  for f : frame_t do
    arrived[f]   := false;
    delivered[f] := false;
    gave_up[f]   := false;
  end;
  any_out := false;
  undefine last_out;
  rcv.take_any      := true;
  rcv.reset_pending := false;
  clear_history();
  undefine rcv.recov;
  undefine rcv.rel;
  undefine recov_frame;
end;

function held_frames() : 0..WINDOW;
var n : 0..WINDOW;
begin
  n := 0;
  for j : slot_t do
    if rcv.held[j].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

invariant "held count matches the window"
  rcv.held_count = held_frames();
