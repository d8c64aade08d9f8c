// ============================================================================
// tb_sched_hold.sv : port gates and MAC hold against an entry timeline
// ============================================================================
`timescale 1ns / 1ps
module tb_sched_hold;
  import rbt_pkg::*;

  localparam int unsigned LEN = LIST_LEN;
  localparam int unsigned PAYLOAD_W = 10;
  localparam int WATCHDOG = 3_000_000;
  localparam int CASE_LIMIT = 40_000;
  localparam int MAX_SEGS = 256;
  localparam int MAX_LEN = 64;
  localparam int RESTART_LIMIT = 1000;
  localparam logic [7:0] ADMIN_GATES = 8'hFF;

  // Interface Specification, Time and Gate Control Lists: TIME_STEP_THRESH
  // at reset, and the time of a 480 MHz clock whose moves count as 3 ns
  localparam longint STEP_THRESH = 16;
  localparam longint MOVE_MIN_NS = 4;
  localparam longint MOVE_COUNTED_NS = 3;
  localparam longint TIGHT_WINDOW_NS = 15;
  localparam int WINDOW = 7;
  localparam int MOVE_SPACING = 256;

  // Interface Specification, Gate Control Lists: operation codes
  localparam logic [1:0] OP_SET = 2'd0;
  localparam logic [1:0] OP_HOLD = 2'd1;
  localparam logic [1:0] OP_RELEASE = 2'd2;

  `include "gcl_list_port.svh"

  logic  [NUM_CLASSES-1:0]                                  gate_state;
  logic                                                     mm_hold;
  logic                                                     change_valid;
  head_t [NUM_CLASSES-1:0]                                  head;

  // Outputs the checks do not use.
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [            1:0]                                  deq_valid;
  logic  [            1:0][    CLASS_W-1:0]                 deq_class;
  logic  [            1:0]                                  chan_idle;
  logic                                                     analyze_done;
  logic  [            1:0][NUM_CLASSES-1:0][INTERVAL_W-1:0] closed_max;
  logic  [            1:0][NUM_CLASSES-1:0][INTERVAL_W-1:0] open_min;
  logic  [            1:0][NUM_CLASSES-1:0][INTERVAL_W-1:0] lead_closed;
  logic  [            1:0][NUM_CLASSES-1:0][INTERVAL_W-1:0] trail_closed;
  /* verilator lint_on UNUSEDSIGNAL */

  rbt_sched_port #(
      .PREEMPT_EN(1'b1),
      .FAST      (1'b1)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_time_raw     (time_ns),
      .i_time_step    (time_step),
      .i_gate_enable  (1'b1),
      .i_admin_gates  (ADMIN_GATES),
      .i_admin_base   (admin_base),
      .i_admin_cycle  (admin_cycle),
      .i_admin_ext    (admin_ext),
      .i_admin_len    (admin_len),
      .i_express_map  (8'hFE),
      .i_qmax_sdu     ({NUM_CLASSES{LEN_W'(1518)}}),
      .i_cbs_enable   ('0),
      .i_cbs_class    ('0),
      .i_cbs_idle     ('0),
      .i_cbs_send     ('0),
      .i_cbs_hi       ('0),
      .i_cbs_lo       ('0),
      .i_untag_en     (1'b0),
      .i_untag_vid    ('0),
      .i_head         (head),
      .i_rd_busy      ('0),
      .i_tx_done      ('0),
      .o_deq_valid    (deq_valid),
      .o_deq_class    (deq_class),
      .o_chan_idle    (chan_idle),
      .o_gate_state   (gate_state),
      .o_mm_hold      (mm_hold),
      .i_cut_len_valid('0),
      .i_cut_len      ('0),
      .i_cut_started  ('0),
      .i_cut_drop     ('0),
      .i_analyze      (1'b0),
      .o_analyze_done (analyze_done),
      .i_commit       (commit),
      .i_mem_req      (mem_req),
      .i_mem_write    (mem_write),
      .i_mem_bank     (mem_bank),
      .i_mem_idx      (mem_idx),
      .i_mem_wpayload (mem_wpayload),
      .i_mem_winterval(mem_winterval),
      .o_mem_ready    (mem_ready),
      .o_mem_rpayload (mem_rpayload),
      .o_mem_rinterval(mem_rinterval),
      .o_init_done    (init_done),
      .o_running      (running),
      .o_restarting   (restarting),
      .o_change_valid (change_valid),
      .o_change_time  (change_time),
      .o_change_min   (change_min),
      .o_refused      (refused),
      .o_swap         (swap),
      .o_copying      (copying),
      .o_oper_base    (oper_base),
      .o_oper_cycle   (oper_cycle),
      .o_oper_ext     (oper_ext),
      .o_oper_len     (oper_len),
      .o_entry_idx    (entry_idx),
      .o_closed_max   (closed_max),
      .o_open_min     (open_min),
      .o_lead_closed  (lead_closed),
      .o_trail_closed (trail_closed)
  );

  // --------------------------------------------------------------------------
  // Time unit
  // --------------------------------------------------------------------------
  longint unsigned time_fs;
  longint unsigned step_to_ns;
  bit              step_req;
  longint unsigned align_fs;
  bit              align_req;
  longint unsigned gap_fs;
  bit              move_armed;
  longint          move_target;
  longint          move_most;
  int              moves_done;
  int              last_big_cycle;
  longint          sent           [WINDOW];
  int              cycles;

  // A move lands on its target from the first sample that lies move_most ns
  // or less before it and follows six advances of 2 ns, so that the move
  // counts as 3 ns in a window of 15 ns. The clock phase starts again at the
  // target, which puts the next 3 ns advance 13 cycles after the move.
  function automatic bit move_fits(longint now_ns);
    longint distance;
    distance = move_target - now_ns;
    return distance >= MOVE_MIN_NS && distance <= move_most
        && cycles - last_big_cycle >= MOVE_SPACING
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

    if (step_req) begin
      time_fs  = step_to_ns * 1_000_000;
      step_req = 1'b0;
    end else if (move_armed && move_fits(now_ns)) begin
      time_fs    = longint'(move_target) * 1_000_000;
      move_armed = 1'b0;
      moves_done++;
    end else begin
      time_fs = time_fs + CYCLE_FS;
      // Some later sample is made to equal align_fs. The sample where the
      // phase moves advances by 0 to 2 ns.
      if (align_req && time_fs + 64'd40_000_000 >= align_fs) begin
        gap_fs = (align_fs - time_fs) % CYCLE_FS;
        if (gap_fs != 0) time_fs = time_fs + gap_fs - CYCLE_FS;
        align_req = 1'b0;
      end
    end

    next_ns = longint'(time_fs / 1_000_000);
    if (next_ns - now_ns >= MOVE_MIN_NS || next_ns < now_ns) last_big_cycle = cycles;
    if (move_armed && move_target - next_ns < MOVE_MIN_NS) move_armed = 1'b0;
    time_ns <= TIME_W'(next_ns);
  end

  // --------------------------------------------------------------------------
  // Entry timeline
  // --------------------------------------------------------------------------
  // Segment s runs its list from seg_time[s] until the next segment. The
  // model walks every entry start and cycle start in time order, also those
  // that no sample falls in, and applies each operation as it passes.
  typedef struct {
    longint     base;
    longint     cycle;
    longint     ext;
    int         len;
    logic [7:0] gates[MAX_LEN];
    logic [1:0] op[MAX_LEN];
    longint     intv[MAX_LEN];
  } list_t;

  list_t        seg_list      [MAX_SEGS];
  longint       seg_time      [MAX_SEGS];
  int           num_segs;
  int           cur_seg;
  longint       cyc_start;
  int           next_idx;
  longint       next_at;
  bit           next_is_cycle;
  logic   [7:0] gates_m;
  bit           hold_m;

  function automatic longint modulo(longint a, longint b);
    longint r;
    r = a % b;
    if (r < 0) r += b;
    return r;
  endfunction

  function automatic void apply_op(logic [1:0] op);
    if (op == OP_HOLD) hold_m = 1'b1;
    if (op == OP_RELEASE) hold_m = 1'b0;
  endfunction

  // Length of the running cycle. Interface Specification, List Change: the
  // cycle before the one that contains a pending change time is extended to
  // it when that cycle would begin less than OPER_CYCLE_EXT before it.
  function automatic longint run_len();
    list_t  l;
    longint nominal_end;
    l = seg_list[cur_seg];
    nominal_end = cyc_start + l.cycle;
    if (cur_seg + 1 < num_segs && seg_time[cur_seg+1] > nominal_end
        && seg_time[cur_seg+1] - nominal_end < l.ext)
      return seg_time[cur_seg+1] - cyc_start;
    return l.cycle;
  endfunction

  // start of the next entry of the running cycle, or of the next cycle
  function automatic void plan_next();
    list_t  l;
    longint acc;
    longint len;
    l   = seg_list[cur_seg];
    len = run_len();
    acc = 0;
    for (int i = 0; i < next_idx; i++) acc += l.intv[i];
    next_is_cycle = !(next_idx < l.len && acc < len);
    if (next_is_cycle) next_at = cyc_start + len;
    else next_at = cyc_start + acc;
  endfunction

  // An operation entry that ends at or before the sample that applies it
  // holds no sample. A sample that applies two operations shows their net.
  int hidden_ops;
  int net_samples;

  function automatic void advance(longint t);
    int           ops;
    longint       entry_end;
    logic   [1:0] op;
    ops = 0;
    forever begin
      if (cur_seg + 1 < num_segs && seg_time[cur_seg+1] <= t
          && (cur_seg == 0 || seg_time[cur_seg+1] <= next_at)) begin
        cur_seg++;
        cyc_start = seg_time[cur_seg];
        next_idx  = 0;
        next_at   = cyc_start;
      end else if (cur_seg > 0 && next_at <= t) begin
        if (next_is_cycle) begin
          cyc_start = next_at;
          next_idx  = 0;
        end
        next_is_cycle = 1'b0;
        gates_m = seg_list[cur_seg].gates[next_idx];
        op = seg_list[cur_seg].op[next_idx];
        apply_op(op);
        next_idx++;
        plan_next();
        entry_end = next_at;
        if (cur_seg + 1 < num_segs && seg_time[cur_seg+1] < entry_end)
          entry_end = seg_time[cur_seg+1];
        if (op == OP_HOLD || op == OP_RELEASE) begin
          ops++;
          if (entry_end <= t) hidden_ops++;
        end
      end else begin
        break;
      end
    end
    if (ops >= 2) net_samples++;
  endfunction

  // Interface Specification, Time Steps: after a restart the list continues
  // from the entry that holds the time, and the hold takes the last hold or
  // release operation at or before that entry in the cycle, else the last
  // one of the cycle, else it keeps its value.
  function automatic void restart_at(longint t);
    list_t  l;
    longint pos;
    longint acc;
    int     found;
    int     last_in_cycle;
    bit     seen;
    longint len;
    while (cur_seg + 1 < num_segs && seg_time[cur_seg+1] <= t) cur_seg++;
    if (cur_seg == 0) return;
    l         = seg_list[cur_seg];
    pos       = modulo(t - l.base, l.cycle);
    cyc_start = t - pos;
    // a time in the extension belongs to the extended cycle
    if (cur_seg + 1 < num_segs && seg_time[cur_seg+1] > cyc_start
        && seg_time[cur_seg+1] - cyc_start < l.ext) begin
      cyc_start -= l.cycle;
      pos += l.cycle;
    end
    len   = run_len();
    acc   = 0;
    found = l.len - 1;
    for (int i = 0; i < l.len; i++) begin
      acc += l.intv[i];
      if (pos < acc || acc >= len) begin
        found = i;
        break;
      end
    end
    last_in_cycle = found;
    acc = 0;
    for (int i = 0; i < l.len; i++) begin
      if (acc < l.cycle) last_in_cycle = i;
      acc += l.intv[i];
    end
    seen = 1'b0;
    for (int i = found; i >= 0 && !seen; i--) begin
      if (l.op[i] == OP_HOLD || l.op[i] == OP_RELEASE) begin
        apply_op(l.op[i]);
        seen = 1'b1;
      end
    end
    for (int i = last_in_cycle; i > found && !seen; i--) begin
      if (l.op[i] == OP_HOLD || l.op[i] == OP_RELEASE) begin
        apply_op(l.op[i]);
        seen = 1'b1;
      end
    end
    gates_m  = l.gates[found];
    next_idx = found + 1;
    plan_next();
  endfunction

  // --------------------------------------------------------------------------
  // Checker
  // --------------------------------------------------------------------------
  // The gates and the hold change in the first or second cycle whose sampled
  // time is at or after the edge, so each must equal the model at one of the
  // two samples before. While the list restarts the gates are closed and
  // the hold is not checked.
  int                    errors;
  int                    checked;
  int                    hold_edges;
  int                    restarts;
  int                    restart_age;
  bit                    check_en;
  bit                    in_restart;
  bit                    step_seen;
  int                    settle;
  longint unsigned       hist        [3];
  logic            [7:0] gates_prev;
  bit                    hold_prev;
  bit                    hold_seen;
  bit                    hold_kept;
  int                    hold_moves;
  string                 case_name;
  int                    case_errors;
  bit                    pair_check;

  always @(posedge clk) begin
    hist[2]    = hist[1];
    hist[1]    = hist[0];
    hist[0]    = time_ns;
    gates_prev = gates_m;
    hold_prev  = hold_m;
    if (check_en && rst_n && init_done) begin
      if (step_seen && !restarting) begin
        errors++;
        case_errors++;
        $error("%s: gates not closed at the first sample after the step", case_name);
      end
      step_seen = time_step;
      if (time_step) begin
        in_restart  = 1'b1;
        restart_age = 0;
        hold_kept   = mm_hold;
        restarts++;
      end else if (in_restart) begin
        restart_age++;
        if (restart_age > RESTART_LIMIT) $fatal(1, "%s: restart does not end", case_name);
        if (!restarting && restart_age > 2) begin
          in_restart = 1'b0;
          settle     = 3;
        end
      end
      if (in_restart && restarting && gate_state !== '0) begin
        errors++;
        case_errors++;
        $error("%s: gates %h open while the list restarts", case_name, gate_state);
      end
      // Interface Specification, Time Steps: the hold keeps its value
      // during a restart
      if (in_restart && restarting && mm_hold !== hold_kept) begin
        errors++;
        case_errors++;
        hold_moves++;
        hold_kept = mm_hold;
      end
      if (!in_restart && settle > 0) begin
        settle--;
        if (settle == 0) begin
          restart_at(longint'(hist[1]));
          gates_prev = gates_m;
          hold_prev  = hold_m;
        end
      end else if (!in_restart) begin
        advance(longint'(hist[1]));
        if (gate_state !== gates_m && gate_state !== gates_prev) begin
          errors++;
          case_errors++;
          if (errors < 20)
            $error(
                "%s: t=%0d gates %h expected %h or %h",
                case_name,
                hist[1],
                gate_state,
                gates_m,
                gates_prev
            );
        end
        if (mm_hold !== hold_m && mm_hold !== hold_prev) begin
          errors++;
          case_errors++;
          if (errors < 40)
            $error("%s: t=%0d hold %b expected %b", case_name, hist[1], mm_hold, hold_m);
        end
        // Interface Specification, Gate Control Lists: the hold changes in
        // the same cycle as the gates of the entry shown
        if (pair_check && !(gate_state === gates_m && mm_hold === hold_m)
            && !(gate_state === gates_prev && mm_hold === hold_prev)) begin
          errors++;
          case_errors++;
          if (errors < 40)
            $error(
                "%s: t=%0d gates %h and hold %b not of one sample, expected %h %b or %h %b",
                case_name,
                hist[1],
                gate_state,
                mm_hold,
                gates_m,
                hold_m,
                gates_prev,
                hold_prev
            );
        end
        if (hold_m != hold_seen) hold_edges++;
        hold_seen = hold_m;
        checked++;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Time rule
  // --------------------------------------------------------------------------
  // While rule_on is set the time must advance by at most 15 ns over any
  // seven cycles with each move counted as 3 ns, its moves 256 cycles
  // apart. A broken rule is an error of the stimulus and fails the test.
  bit     rule_on;
  int     rule_errors;
  longint rule_prev;
  longint rule_counted   [WINDOW];
  int     rule_last_move;

  always @(posedge clk) begin
    longint advance;
    longint counted_sum;
    advance   = longint'(time_ns) - rule_prev;
    rule_prev = longint'(time_ns);
    for (int k = WINDOW - 1; k > 0; k--) rule_counted[k] = rule_counted[k-1];
    rule_counted[0] = (advance >= MOVE_MIN_NS) ? MOVE_COUNTED_NS : advance;
    counted_sum     = 0;
    for (int k = 0; k < WINDOW; k++) counted_sum += rule_counted[k];
    if (rule_on && (advance < 0 || advance > STEP_THRESH || counted_sum > TIGHT_WINDOW_NS
        || (advance >= MOVE_MIN_NS && cycles - rule_last_move < MOVE_SPACING))) begin
      rule_errors++;
      errors++;
      $error("cycle %0d: time rule broken, advance %0d, seven cycles %0d counted", cycles, advance,
             counted_sum);
    end
    if (advance >= MOVE_MIN_NS || advance < 0) rule_last_move = cycles;
  end

  // --------------------------------------------------------------------------
  // Driver tasks
  // --------------------------------------------------------------------------
  list_t admin_m;

  task automatic load_list(input logic [1:0] ops[$], input logic [7:0] gates[$],
                           input longint intvs[$], input longint cyc);
    while (copying || change_valid) @(posedge clk);
    admin_m.len   = ops.size();
    admin_m.cycle = cyc;
    admin_m.ext   = longint'(admin_ext);
    for (int i = 0; i < admin_m.len; i++) begin
      admin_m.op[i]    = ops[i];
      admin_m.gates[i] = gates[i];
      admin_m.intv[i]  = intvs[i];
      write_entry(i, {ops[i], gates[i]}, intvs[i]);
    end
  endtask

  // A base at least 256 ns after the commit is the change time itself.
  task automatic request_change(input longint base);
    int waited;
    @(negedge clk);
    admin_m.base = base;
    admin_base   = TIME_W'(base);
    admin_cycle  = INTERVAL_W'(admin_m.cycle);
    admin_len    = NUM_W'(admin_m.len);
    seg_list[num_segs] = admin_m;
    seg_time[num_segs] = base;
    num_segs++;
    commit = 1'b1;
    @(negedge clk);
    commit = 1'b0;
    waited = 0;
    while (!change_valid) begin
      @(posedge clk);
      if (++waited > CASE_LIMIT) $fatal(1, "%s: change never pending", case_name);
    end
    if (longint'(change_time) != base) begin
      errors++;
      $error("%s: change time %0d, expected %0d", case_name, change_time, base);
    end
  endtask

  task automatic wait_change_done();
    int waited;
    waited = 0;
    while (change_valid) begin
      @(posedge clk);
      if (++waited > CASE_LIMIT) $fatal(1, "%s: change never done", case_name);
    end
  endtask

  task automatic commit_list(input longint base);
    request_change(base);
    wait_change_done();
  endtask

  // The next sample lies delta_ns from the current one.
  task automatic move_time(input longint delta_ns);
    @(negedge clk);
    step_to_ns = longint'(time_ns) + delta_ns;
    step_req   = 1'b1;
    @(posedge clk);
    @(negedge clk);
  endtask

  task automatic reset_port();
    check_en = 1'b0;
    pulse_reset(3);
    num_segs   = 1;
    cur_seg    = 0;
    gates_m    = ADMIN_GATES;
    hold_m     = 1'b0;
    hold_seen  = 1'b0;
    in_restart = 1'b0;
    step_seen  = 1'b0;
    settle     = 0;
    repeat (3) @(posedge clk);
    check_en = 1'b1;
  endtask

  function automatic longint oper_start_after(longint t);
    list_t l;
    if (num_segs == 1) return t;
    l = seg_list[num_segs-1];
    return t + l.cycle - modulo(t - l.base, l.cycle);
  endfunction

  // Interface Specification, Gate Control Lists: a 1,000 ns list that holds,
  // sets and releases
  logic   [1:0] three_ops  [$] = '{OP_HOLD, OP_SET, OP_RELEASE};
  logic   [7:0] three_gates[$] = '{8'hFF, 8'h0F, 8'hF0};
  longint       three_intvs[$] = '{300, 300, 400};

  task automatic start_three(input longint shift);
    load_list(three_ops, three_gates, three_intvs, 1000);
    commit_list(oper_start_after(longint'(time_ns) + 400) + shift);
    wait_until(seg_time[num_segs-1] + 2100);
  endtask

  // --------------------------------------------------------------------------
  // Cases
  // --------------------------------------------------------------------------
  // A change to a list of one SetGateStates entry whose base lies a set
  // distance from the start of the release entry (600 ns into the cycle) or
  // of the hold entry (the cycle start), with the list phase moved by a few
  // ns so that in some cases no sample falls between the two.
  task automatic change_near_operation();
    static logic [1:0] set_op[$] = '{OP_SET};
    static logic [7:0] set_gates[$] = '{8'h3C};
    static longint set_intv[$] = '{500};
    static longint offsets[$] = '{1, 0, -1, 2};
    case_name = "change near operation";
    for (int shift = 0; shift < 3; shift++) begin
      foreach (offsets[k]) begin
        for (int at_hold = 0; at_hold < 2; at_hold++) begin
          start_three(shift);
          load_list(set_op, set_gates, set_intv, 500);
          commit_list(oper_start_after(longint'(time_ns) + 400) + (at_hold ? 0 : 600) + offsets[k]);
          wait_until(seg_time[num_segs-1] + 1500);
        end
      end
    end
  endtask

  // After a hold, a list whose 16 ns release entry the cycle end cuts to
  // 1 ns, a whole number of clock cycles long, so that the phase of the
  // samples against the release entry stays the same in every cycle.
  task automatic release_cut_by_cycle_end();
    static logic [1:0] ops[$] = '{OP_SET, OP_RELEASE};
    static logic [7:0] gates[$] = '{8'h0F, 8'hF0};
    static longint intvs[$] = '{999, 16};
    case_name = "release cut by cycle end";
    for (int shift = 0; shift < 3; shift++) begin
      start_three(shift);
      wait_until(oper_start_after(longint'(time_ns)) + 400);
      load_list(ops, gates, intvs, 1000);
      commit_list(oper_start_after(longint'(time_ns) + 400) + 300);
      wait_until(seg_time[num_segs-1] + 5000);
    end
  endtask

  // Steps into every entry of a list whose operations lie inside the cycle,
  // from either hold value.
  task automatic steps_into_entries(input int count);
    static logic [1:0] ops[$] = '{OP_SET, OP_HOLD, OP_SET, OP_RELEASE, OP_SET};
    static logic [7:0] gates[$] = '{8'h01, 8'h02, 8'h04, 8'h08, 8'h10};
    static longint intvs[$] = '{200, 200, 200, 200, 200};
    case_name = "steps";
    load_list(ops, gates, intvs, 1000);
    commit_list(longint'(time_ns) + 2000);
    wait_until(seg_time[num_segs-1] + 1000);
    for (int n = 0; n < count; n++) begin
      wait_until(oper_start_after(longint'(time_ns)) + $urandom_range(0, 999));
      step_to_ns = longint'(time_ns) +
          ((n % 2 == 0) ? $urandom_range(1_001, 9_999) : -$urandom_range(1, 9_999));
      step_req = 1'b1;
      @(posedge clk);
      @(negedge clk);
      wait_until(longint'(time_ns) + 3000);
    end
    expected_restarts += count;
  endtask

  // Interface Specification, Gate Control Lists: one sample meets the start
  // of a last entry that the cycle end cuts to 1 ns and the start of entry 0
  // of the next cycle, which a change at X + 1 cuts to 1 ns. The samples are
  // placed around the cycle start X, and the hold must end at the value of
  // the later operation.
  task automatic two_entries_one_sample();
    static logic [7:0] gates[$] = '{8'h7F, 8'hF0, 8'hFF};
    static longint intvs[$] = '{500, 499, 16};
    static logic [1:0] next_op[$] = '{OP_SET};
    static logic [7:0] next_gates[$] = '{8'h3C};
    static longint next_intv[$] = '{500};
    // first sample relative to X in fs, and the next one 2.083 ns later
    static longint phases[$] = '{-1_050_000, -2_050_000, -1_000_000, -50_000};
    logic [1:0] orders[4][3];
    logic [1:0] ops[$];
    longint x;
    case_name = "two entries one sample";
    orders = '{
        '{OP_HOLD, OP_SET, OP_RELEASE},
        '{OP_RELEASE, OP_SET, OP_HOLD},
        '{OP_SET, OP_HOLD, OP_RELEASE},
        '{OP_SET, OP_RELEASE, OP_HOLD}
    };
    foreach (orders[k]) begin
      foreach (phases[f]) begin
        ops = '{orders[k][0], orders[k][1], orders[k][2]};
        load_list(ops, gates, intvs, 1000);
        commit_list(oper_start_after(longint'(time_ns) + 400));
        wait_until(seg_time[num_segs-1] + 1500);
        load_list(next_op, next_gates, next_intv, 500);
        x = oper_start_after(longint'(time_ns) + 400);
        align_fs = longint'(x * 1_000_000 + phases[f]);
        align_req = 1'b1;
        commit_list(x + 1);
        wait_until(x + 1000);
      end
    end
  endtask

  // Interface Specification, Time Steps: the third entry starts at the cycle
  // end and never runs, so steps into the first entry keep the hold high.
  task automatic entry_at_cycle_end(input int count);
    static logic [1:0] ops[$] = '{OP_SET, OP_HOLD, OP_RELEASE};
    static logic [7:0] gates[$] = '{8'h0F, 8'hF0, 8'h3C};
    static longint intvs[$] = '{300, 300, 400};
    case_name = "entry at cycle end";
    load_list(ops, gates, intvs, 600);
    commit_list(oper_start_after(longint'(time_ns) + 400));
    wait_until(seg_time[num_segs-1] + 1300);
    for (int n = 0; n < count; n++) begin
      wait_until(oper_start_after(longint'(time_ns)) + $urandom_range(0, 599));
      move_time(((n % 2 == 0) ? $urandom_range(STEP_THRESH + 1, 999) : -$urandom_range(1, 999)));
      wait_until(longint'(time_ns) + 2000);
    end
    expected_restarts += count;
  endtask

  // Interface Specification, List Change: a change 350 ns after a cycle
  // start extends the cycle before it, whose entries 3 and 4 then run past
  // its nominal end. The smallest forward steps place the restart target at
  // points of the cycle before, in and after the extension.
  task automatic restart_in_extension();
    static logic [1:0] ops[$] = '{OP_SET, OP_HOLD, OP_SET, OP_RELEASE, OP_SET};
    static logic [7:0] gates[$] = '{8'h01, 8'h02, 8'h04, 8'h08, 8'h10};
    static longint intvs[$] = '{300, 300, 300, 300, 200};
    static logic [1:0] next_op[$] = '{OP_SET, OP_HOLD};
    static logic [7:0] next_gates[$] = '{8'h3C, 8'hC3};
    static longint next_intv[$] = '{250, 250};
    static longint aims[$] = '{-200, -20, 10, 100, 250, 330, 360, 500};
    longint e;
    case_name = "restart in extension";
    foreach (aims[k]) begin
      admin_ext = INTERVAL_W'(400);
      load_list(ops, gates, intvs, 1000);
      commit_list(oper_start_after(longint'(time_ns) + 400));
      wait_until(seg_time[num_segs-1] + 1200);
      load_list(next_op, next_gates, next_intv, 500);
      e = oper_start_after(longint'(time_ns) + 1200);
      request_change(e + 350);
      // Interface Specification, Time Steps: the restart finds the entry
      // that holds the time 640 ns after the first sample of the step.
      wait_until(e + aims[k] - 640 - (STEP_THRESH + 1));
      move_time(STEP_THRESH + 1);
      wait_change_done();
      wait_until(longint'(time_ns) + 2000);
      expected_restarts++;
    end
    admin_ext = '0;
  endtask

  // A list of 40 entries of 16 to 40 ns with some hold and release entries
  list_t long_m;
  logic [1:0] long_ops[$];
  logic [7:0] long_gates[$];
  longint long_intvs[$];
  longint long_cycle;

  function automatic void make_long_list();
    long_ops   = {};
    long_gates = {};
    long_intvs = {};
    long_cycle = 0;
    for (int i = 0; i < 40; i++) begin
      long_ops.push_back((i % 5 == 0) ? OP_HOLD : (i % 5 == 3) ? OP_RELEASE : OP_SET);
      long_gates.push_back(8'($urandom_range(1, 255)));
      long_intvs.push_back($urandom_range(16, 40));
      long_cycle += long_intvs[i];
    end
  endfunction

  // Interface Specification, Time Steps: a step that reaches the change time
  // of the first list, while no list runs
  task automatic step_to_first_list();
    static longint sizes[$] = '{950, 300, 20, STEP_THRESH + 1};
    longint c;
    case_name = "step to first list";
    foreach (sizes[k]) begin
      for (int n = 0; n < 3; n++) begin
        reset_port();
        make_long_list();
        load_list(long_ops, long_gates, long_intvs, long_cycle);
        c = longint'(time_ns) + 1000;
        request_change(c);
        wait_until(c - 10 + n);
        move_time(sizes[k]);
        wait_until(longint'(time_ns) + 3000);
        expected_restarts++;
      end
    end
  endtask

  // A move onto the change time of the first list, while no list runs,
  // starts it at entry 0 without a restart. The move lands 1 ns before, on
  // or 1 ns after the change time.
  task automatic move_to_first_list();
    static longint sizes[$] = '{STEP_THRESH, 12, MOVE_MIN_NS + 2};
    longint        c;
    bit            made;
    case_name = "move to first list";
    rule_on   = 1'b1;
    foreach (sizes[k]) begin
      for (int n = 0; n < 6; n++) begin
        reset_port();
        make_long_list();
        load_list(long_ops, long_gates, long_intvs, long_cycle);
        c = longint'(time_ns) + 1000;
        request_change(c);
        move_onto(c + n % 3 - 1, sizes[k], made);
        wait_until(longint'(time_ns) + 3000);
      end
    end
    rule_on = 1'b0;
  endtask

  // Interface Specification, Time Steps: the smallest forward step before a
  // pending change, with the restart target before or past the change time.
  // The step starts 4 ns after c - lead.
  task automatic step_before_change();
    static longint leads[$] = '{100, 300, 500, 620, 700, 900};
    longint c;
    case_name = "step before change";
    foreach (leads[k]) begin
      for (int n = 0; n < 3; n++) begin
        make_long_list();
        load_list(long_ops, long_gates, long_intvs, long_cycle);
        commit_list(oper_start_after(longint'(time_ns) + 400));
        wait_until(seg_time[num_segs-1] + 2000);
        make_long_list();
        load_list(long_ops, long_gates, long_intvs, long_cycle);
        c = longint'(time_ns) + 1200 + 17 * n;
        request_change(c);
        wait_until(c - leads[k] + MOVE_MIN_NS - (STEP_THRESH + 1));
        move_time(STEP_THRESH + 1);
        wait_change_done();
        wait_until(longint'(time_ns) + 3000);
        expected_restarts++;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Moves
  // --------------------------------------------------------------------------
  int moves_missed;

  task automatic move_onto(input longint target, input longint most, output bit made);
    int done_before;
    while (cycles - last_big_cycle < MOVE_SPACING) @(posedge clk);
    @(negedge clk);
    move_target = target;
    move_most   = most;
    move_armed  = 1'b1;
    done_before = moves_done;
    while (move_armed) @(posedge clk);
    made = (moves_done != done_before);
    if (!made) moves_missed++;
  endtask

  function automatic longint entry_offset(list_t l, int i);
    longint acc;
    acc = 0;
    for (int k = 0; k < i; k++) acc += l.intv[k];
    return acc;
  endfunction

  // next start of entry i of the running list after t
  function automatic longint entry_start_after(int i, longint t);
    list_t  l;
    longint start;
    l     = seg_list[num_segs-1];
    start = t - modulo(t - l.base, l.cycle) + entry_offset(l, i);
    while (start <= t) start += l.cycle;
    return start;
  endfunction

  logic   [1:0] op_ops   [$];
  logic   [7:0] op_gates [$];
  longint       op_intvs [$];
  longint       op_cycle;
  longint       op_cut;

  // 8 to 16 entries, half of them 16 ns, and in every other list the four
  // before the cycle end. The last entry holds or releases, and the cycle
  // end cuts it to 1 to 5 ns.
  function automatic void make_op_list();
    int     n;
    bit     run;
    longint intv;
    longint sum;
    op_ops   = {};
    op_gates = {};
    op_intvs = {};
    n        = $urandom_range(8, 16);
    run      = $urandom_range(0, 1);
    sum      = 0;
    for (int i = 0; i < n; i++) begin
      if (i == n - 1) op_ops.push_back($urandom_range(0, 1) ? OP_HOLD : OP_RELEASE);
      else op_ops.push_back(2'($urandom_range(0, 2)));
      op_gates.push_back(8'($urandom_range(1, 255)));
      if (i > 0 && op_gates[i] == op_gates[i-1]) op_gates[i] = ~op_gates[i];
      intv = $urandom_range(17, 60);
      if ($urandom_range(0, 1) || (run && i >= n - 4)) intv = 16;
      op_intvs.push_back(intv);
      sum += op_intvs[i];
    end
    op_cut   = $urandom_range(1, 5);
    op_cycle = sum - op_intvs[n-1] + op_cut;
  endfunction

  // Moves of 4 to 16 ns onto the start of 16 ns hold and release entries,
  // past or up to the end of a cycle whose last entry is cut to a few ns,
  // and onto a change time 1 or 2 ns after a cycle start, which cuts entry 0
  // to that length. Entries that no sample falls in are passed in this way,
  // and the hold must show the net operation of each sample.
  task automatic moves_across_operations(input int lists, input int count);
    list_t  l;
    longint c;
    longint target;
    int     pick   [$];
    int     i;
    int     aim;
    bit     made;
    case_name  = "moves across operations";
    pair_check = 1'b1;
    rule_on    = 1'b1;
    for (int k = 0; k < lists; k++) begin
      make_op_list();
      load_list(op_ops, op_gates, op_intvs, op_cycle);
      if (k % 2 == 0) c = oper_start_after(longint'(time_ns) + 1200) + $urandom_range(1, 2);
      else c = longint'(time_ns) + 1200 + $urandom_range(0, 999);
      request_change(c);
      move_onto(c + $urandom_range(0, 4) - 2, STEP_THRESH, made);
      wait_change_done();
      l    = seg_list[num_segs-1];
      pick = {};
      for (int e = 0; e < l.len; e++) begin
        if (l.op[e] != OP_SET && l.intv[e] == 16 && entry_offset(l, e) + 16 <= l.cycle)
          pick.push_back(e);
      end
      for (int m = 0; m < count; m++) begin
        aim = $urandom_range(0, 2);
        case (aim)
          0: begin
            i      = (pick.size() > 0) ? pick[$urandom_range(0, pick.size()-1)] : 0;
            target = entry_start_after(i, longint'(time_ns) + 24) + $urandom_range(0, 2);
          end
          1: target = oper_start_after(longint'(time_ns) + 32) + $urandom_range(0, 2);
          default:
          target = oper_start_after(longint'(time_ns) + 32) - $urandom_range(1, op_cut + 2);
        endcase
        move_onto(target, $urandom_range(MOVE_MIN_NS, STEP_THRESH), made);
      end
    end
    pair_check = 1'b0;
    rule_on    = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  int case_totals[string];
  int expected_restarts;

  int case_restarts[string];
  int restarts_before;
  int moves_before;
  int hidden_before;
  int net_before;

  task automatic close_case(input string name);
    case_totals[name] = case_errors;
    case_restarts[name] = restarts - restarts_before;
    case_errors = 0;
    restarts_before = restarts;
  endtask

  initial begin
    clear_inputs();
    time_fs           = 64'd20_000_000_000_000;
    time_ns           = TIME_W'(time_fs / 1_000_000);
    step_req          = 1'b0;
    head              = '0;
    check_en          = 1'b0;
    errors            = 0;
    checked           = 0;
    hold_edges        = 0;
    restarts          = 0;
    hold_moves        = 0;
    in_restart        = 1'b0;
    step_seen         = 1'b0;
    settle            = 0;
    cycles            = 0;
    case_errors       = 0;
    align_req         = 1'b0;
    move_armed        = 1'b0;
    moves_done        = 0;
    moves_missed      = 0;
    last_big_cycle    = 0;
    sent              = '{default: 0};
    rule_on           = 1'b0;
    rule_errors       = 0;
    rule_prev         = longint'(time_ns);
    rule_counted      = '{default: 0};
    rule_last_move    = 0;
    pair_check        = 1'b0;
    hidden_ops        = 0;
    net_samples       = 0;
    expected_restarts = 0;
    num_segs          = 1;
    cur_seg           = 0;
    seg_time[0]       = 0;
    gates_m           = ADMIN_GATES;
    hold_m            = 1'b0;
    hold_seen         = 1'b0;
    hist              = '{default: 0};
    release_reset(5);
    repeat (3) @(posedge clk);
    check_en = 1'b1;

    change_near_operation();
    close_case("change near operation");
    release_cut_by_cycle_end();
    close_case("release cut by cycle end");
    steps_into_entries(60);
    close_case("steps");
    two_entries_one_sample();
    close_case("two entries one sample");
    entry_at_cycle_end(40);
    close_case("entry at cycle end");
    step_before_change();
    close_case("step before change");
    restart_in_extension();
    close_case("restart in extension");
    step_to_first_list();
    close_case("step to first list");
    move_to_first_list();
    close_case("move to first list");
    moves_before  = moves_done;
    hidden_before = hidden_ops;
    net_before    = net_samples;
    moves_across_operations(30, 40);
    close_case("moves across operations");

    foreach (case_totals[name])
    $display("  %-26s %0d errors, %0d restarts", name, case_totals[name], case_restarts[name]);
    $display(
        "%0d cycles checked, %0d hold edges, %0d restarts, %0d hold moves in restarts, %0d errors",
        checked, hold_edges, restarts, hold_moves, errors);
    $display("%0d moves made, %0d missed", moves_done, moves_missed);
    $display("across operations: %0d moves, %0d hidden operations, %0d net samples",
             moves_done - moves_before, hidden_ops - hidden_before, net_samples - net_before);
    $display("%0d hidden operations and %0d net samples in all cases, %0d time rule errors",
             hidden_ops, net_samples, rule_errors);
    if (errors == 0 && checked > 100_000 && hold_edges > 100 && restarts == expected_restarts
        && moves_done - moves_before > 200 && hidden_ops - hidden_before > 0
        && net_samples - net_before > 0)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
