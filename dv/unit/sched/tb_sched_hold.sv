// ============================================================================
// tb_sched_hold.sv : port gates and MAC hold against an entry timeline
// ============================================================================
`timescale 1ns / 1ps
module tb_sched_hold;
  import rbt_pkg::*;

  localparam longint CYCLE_FS = 2_083_333;
  localparam int WATCHDOG = 3_000_000;
  localparam int CASE_LIMIT = 40_000;
  localparam int MAX_SEGS = 256;
  localparam int RESTART_LIMIT = 1000;
  localparam logic [7:0] ADMIN_GATES = 8'hFF;

  // Interface Specification, Gate Control Lists: operation codes
  localparam logic [1:0] OP_SET = 2'd0;
  localparam logic [1:0] OP_HOLD = 2'd1;
  localparam logic [1:0] OP_RELEASE = 2'd2;

  logic                                                     clk = 1'b0;
  logic                                                     rst_n;
  logic  [     TIME_W-1:0]                                  time_ns;
  logic                                                     time_step;
  logic  [     TIME_W-1:0]                                  admin_base;
  logic  [ INTERVAL_W-1:0]                                  admin_cycle;
  logic  [   LIST_IDX_W:0]                                  admin_len;
  logic                                                     commit;
  logic                                                     mem_req;
  logic                                                     mem_write;
  logic  [ LIST_IDX_W-1:0]                                  mem_idx;
  logic  [            9:0]                                  mem_wpayload;
  logic  [ INTERVAL_W-1:0]                                  mem_winterval;
  logic                                                     mem_ready;
  logic  [NUM_CLASSES-1:0]                                  gate_state;
  logic                                                     mm_hold;
  logic                                                     init_done;
  logic                                                     restarting;
  logic                                                     change_valid;
  logic                                                     swap;
  logic                                                     copying;
  logic  [     TIME_W-1:0]                                  change_time;
  head_t [NUM_CLASSES-1:0]                                  head;

  // Outputs the checks do not use.
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [            1:0]                                  deq_valid;
  logic  [            1:0][    CLASS_W-1:0]                 deq_class;
  logic  [            1:0]                                  chan_idle;
  logic                                                     analyze_done;
  logic  [            9:0]                                  mem_rpayload;
  logic  [ INTERVAL_W-1:0]                                  mem_rinterval;
  logic                                                     running;
  logic  [     TIME_W-1:0]                                  change_min;
  logic                                                     refused;
  logic  [     TIME_W-1:0]                                  oper_base;
  logic  [ INTERVAL_W-1:0]                                  oper_cycle;
  logic  [ INTERVAL_W-1:0]                                  oper_ext;
  logic  [   LIST_IDX_W:0]                                  oper_len;
  logic  [ LIST_IDX_W-1:0]                                  entry_idx;
  logic  [            1:0][NUM_CLASSES-1:0][INTERVAL_W-1:0] closed_max;
  logic  [            1:0][NUM_CLASSES-1:0][INTERVAL_W-1:0] open_min;
  logic  [            1:0][NUM_CLASSES-1:0][INTERVAL_W-1:0] lead_closed;
  logic  [            1:0][NUM_CLASSES-1:0][INTERVAL_W-1:0] trail_closed;
  logic  [     TIME_W-1:0]                                  time_sampled;
  logic  [           31:0]                                  step_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always #1.0417 clk = ~clk;

  rbt_sched_time u_time (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_time_ns    (time_ns),
      .i_step_thresh(32'd1000),
      .o_time_ns    (time_sampled),
      .o_time_step  (time_step),
      .o_step_count (step_count)
  );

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
      .i_admin_ext    ('0),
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
      .i_analyze      (1'b0),
      .o_analyze_done (analyze_done),
      .i_commit       (commit),
      .i_mem_req      (mem_req),
      .i_mem_write    (mem_write),
      .i_mem_bank     (BANK_ADMIN),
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
  int              cycles;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog expired");
    if (step_req) begin
      time_fs  = step_to_ns * 1_000_000;
      step_req = 1'b0;
    end else begin
      time_fs = time_fs + CYCLE_FS;
    end
    time_ns <= time_fs / 1_000_000;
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
    int         len;
    logic [7:0] gates[8];
    logic [1:0] op[8];
    longint     intv[8];
  } list_t;

  list_t        seg_list  [MAX_SEGS];
  longint       seg_time  [MAX_SEGS];
  int           num_segs;
  int           cur_seg;
  longint       cyc_start;
  int           next_idx;
  longint       next_at;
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

  // start of the next entry of the running cycle, or of the next cycle
  function automatic void plan_next();
    list_t  l;
    longint acc;
    l   = seg_list[cur_seg];
    acc = 0;
    for (int i = 0; i < next_idx; i++) acc += l.intv[i];
    if (next_idx < l.len && acc < l.cycle) next_at = cyc_start + acc;
    else next_at = cyc_start + l.cycle;
  endfunction

  function automatic void advance(longint t);
    forever begin
      if (cur_seg + 1 < num_segs && seg_time[cur_seg+1] <= t
          && (cur_seg == 0 || seg_time[cur_seg+1] <= next_at)) begin
        cur_seg++;
        cyc_start = seg_time[cur_seg];
        next_idx  = 0;
        next_at   = cyc_start;
      end else if (cur_seg > 0 && next_at <= t) begin
        if (next_at == cyc_start + seg_list[cur_seg].cycle) begin
          cyc_start = next_at;
          next_idx  = 0;
        end
        gates_m = seg_list[cur_seg].gates[next_idx];
        apply_op(seg_list[cur_seg].op[next_idx]);
        next_idx++;
        plan_next();
      end else begin
        break;
      end
    end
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
    if (cur_seg == 0) return;
    l         = seg_list[cur_seg];
    pos       = modulo(t - l.base, l.cycle);
    cyc_start = t - pos;
    acc       = 0;
    found     = l.len - 1;
    for (int i = 0; i < l.len; i++) begin
      acc += l.intv[i];
      if (pos < acc || acc >= l.cycle) begin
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
  string                 case_name;
  int                    case_errors;

  always @(posedge clk) begin
    hist[2]    = hist[1];
    hist[1]    = hist[0];
    hist[0]    = time_ns;
    gates_prev = gates_m;
    hold_prev  = hold_m;
    if (check_en && rst_n && init_done) begin
      if (step_seen && !restarting) begin
        errors++;
        $error("%s: gates not closed at the first sample after the step", case_name);
      end
      step_seen = time_step;
      if (time_step) begin
        in_restart  = 1'b1;
        restart_age = 0;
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
        $error("%s: gates %h open while the list restarts", case_name, gate_state);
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
        if (hold_m != hold_seen) hold_edges++;
        hold_seen = hold_m;
        checked++;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Driver tasks
  // --------------------------------------------------------------------------
  task automatic write_entry(input int idx, input logic [1:0] op, input logic [7:0] gates,
                             input longint intv);
    @(negedge clk);
    mem_req       = 1'b1;
    mem_write     = 1'b1;
    mem_idx       = LIST_IDX_W'(idx);
    mem_wpayload  = {op, gates};
    mem_winterval = INTERVAL_W'(intv);
    do @(posedge clk); while (!mem_ready);
    @(negedge clk);
    mem_req = 1'b0;
  endtask

  list_t admin_m;

  task automatic load_list(input logic [1:0] ops[$], input logic [7:0] gates[$],
                           input longint intvs[$], input longint cyc);
    while (copying || change_valid) @(posedge clk);
    admin_m.len   = ops.size();
    admin_m.cycle = cyc;
    for (int i = 0; i < admin_m.len; i++) begin
      admin_m.op[i]    = ops[i];
      admin_m.gates[i] = gates[i];
      admin_m.intv[i]  = intvs[i];
      write_entry(i, ops[i], gates[i], intvs[i]);
    end
  endtask

  // A base at least 256 ns after the commit is the change time itself.
  task automatic commit_list(input longint base);
    int waited;
    @(negedge clk);
    admin_m.base = base;
    admin_base   = TIME_W'(base);
    admin_cycle  = INTERVAL_W'(admin_m.cycle);
    admin_len    = (LIST_IDX_W + 1)'(admin_m.len);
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
    while (change_valid) begin
      @(posedge clk);
      if (++waited > CASE_LIMIT) $fatal(1, "%s: change never done", case_name);
    end
  endtask

  task automatic wait_until(input longint t);
    while (longint'(time_ns) < t) @(posedge clk);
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
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  int case_totals[string];

  task automatic close_case(input string name);
    case_totals[name] = case_errors;
    case_errors = 0;
  endtask

  initial begin
    time_fs       = 64'd20_000_000_000_000;
    time_ns       = TIME_W'(time_fs / 1_000_000);
    step_req      = 1'b0;
    rst_n         = 1'b0;
    commit        = 1'b0;
    admin_base    = '0;
    admin_cycle   = '0;
    admin_len     = '0;
    mem_req       = 1'b0;
    mem_write     = 1'b0;
    mem_idx       = '0;
    mem_wpayload  = '0;
    mem_winterval = '0;
    head          = '0;
    check_en      = 1'b0;
    errors        = 0;
    checked       = 0;
    hold_edges    = 0;
    restarts      = 0;
    in_restart    = 1'b0;
    step_seen     = 1'b0;
    settle        = 0;
    cycles        = 0;
    case_errors   = 0;
    num_segs      = 1;
    cur_seg       = 0;
    seg_time[0]   = 0;
    gates_m       = ADMIN_GATES;
    hold_m        = 1'b0;
    hold_seen     = 1'b0;
    hist          = '{default: 0};
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);
    repeat (3) @(posedge clk);
    check_en = 1'b1;

    change_near_operation();
    close_case("change near operation");
    release_cut_by_cycle_end();
    close_case("release cut by cycle end");
    steps_into_entries(60);
    close_case("steps");

    foreach (case_totals[name]) $display("  %-26s %0d errors", name, case_totals[name]);
    $display("%0d cycles checked, %0d hold edges, %0d restarts, %0d errors", checked, hold_edges,
             restarts, errors);
    if (errors == 0 && checked > 100_000 && hold_edges > 100 && restarts == 60)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
