// ============================================================================
// tb_gcl_moves.sv : gate list edges under time moves below a step
// ============================================================================
`timescale 1ns / 1ps
module tb_gcl_moves;
  import rbt_pkg::*;

  localparam int unsigned LEN = 128;
  localparam int unsigned PAYLOAD_W = 8;
  localparam logic [PAYLOAD_W-1:0] IDLE_PAYLOAD = 8'hA5;
  localparam int WATCHDOG = 3_000_000;
  localparam int MIN_INTERVAL_NS = 16;
  localparam int MOVE_LISTS = 90;
  localparam int MOVES_PER_LIST = 30;
  localparam int PACE_LISTS = 6;
  localparam longint PACE_LIST_NS = 40_000;
  localparam int SHORT_LISTS = 24;
  localparam longint SHORT_LEAD_NS = 2016;
  localparam longint SHORT_SPREAD_NS = 950;
  localparam longint SHORT_MOVE_STOP_NS = 800;
  localparam longint SHORT_TAIL_NS = 2000;
  localparam longint MAX_TIME = 64'h7FFF_FFFF_FFFF_FFFF;

  // Interface Specification, Time and Gate Control Lists: TIME_STEP_THRESH
  // at reset, and the two kinds of time under which the edge rule holds
  localparam longint STEP_THRESH = 16;
  localparam longint MOVE_MIN_NS = 4;
  localparam longint MOVE_COUNTED_NS = 3;
  localparam longint LOOSE_WINDOW_NS = 16;
  localparam longint TIGHT_WINDOW_NS = 15;
  localparam int WINDOW = 7;
  localparam int MOVE_SPACING = 256;

  `include "gcl_engine_bench.svh"

  int errors;

  // --------------------------------------------------------------------------
  // Time unit
  // --------------------------------------------------------------------------
  typedef enum {
    PACE_CLOCK,
    PACE_SIXTEEN,
    PACE_TICK
  } pace_e;

  // advances of 16 ns in every seven cycles
  localparam longint SIXTEEN[WINDOW] = '{2, 3, 2, 2, 3, 2, 2};

  pace_e           pace;
  int              pace_pos;
  int              pause;
  longint unsigned time_fs;
  longint unsigned clock_fs;
  longint unsigned tick_origin_fs;
  longint unsigned tick_fs;
  bit              move_armed;
  longint          move_target;
  longint          move_most;
  bit              move_exact;
  longint          move_from;
  int              moves_done;
  int              last_move_cycle;
  int              last_big_cycle;
  longint          sent            [WINDOW];
  int              cycles;

  // A move lands on its target from the first sample that lies move_most ns
  // or less before it (exactly move_most with move_exact) and follows six
  // advances of 2 ns, so that the move counts as 3 ns in a window of 15 ns.
  // The clock phase starts again at the target, which puts the next 3 ns
  // advance 13 cycles after the move.
  function automatic bit move_fits(longint now_ns);
    longint distance;
    distance = move_target - now_ns;
    return pace == PACE_CLOCK && pause == 0 && distance >= MOVE_MIN_NS && distance <= move_most
        && (!move_exact || distance == move_most) && cycles - last_big_cycle >= MOVE_SPACING
        && now_ns - sent[WINDOW-1] + MOVE_COUNTED_NS <= TIGHT_WINDOW_NS;
  endfunction

  always @(posedge clk) begin
    longint now_ns;
    longint next_ns;
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog expired");
    now_ns = longint'(time_ns);
    for (int k = WINDOW - 1; k > 0; k--) sent[k] = sent[k-1];
    sent[0] = now_ns;

    if (move_armed && move_fits(now_ns)) begin
      time_fs         = longint'(move_target) * 1_000_000;
      move_from       = now_ns;
      move_armed      = 1'b0;
      last_move_cycle = cycles;
      moves_done++;
    end else if (pause > 0) begin
      pause--;
    end else begin
      case (pace)
        PACE_CLOCK: time_fs = time_fs + CYCLE_FS;
        PACE_SIXTEEN: begin
          time_fs  = time_fs + SIXTEEN[pace_pos] * 1_000_000;
          pace_pos = (pace_pos + 1) % WINDOW;
        end
        default: begin
          clock_fs = clock_fs + CYCLE_FS;
          time_fs  = tick_origin_fs + (clock_fs - tick_origin_fs) / tick_fs * tick_fs;
        end
      endcase
    end

    next_ns = longint'(time_fs / 1_000_000);
    if (next_ns - now_ns >= MOVE_MIN_NS) last_big_cycle = cycles;
    if (move_armed && move_target - next_ns < MOVE_MIN_NS) move_armed = 1'b0;
    time_ns <= TIME_W'(next_ns);
  end

  // --------------------------------------------------------------------------
  // Time rule
  // --------------------------------------------------------------------------
  // Kind 1 advances by at most 16 ns over any seven cycles. Kind 2 advances
  // by at most 15 ns over any seven cycles with each move counted as 3 ns,
  // and its moves lie at least 256 cycles apart. A broken rule is an error
  // of the stimulus and fails the test.
  int     rule_kind;
  int     rule_errors;
  longint rule_prev;
  longint rule_raw       [WINDOW];
  longint rule_counted   [WINDOW];
  int     rule_last_move;

  always @(posedge clk) begin
    longint advance;
    longint raw_sum;
    longint counted_sum;
    advance   = longint'(time_ns) - rule_prev;
    rule_prev = longint'(time_ns);
    for (int k = WINDOW - 1; k > 0; k--) begin
      rule_raw[k]     = rule_raw[k-1];
      rule_counted[k] = rule_counted[k-1];
    end
    rule_raw[0]     = advance;
    rule_counted[0] = (advance >= MOVE_MIN_NS) ? MOVE_COUNTED_NS : advance;
    raw_sum         = 0;
    counted_sum     = 0;
    for (int k = 0; k < WINDOW; k++) begin
      raw_sum += rule_raw[k];
      counted_sum += rule_counted[k];
    end
    if (rule_kind != 0 && (advance < 0 || advance > STEP_THRESH
        || (rule_kind == 1 && raw_sum > LOOSE_WINDOW_NS)
        || (rule_kind == 2 && counted_sum > TIGHT_WINDOW_NS)
        || (rule_kind == 2 && advance >= MOVE_MIN_NS && cycles - rule_last_move < MOVE_SPACING)))
    begin
      rule_errors++;
      errors++;
      $error("cycle %0d: time of kind %0d broken, advance %0d, seven cycles %0d (%0d counted)",
             cycles, rule_kind, advance, raw_sum, counted_sum);
    end
    if (advance >= MOVE_MIN_NS) rule_last_move = cycles;
  end

  // --------------------------------------------------------------------------
  // List model
  // --------------------------------------------------------------------------
  `include "gcl_list_model.svh"

  // next start of entry i after t
  function automatic longint next_start(list_t l, int i, longint t);
    longint start;
    start = t - modulo(t - l.base, l.cycle) + entry_offset(l, i);
    while (start <= t) start += l.cycle;
    return start;
  endfunction

  function automatic bit starts_entry(list_t l, longint t);
    longint pos;
    longint acc;
    pos = modulo(t - l.base, l.cycle);
    acc = 0;
    for (int i = 0; i < l.len && acc < l.cycle; i++) begin
      if (pos == acc) return 1'b1;
      acc += l.intv[i];
    end
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Checker
  // --------------------------------------------------------------------------
  // The reference entry of each sample is taken when the sample is made, and
  // the pending list becomes the oper list at the first sample at or after
  // the change time. The entry shown (payload and index) must be that of one
  // of the two samples before, and the swap must come in the first or second
  // cycle at or after the change time. No step and no restart may happen.
  bit                     exact_check;
  int                     exact_warm;
  int                     exact_checked;
  int                     exact_errors;
  int                     swap_window;
  int                     swaps_expected;
  int                     swaps_on_time;
  longint                 exact_time     [3];
  logic   [PAYLOAD_W-1:0] exact_pay      [3];
  logic   [    IDX_W-1:0] exact_idx      [3];

  function automatic bit shows(int k);
    return payload === exact_pay[k] && entry_idx === exact_idx[k];
  endfunction

  function automatic void fail(input string what);
    errors++;
    exact_errors++;
    if (exact_errors <= 20)
      $error(
          "cycle %0d t=%0d: %s; last move %0d to %0d at cycle %0d",
          cycles,
          exact_time[1],
          what,
          move_from,
          move_target,
          last_move_cycle
      );
  endfunction

  always @(posedge clk) begin
    longint t;
    int     i;
    string  seen;
    if (rst_n && exact_check) begin
      if (swap && swap_window == 0) fail("swap before its change time");
      else if (swap) swaps_on_time++;
      else if (swap_window == 1)
        fail($sformatf("no swap two cycles after change time %0d", change_m));
      if (swap || swap_window == 1) swap_window = 0;
      else if (swap_window == 2) swap_window = 1;
      if (time_step || restarting)
        fail($sformatf("step %0d and restarting %0d without a step", time_step, restarting));
    end

    // reference of this sample
    t = longint'(time_ns);
    if (pending_m && t >= change_m) begin
      oper_m       = admin_m;
      oper_m.valid = 1'b1;
      pending_m    = 1'b0;
      if (exact_check) begin
        swap_window = 2;
        swaps_expected++;
      end
    end
    for (int k = 2; k > 0; k--) begin
      exact_time[k] = exact_time[k-1];
      exact_pay[k]  = exact_pay[k-1];
      exact_idx[k]  = exact_idx[k-1];
    end
    i             = oper_m.valid ? list_entry(oper_m, t) : 0;
    exact_time[0] = t;
    exact_pay[0]  = oper_m.valid ? oper_m.pay[i] : IDLE_PAYLOAD;
    exact_idx[0]  = IDX_W'(i);

    if (!rst_n || !exact_check) begin
      exact_warm = 0;
    end else if (exact_warm < 2) begin
      exact_warm++;
    end else begin
      if (!shows(1) && !shows(2)) begin
        seen = $sformatf("entry %0d (%h)", entry_idx, payload);
        fail($sformatf(
             "%s, expected %0d (%h) or %0d (%h) of t=%0d",
             seen,
             exact_idx[1],
             exact_pay[1],
             exact_idx[2],
             exact_pay[2],
             exact_time[2]
             ));
      end
      exact_checked++;
    end
  end

  // --------------------------------------------------------------------------
  // Lists and changes without steps
  // --------------------------------------------------------------------------
  typedef enum {
    SHAPE_CUT,
    SHAPE_EXACT,
    SHAPE_HELD
  } shape_e;

  typedef enum {
    CHANGE_AFTER_START,
    CHANGE_AT_START,
    CHANGE_ANYWHERE
  } change_e;

  int cut_ns;

  // Half the entries are 16 ns. A cut list ends 1 to 5 ns into its last
  // entry, and a held list holds its last entry 1 to 40 ns past the sum.
  task automatic make_list(input shape_e shape);
    longint sum;
    int     n;
    while (copying || pending || pending_m) @(posedge clk);
    n = $urandom_range(20, 40);
    sum = 0;
    admin_m.valid = 1'b1;
    admin_m.len = n;
    for (int i = 0; i < n; i++) begin
      admin_m.intv[i] = ($urandom_range(0, 1) == 0) ? MIN_INTERVAL_NS : $urandom_range(17, 60);
      admin_m.pay[i]  = PAYLOAD_W'($urandom_range(0, 255));
      while ((i > 0 && admin_m.pay[i] == admin_m.pay[i-1])
             || (i == n - 1 && admin_m.pay[i] == admin_m.pay[0]))
      admin_m.pay[i] = PAYLOAD_W'($urandom_range(0, 255));
      sum += admin_m.intv[i];
      write_entry(i, admin_m.pay[i], admin_m.intv[i]);
    end
    cut_ns = 0;
    case (shape)
      SHAPE_CUT: begin
        cut_ns        = $urandom_range(1, 5);
        admin_m.cycle = sum - admin_m.intv[n-1] + cut_ns;
      end
      SHAPE_HELD: admin_m.cycle = sum + $urandom_range(1, 40);
      default:    admin_m.cycle = sum;
    endcase
    @(negedge clk);
    admin_cycle = admin_m.cycle;
    admin_len   = NUM_W'(n);
  endtask

  // Change time of the given kind at or after t, placed against the oper list
  function automatic longint place_change(change_e kind, longint t);
    case (kind)
      CHANGE_AFTER_START: return next_start(oper_m, 0, t) + $urandom_range(1, 2);
      CHANGE_AT_START:    return next_start(oper_m, 0, t);
      default:            return t;
    endcase
  endfunction

  // Interface Specification, List Change: a base at least 256 ns after T is
  // the change time.
  function automatic longint pick_change(change_e kind);
    longint t;
    t = longint'(time_ns) + 1200;
    if (kind == CHANGE_ANYWHERE) t += $urandom_range(0, 1500);
    return place_change(kind, t);
  endfunction

  task automatic commit_at(input longint base);
    int waited;
    @(negedge clk);
    admin_m.base = base;
    admin_base   = TIME_W'(base);
    change_m     = base;
    pending_m    = 1'b1;
    commit       = 1'b1;
    @(negedge clk);
    commit = 1'b0;
    waited = 0;
    while (!pending) begin
      @(posedge clk);
      if (++waited > 1000) $fatal(1, "change never pending");
    end
    if (longint'(change_time) != base) begin
      errors++;
      exact_errors++;
      $error("change time %0d, expected %0d", change_time, base);
    end
  endtask

  task automatic wait_change_done();
    while (pending || pending_m) @(posedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Moves
  // --------------------------------------------------------------------------
  typedef enum {
    AIM_EDGE,
    AIM_CYCLE_END,
    AIM_CHANGE,
    AIM_ANY
  } aim_e;

  int aim_done        [ 4];
  int aim_missed      [ 4];
  int move_sizes      [17];
  int moves_two_edges;
  int most_edges;

  // Edges the move passed, taken from the lists as they stood before it
  function automatic int edges_passed(list_t old_list, list_t new_list, longint cut, longint from,
                                      longint to);
    int count;
    count = 0;
    for (longint t = from + 1; t <= to; t++) begin
      if (t == cut) count++;
      else if (t < cut ? starts_entry(old_list, t) : starts_entry(new_list, t)) count++;
    end
    return count;
  endfunction

  task automatic wait_spacing();
    while (cycles - last_big_cycle < MOVE_SPACING + int'($urandom_range(0, 60))) @(posedge clk);
  endtask

  task automatic move_onto(input aim_e aim, input longint target);
    list_t  old_list;
    list_t  new_list;
    longint cut;
    int     done_before;
    int     passed;
    old_list = oper_m;
    new_list = pending_m ? admin_m : oper_m;
    cut      = pending_m ? change_m : MAX_TIME;
    @(negedge clk);
    move_target = target;
    move_most   = $urandom_range(MOVE_MIN_NS, STEP_THRESH);
    if ($urandom_range(0, 1) == 0) move_most = STEP_THRESH;
    move_exact  = (aim != AIM_CHANGE) && ($urandom_range(0, 1) == 0);
    move_armed  = 1'b1;
    done_before = moves_done;
    while (move_armed) @(posedge clk);
    if (moves_done == done_before) begin
      aim_missed[aim]++;
      return;
    end
    aim_done[aim]++;
    move_sizes[move_target-move_from]++;
    passed = edges_passed(old_list, new_list, cut, move_from, move_target);
    if (passed >= 2) moves_two_edges++;
    if (passed > most_edges) most_edges = passed;
  endtask

  // Landing 0 to 2 ns past the start of a 16 ns entry that runs whole
  task automatic aim_edge();
    int     pick  [$];
    int     i;
    longint start;
    for (int k = 0; k < oper_m.len; k++) begin
      start = entry_offset(oper_m, k);
      if (oper_m.intv[k] == MIN_INTERVAL_NS && start + MIN_INTERVAL_NS <= oper_m.cycle)
        pick.push_back(k);
    end
    if (pick.size() == 0) return;
    i     = pick[$urandom_range(0, pick.size()-1)];
    start = next_start(oper_m, i, longint'(time_ns) + 24);
    move_onto(AIM_EDGE, start + $urandom_range(0, 2));
  endtask

  // Landing up to 2 ns before the last entry, cut to a few ns, or inside it
  task automatic aim_cycle_end();
    longint cycle_end;
    cycle_end = next_start(oper_m, 0, longint'(time_ns) + 32);
    move_onto(AIM_CYCLE_END, cycle_end - $urandom_range(1, cut_ns + 2));
  endtask

  task automatic aim_any();
    move_onto(AIM_ANY, longint'(time_ns) + 24 + $urandom_range(0, oper_m.cycle));
  endtask

  // Landing 2 ns before to 2 ns after the change time, which may cut entry
  // 0 of a cycle 1 or 2 ns after its start
  task automatic aim_change();
    wait_spacing();
    if (change_m - longint'(time_ns) < 24) begin
      aim_missed[AIM_CHANGE]++;
      return;
    end
    move_onto(AIM_CHANGE, change_m + $urandom_range(0, 4) - 2);
  endtask

  // One move of a random placement
  task automatic aim_random();
    int aim;
    aim = $urandom_range(0, 3);
    if (aim <= 1) aim_edge();
    else if (aim == 2) aim_cycle_end();
    else aim_any();
  endtask

  task automatic run_moves();
    shape_e  shape;
    change_e change;
    for (int n = 0; n < MOVE_LISTS; n++) begin
      shape  = shape_e'(n % 3);
      change = change_e'((n / 3) % 3);
      make_list(shape);
      commit_at(pick_change(change));
      if (n % 4 != 3) aim_change();
      wait_change_done();
      for (int m = 0; m < MOVES_PER_LIST; m++) begin
        wait_spacing();
        aim_random();
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Other kinds of time
  // --------------------------------------------------------------------------
  // The time stands still for seven cycles at a change of pace, so that no
  // window of seven cycles holds advances of both paces.
  task automatic set_pace(input pace_e next, input longint tick_ns, input int kind);
    @(negedge clk);
    pace           = next;
    pace_pos       = 0;
    pause          = WINDOW;
    time_fs        = time_fs / 1_000_000 * 1_000_000;
    clock_fs       = time_fs;
    tick_origin_fs = time_fs;
    tick_fs        = tick_ns * 1_000_000;
    while (pause > 0) @(posedge clk);
    @(negedge clk);
    rule_kind = kind;
  endtask

  task automatic run_pace(input int count);
    for (int n = 0; n < count; n++) begin
      make_list(shape_e'(n % 3));
      commit_at(pick_change(change_e'((n + 1) % 3)));
      wait_change_done();
      wait_ns(PACE_LIST_NS);
    end
  endtask

  // --------------------------------------------------------------------------
  // Short cycles
  // --------------------------------------------------------------------------
  typedef enum {
    SHORT_CLOCK,
    SHORT_SIXTEEN,
    SHORT_TICK4,
    SHORT_TICK8
  } short_e;

  int short_checked[4];
  int short_errors [4];
  int short_changes[4];
  int short_moves;

  // Two or three entries of 16 to 20 ns, and a cycle that ends 1 to 4 ns
  // into entry 1. Entry 2 of a list of three starts past the cycle end and
  // never runs. The known list is 16, 16 and a cycle of 17 ns.
  task automatic make_short_list(input bit known);
    int n;
    while (copying || pending || pending_m) @(posedge clk);
    n = known ? 2 : $urandom_range(2, 3);
    admin_m.valid = 1'b1;
    admin_m.len = n;
    for (int i = 0; i < n; i++) begin
      admin_m.intv[i] = known ? MIN_INTERVAL_NS : $urandom_range(MIN_INTERVAL_NS, 20);
      admin_m.pay[i]  = PAYLOAD_W'($urandom_range(0, 255));
      while ((i > 0 && admin_m.pay[i] == admin_m.pay[i-1])
             || (i == n - 1 && admin_m.pay[i] == admin_m.pay[0]))
      admin_m.pay[i] = PAYLOAD_W'($urandom_range(0, 255));
      write_entry(i, admin_m.pay[i], admin_m.intv[i]);
    end
    cut_ns        = known ? 1 : $urandom_range(1, 4);
    admin_m.cycle = admin_m.intv[0] + cut_ns;
    @(negedge clk);
    admin_cycle = admin_m.cycle;
    admin_len   = NUM_W'(n);
  endtask

  // The change time lies 2000 to 3000 ns after the commit is sampled. The
  // 16 ns above 2000 cover the time that passes before that sample.
  function automatic longint pick_short_change(change_e kind);
    return
        place_change(kind, longint'(time_ns) + SHORT_LEAD_NS + $urandom_range(0, SHORT_SPREAD_NS));
  endfunction

  // Moves are made only while the change is pending, and stop early enough
  // for the move onto the change.
  task automatic move_while_pending(input int n);
    forever begin
      wait_spacing();
      if (change_m - longint'(time_ns) <= SHORT_MOVE_STOP_NS) break;
      aim_random();
    end
    if (n % 4 != 3) aim_change();
  endtask

  // The first list is the known one, and the second is another of its shape,
  // committed 2 us ahead while the first runs.
  task automatic run_short(input short_e kind, input int count, input bit moving);
    int checked_before;
    int errors_before;
    int swaps_before;
    int moves_before;
    checked_before = exact_checked;
    errors_before  = exact_errors;
    swaps_before   = swaps_expected;
    moves_before   = moves_done;
    for (int n = 0; n < count; n++) begin
      make_short_list(n < 2);
      if (n < 2) commit_at(longint'(time_ns) + SHORT_LEAD_NS);
      else commit_at(pick_short_change(change_e'(n % 3)));
      if (moving && n > 0) move_while_pending(n);
      wait_change_done();
    end
    wait_ns(SHORT_TAIL_NS);
    short_checked[kind] = exact_checked - checked_before;
    short_errors[kind]  = exact_errors - errors_before;
    short_changes[kind] = swaps_expected - swaps_before;
    if (moving) short_moves = moves_done - moves_before;
  endtask

  // --------------------------------------------------------------------------
  // Record queue fill
  // --------------------------------------------------------------------------
  // Slots held by the display queue, taken records included, against its 16
  int queue_most;

  always @(posedge clk) begin
    if (rst_n && int'(dut.u_show.count_r) > queue_most) queue_most = int'(dut.u_show.count_r);
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  int checked_moves;
  int checked_sixteen;
  int checked_tick4;
  int checked_tick8;

  initial begin
    int start;
    clear_inputs();
    clear_lists();
    queue_most     = 0;
    time_fs        = 64'd10_000_000_000_000;
    time_ns        = 10_000_000;
    pace           = PACE_CLOCK;
    pace_pos       = 0;
    pause          = 0;
    move_armed     = 1'b0;
    move_exact     = 1'b0;
    moves_done     = 0;
    last_big_cycle = 0;
    sent           = '{default: 10_000_000};
    rule_kind      = 0;
    rule_errors    = 0;
    rule_prev      = 10_000_000;
    rule_raw       = '{default: 0};
    rule_counted   = '{default: 0};
    rule_last_move = 0;
    exact_check    = 1'b0;
    exact_checked  = 0;
    exact_errors   = 0;
    swaps_expected = 0;
    swaps_on_time  = 0;
    errors         = 0;
    cycles         = 0;
    aim_done       = '{default: 0};
    aim_missed     = '{default: 0};
    move_sizes     = '{default: 0};
    short_checked  = '{default: 0};
    short_errors   = '{default: 0};
    short_changes  = '{default: 0};
    short_moves    = 0;
    release_reset(5);

    // first list
    rule_kind = 2;
    make_list(SHAPE_EXACT);
    commit_at(longint'(time_ns) + 1200);
    wait_change_done();
    wait_ns(100);
    exact_check = 1'b1;

    // moves of 4 to 16 ns on a 480 MHz clock
    start = exact_checked;
    run_moves();
    checked_moves = exact_checked - start;

    // 16 ns over every seven cycles, and time units with a coarse tick
    set_pace(PACE_SIXTEEN, 0, 1);
    start = exact_checked;
    run_pace(PACE_LISTS);
    checked_sixteen = exact_checked - start;
    set_pace(PACE_TICK, 4, 1);
    start = exact_checked;
    run_pace(PACE_LISTS / 2);
    checked_tick4 = exact_checked - start;
    set_pace(PACE_TICK, 8, 1);
    start = exact_checked;
    run_pace(PACE_LISTS / 2);
    checked_tick8 = exact_checked - start;

    // short cycles on each kind of time
    set_pace(PACE_CLOCK, 0, 2);
    run_short(SHORT_CLOCK, SHORT_LISTS, 1'b1);
    set_pace(PACE_SIXTEEN, 0, 1);
    run_short(SHORT_SIXTEEN, SHORT_LISTS, 1'b0);
    set_pace(PACE_TICK, 4, 1);
    run_short(SHORT_TICK4, SHORT_LISTS / 2, 1'b0);
    set_pace(PACE_TICK, 8, 1);
    run_short(SHORT_TICK8, SHORT_LISTS / 2, 1'b0);
    exact_check = 1'b0;

    if (step_count != 0) begin
      errors++;
      $error("%0d steps declared without a step sent", step_count);
    end
    if (swaps_on_time != swaps_expected) begin
      errors++;
      $error("%0d swaps on time of %0d changes", swaps_on_time, swaps_expected);
    end

    $display("moves made %0d, missed %0d", moves_done, aim_missed.sum());
    $display("  onto 16 ns edges %0d, before cycle ends %0d, onto changes %0d, anywhere %0d",
             aim_done[AIM_EDGE], aim_done[AIM_CYCLE_END], aim_done[AIM_CHANGE], aim_done[AIM_ANY]);
    $display("  of 16 ns %0d, of 4 to 8 ns %0d, past two edges or more %0d, most edges %0d",
             move_sizes[16],
             move_sizes[4] + move_sizes[5] + move_sizes[6] + move_sizes[7] + move_sizes[8],
             moves_two_edges, most_edges);
    $display(
        "cycles checked %0d with moves, %0d at 16 ns per seven, %0d on 4 ns and %0d on 8 ns ticks",
        checked_moves, checked_sixteen, checked_tick4, checked_tick8);
    $display("short cycles checked %0d with moves, %0d at 16 ns per seven, %0d and %0d on ticks",
             short_checked[SHORT_CLOCK], short_checked[SHORT_SIXTEEN], short_checked[SHORT_TICK4],
             short_checked[SHORT_TICK8]);
    $display("  moves %0d, changes %0d, %0d, %0d and %0d, entry errors %0d, %0d, %0d and %0d",
             short_moves, short_changes[SHORT_CLOCK], short_changes[SHORT_SIXTEEN],
             short_changes[SHORT_TICK4], short_changes[SHORT_TICK8], short_errors[SHORT_CLOCK],
             short_errors[SHORT_SIXTEEN], short_errors[SHORT_TICK4], short_errors[SHORT_TICK8]);
    $display("record queue at most %0d of 16 slots", queue_most);
    $display("swaps on time %0d of %0d, entry errors %0d, time rule errors %0d, errors %0d",
             swaps_on_time, swaps_expected, exact_errors, rule_errors, errors);
    if (errors == 0 && moves_done >= MOVE_LISTS * MOVES_PER_LIST / 2 && aim_done[AIM_EDGE] > 0
        && aim_done[AIM_CYCLE_END] > 0 && aim_done[AIM_CHANGE] > 0 && checked_sixteen > 0
        && checked_tick4 > 0 && checked_tick8 > 0 && short_checked[SHORT_CLOCK] > 0
        && short_checked[SHORT_SIXTEEN] > 0 && short_checked[SHORT_TICK4] > 0
        && short_checked[SHORT_TICK8] > 0 && short_moves > 0)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
