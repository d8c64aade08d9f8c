// ============================================================================
// tb_gcl_edges.sv : gate list edges near changes and cut entries
// ============================================================================
`timescale 1ns / 1ps
module tb_gcl_edges;
  import rbt_pkg::*;

  localparam int unsigned LEN = 16;
  localparam int unsigned PAYLOAD_W = 8;
  localparam int unsigned IDX_W = $clog2(LEN);
  localparam int unsigned NUM_W = $clog2(LEN + 1);
  localparam longint CYCLE_FS = 2_083_333;
  localparam int WATCHDOG = 3_000_000;
  localparam int CASE_LIMIT = 40_000;
  localparam logic [PAYLOAD_W-1:0] IDLE_PAYLOAD = 8'hA5;

  logic                  clk = 1'b0;
  logic                  rst_n;
  logic [    TIME_W-1:0] time_ns;
  logic                  time_step;
  logic [    TIME_W-1:0] admin_base;
  logic [INTERVAL_W-1:0] admin_cycle;
  logic [INTERVAL_W-1:0] admin_ext;
  logic [     NUM_W-1:0] admin_len;
  logic                  commit;
  logic                  mem_req;
  logic                  mem_write;
  logic [     IDX_W-1:0] mem_idx;
  logic [ PAYLOAD_W-1:0] mem_wpayload;
  logic [INTERVAL_W-1:0] mem_winterval;
  logic                  mem_ready;
  logic                  init_done;
  logic [ PAYLOAD_W-1:0] payload;
  logic                  computing;
  logic                  pending;
  logic [    TIME_W-1:0] change_time;
  logic [    TIME_W-1:0] change_min;
  logic                  refused;
  logic                  swap;
  logic                  copying;

  // Outputs the checks do not use.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ PAYLOAD_W-1:0] mem_rpayload;
  logic [INTERVAL_W-1:0] mem_rinterval;
  logic [ PAYLOAD_W-1:0] scan_payload;
  logic [INTERVAL_W-1:0] scan_interval;
  logic [     IDX_W-1:0] entry_idx;
  logic                  entry_start;
  logic                  running;
  logic                  restarting;
  logic [    TIME_W-1:0] oper_base;
  logic [INTERVAL_W-1:0] oper_cycle;
  logic [INTERVAL_W-1:0] oper_ext;
  logic [     NUM_W-1:0] oper_len;
  logic                  entry_end_valid;
  logic [    TIME_W-1:0] entry_end;
  logic                  cycle_end_valid;
  logic [    TIME_W-1:0] cycle_end;
  logic                  cycle_end_swap;
  logic [    TIME_W-1:0] time_sampled;
  logic [          31:0] step_count;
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

  rbt_gcl_engine #(
      .LEN      (LEN),
      .PAYLOAD_W(PAYLOAD_W)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_time_ns        (time_ns),
      .i_time_step      (time_step),
      .i_admin_base     (admin_base),
      .i_admin_cycle    (admin_cycle),
      .i_admin_ext      (admin_ext),
      .i_admin_len      (admin_len),
      .i_idle_payload   (IDLE_PAYLOAD),
      .i_commit         (commit),
      .i_mem_req        (mem_req),
      .i_mem_write      (mem_write),
      .i_mem_bank       (BANK_ADMIN),
      .i_mem_idx        (mem_idx),
      .i_mem_wpayload   (mem_wpayload),
      .i_mem_winterval  (mem_winterval),
      .o_mem_ready      (mem_ready),
      .o_mem_rpayload   (mem_rpayload),
      .o_mem_rinterval  (mem_rinterval),
      .i_scan_rd        (1'b0),
      .i_scan_idx       ('0),
      .o_scan_payload   (scan_payload),
      .o_scan_interval  (scan_interval),
      .o_init_done      (init_done),
      .o_payload        (payload),
      .o_entry_idx      (entry_idx),
      .o_entry_start    (entry_start),
      .o_running        (running),
      .o_restarting     (restarting),
      .o_computing      (computing),
      .o_pending        (pending),
      .o_change_time    (change_time),
      .o_change_min     (change_min),
      .o_refused        (refused),
      .o_swap           (swap),
      .o_copying        (copying),
      .o_oper_base      (oper_base),
      .o_oper_cycle     (oper_cycle),
      .o_oper_ext       (oper_ext),
      .o_oper_len       (oper_len),
      .o_entry_end_valid(entry_end_valid),
      .o_entry_end      (entry_end),
      .o_cycle_end_valid(cycle_end_valid),
      .o_cycle_end      (cycle_end),
      .o_cycle_end_swap (cycle_end_swap)
  );

  // --------------------------------------------------------------------------
  // Time unit
  // --------------------------------------------------------------------------
  // The fast time advances by 16 ns in every seven cycles, the most under
  // which the Gate Control Lists rule holds.
  localparam int FAST_STEPS_NS[7] = '{3, 2, 2, 3, 2, 2, 2};

  longint unsigned time_fs;
  int              cycles;
  bit              fast_time;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog expired");
    if (fast_time) time_fs = time_fs + 1_000_000 * longint'(FAST_STEPS_NS[cycles%7]);
    else time_fs = time_fs + CYCLE_FS;
    time_ns <= time_fs / 1_000_000;
  end

  // --------------------------------------------------------------------------
  // List model
  // --------------------------------------------------------------------------
  typedef struct {
    bit                   valid;
    longint               base;
    longint               cycle;
    longint               ext;
    int                   len;
    logic [PAYLOAD_W-1:0] pay[LEN];
    longint               intv[LEN];
  } list_t;

  list_t  oper_m;
  list_t  admin_m;
  longint change_m;
  bit     pending_m;

  function automatic longint modulo(longint a, longint b);
    longint r;
    r = a % b;
    if (r < 0) r += b;
    return r;
  endfunction

  // Entry i starts at the sum of the intervals before it, and the last entry
  // holds to the cycle end.
  function automatic logic [PAYLOAD_W-1:0] list_state(list_t l, longint t);
    longint pos;
    longint acc;
    pos = modulo(t - l.base, l.cycle);
    acc = 0;
    for (int i = 0; i < l.len; i++) begin
      acc += l.intv[i];
      if (pos < acc || i == l.len - 1) return l.pay[i];
    end
    return l.pay[l.len-1];
  endfunction

  // An extended cycle has no modulo, so its entries run on past the nominal
  // cycle end and the last one holds until the change.
  function automatic logic [PAYLOAD_W-1:0] extended_state(list_t l, longint start, longint t);
    longint acc;
    acc = 0;
    for (int i = 0; i < l.len; i++) begin
      acc += l.intv[i];
      if (t - start < acc) return l.pay[i];
    end
    return l.pay[l.len-1];
  endfunction

  // List Change: the oper cycle that contains the change is replaced by an
  // extension of the cycle before it when the change lies less than the
  // extension after its start.
  function automatic bit extends_cycle(list_t l, longint change);
    longint pos;
    pos = modulo(change - l.base, l.cycle);
    return pos != 0 && pos < l.ext;
  endfunction

  function automatic longint containing_start(list_t l, longint change);
    return change - modulo(change - l.base, l.cycle);
  endfunction

  function automatic logic [PAYLOAD_W-1:0] expect_at(longint t);
    longint start;
    if (pending_m && t >= change_m) return list_state(admin_m, t);
    if (!oper_m.valid) return IDLE_PAYLOAD;
    if (pending_m && extends_cycle(oper_m, change_m)) begin
      start = containing_start(oper_m, change_m) - oper_m.cycle;
      if (t >= start) return extended_state(oper_m, start, t);
    end
    return list_state(oper_m, t);
  endfunction

  // --------------------------------------------------------------------------
  // Checker
  // --------------------------------------------------------------------------
  // Interface Specification, Gate Control Lists: the state shown changes in
  // the first or second cycle whose sampled time is at or after the edge, so
  // it must equal the state at one of the two samples before.
  int                              errors;
  int                              checked;
  bit                              check_en;
  longint unsigned                 hist        [3];
  logic            [PAYLOAD_W-1:0] exp1;
  logic            [PAYLOAD_W-1:0] exp2;
  string                           case_name;
  int                              case_errors;

  always @(posedge clk) begin
    hist[2] = hist[1];
    hist[1] = hist[0];
    hist[0] = time_ns;
    if (check_en && rst_n && init_done) begin
      exp1 = expect_at(longint'(hist[1]));
      exp2 = expect_at(longint'(hist[2]));
      if (payload !== exp1 && payload !== exp2) begin
        errors++;
        case_errors++;
        if (errors < 20)
          $error(
              "%s: t=%0d payload %h expected %h or %h (change at %0d)",
              case_name,
              hist[1],
              payload,
              exp1,
              exp2,
              change_m
          );
      end
      checked++;
    end
    if (swap && pending_m) begin
      oper_m       = admin_m;
      oper_m.valid = 1'b1;
      pending_m    = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Driver tasks
  // --------------------------------------------------------------------------
  task automatic write_entry(input int idx, input logic [PAYLOAD_W-1:0] pay, input longint intv);
    @(negedge clk);
    mem_req       = 1'b1;
    mem_write     = 1'b1;
    mem_idx       = IDX_W'(idx);
    mem_wpayload  = pay;
    mem_winterval = INTERVAL_W'(intv);
    do @(posedge clk); while (!mem_ready);
    @(negedge clk);
    mem_req = 1'b0;
  endtask

  // Every list takes a fresh set of states, so that a late or early edge or
  // swap shows at the gates.
  logic [PAYLOAD_W-1:0] next_pay;

  task automatic load_list(input longint intvs[$], input longint cyc, input longint ext);
    while (copying || pending || computing) @(posedge clk);
    admin_m.len   = intvs.size();
    admin_m.cycle = cyc;
    admin_m.ext   = ext;
    for (int i = 0; i < admin_m.len; i++) begin
      next_pay += 8'h1D;
      if (next_pay == IDLE_PAYLOAD) next_pay += 8'h1D;
      admin_m.pay[i]  = next_pay;
      admin_m.intv[i] = intvs[i];
      write_entry(i, admin_m.pay[i], intvs[i]);
    end
    admin_m.valid = 1'b1;
  endtask

  // Commits the loaded list with its base, takes the change time and the
  // outcome of the placement from the engine, and waits for the change.
  int changes;
  int refusals;
  int extended;

  task automatic commit_list(input longint base);
    bit     refuse_m;
    int     waited;
    longint earliest;
    @(negedge clk);
    admin_m.base = base;
    admin_base   = TIME_W'(base);
    admin_cycle  = INTERVAL_W'(admin_m.cycle);
    admin_ext    = INTERVAL_W'(admin_m.ext);
    admin_len    = NUM_W'(admin_m.len);
    commit       = 1'b1;
    @(negedge clk);
    commit = 1'b0;
    waited = 0;
    while (!pending) begin
      @(posedge clk);
      if (++waited > CASE_LIMIT) $fatal(1, "%s: change never pending", case_name);
    end
    earliest = longint'(change_min);
    change_m = longint'(change_time);
    refuse_m = oper_m.valid && extends_cycle(oper_m, change_m) &&
        containing_start(oper_m, change_m) < earliest;
    if (!refuse_m) begin
      pending_m = 1'b1;
      if (oper_m.valid && extends_cycle(oper_m, change_m)) extended++;
    end
    while (pending) begin
      @(posedge clk);
      if (++waited > CASE_LIMIT) $fatal(1, "%s: change never done", case_name);
    end
    repeat (2) @(posedge clk);
    if (refuse_m) begin
      refusals++;
      if (oper_base == TIME_W'(base)) begin
        errors++;
        $error("%s: change at %0d taken, refusal expected", case_name, change_m);
      end
    end else if (pending_m) begin
      errors++;
      $error("%s: change at %0d not taken", case_name, change_m);
    end
    changes++;
  endtask

  task automatic wait_until(input longint t);
    while (longint'(time_ns) < t) @(posedge clk);
  endtask

  function automatic longint next_start(list_t l, longint t);
    return t + l.cycle - modulo(t - l.base, l.cycle);
  endfunction

  // --------------------------------------------------------------------------
  // Cases
  // --------------------------------------------------------------------------
  // A change placed while the running cycle end is being compared: the
  // approval falls a set distance before a cycle start of a list of 753 ns
  // whose last entry the cycle end cuts.
  task automatic placement_near_cycle_start();
    static longint intvs[$] = '{290, 255, 270};
    case_name = "placement";
    for (int d = 0; d <= 40; d++) begin
      load_list(intvs, 753, 0);
      wait_until(next_start(oper_m, longint'(time_ns) + 100) - d);
      commit_list(longint'(time_ns) + 5000 + $urandom_range(0, 700));
    end
  endtask

  // Changes a few cycles ahead of a list of eight short entries whose
  // extension is three cycles, so that every change extends the cycle before
  // it, in turn at its placement and at the start of that cycle.
  task automatic extension_of_short_entries(input int count);
    longint intvs [$];
    longint cyc;
    longint ahead;
    if (!fast_time) case_name = "extension";
    for (int n = 0; n < count; n++) begin
      intvs = {};
      cyc   = 0;
      for (int i = 0; i < 8; i++) begin
        intvs.push_back($urandom_range(16, 18));
        cyc += intvs[i];
      end
      load_list(intvs, cyc, 3 * cyc);
      ahead = $urandom_range(320, 6 * cyc);
      commit_list(longint'(time_ns) + ahead);
      repeat ($urandom_range(0, 300)) @(posedge clk);
    end
  endtask

  // A third entry that starts 1 to 4 ns before the cycle end, so that a
  // sample can fall in it and the next one past the cycle end.
  task automatic cut_last_entry(input int count);
    longint intvs[$];
    longint cyc;
    longint cut;
    if (!fast_time) case_name = "cut entry";
    for (int n = 0; n < count; n++) begin
      cyc   = $urandom_range(700, 1300);
      cut   = $urandom_range(1, 4);
      intvs = {};
      intvs.push_back($urandom_range(16, cyc - cut - 16));
      intvs.push_back(cyc - cut - intvs[0]);
      intvs.push_back($urandom_range(16, 400));
      load_list(intvs, cyc, 0);
      commit_list(longint'(time_ns) + 2000);
      wait_until(change_m + 30 * cyc);
    end
  endtask

  // The first entry reaches the nominal end of a short cycle and a change
  // extends that cycle, decided at its start: the entry then ends on its own
  // interval, shortly after the nominal end.
  task automatic extended_first_entry(input int count);
    longint intvs[$];
    longint cyc;
    if (!fast_time) case_name = "extended first entry";
    for (int n = 0; n < count; n++) begin
      cyc   = $urandom_range(16, 24);
      intvs = {};
      intvs.push_back(cyc + $urandom_range(0, 6));
      intvs.push_back($urandom_range(16, 20));
      intvs.push_back($urandom_range(16, 20));
      load_list(intvs, cyc, 4 * cyc);
      commit_list(longint'(time_ns) + $urandom_range(400, 800));
      repeat ($urandom_range(0, 40)) @(posedge clk);
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  int case_totals[string];

  task automatic run_case(input string name);
    case_totals[name] = case_errors;
    case_errors = 0;
  endtask

  initial begin
    time_fs       = 64'd68_719_300_000_000_000;
    time_ns       = TIME_W'(time_fs / 1_000_000);
    rst_n         = 1'b0;
    commit        = 1'b0;
    admin_base    = '0;
    admin_cycle   = '0;
    admin_ext     = '0;
    admin_len     = '0;
    mem_req       = 1'b0;
    mem_write     = 1'b0;
    mem_idx       = '0;
    mem_wpayload  = '0;
    mem_winterval = '0;
    check_en      = 1'b0;
    errors        = 0;
    checked       = 0;
    cycles        = 0;
    fast_time     = 1'b0;
    changes       = 0;
    refusals      = 0;
    extended      = 0;
    case_errors   = 0;
    next_pay      = 8'h10;
    oper_m.valid  = 1'b0;
    pending_m     = 1'b0;
    hist          = '{default: 0};
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);
    repeat (3) @(posedge clk);
    check_en = 1'b1;

    placement_near_cycle_start();
    run_case("placement");
    extension_of_short_entries(300);
    run_case("extension");
    cut_last_entry(40);
    run_case("cut entry");
    extended_first_entry(200);
    run_case("extended first entry");

    // the same at the fastest time
    fast_time = 1'b1;
    case_name = "fast time";
    extension_of_short_entries(100);
    cut_last_entry(10);
    extended_first_entry(100);
    run_case("fast time");

    foreach (case_totals[name]) $display("  %-22s %0d errors", name, case_totals[name]);
    $display("%0d changes (%0d extended, %0d refused), %0d cycles checked, %0d errors", changes,
             extended, refusals, checked, errors);
    if (errors == 0 && extended > 400 && checked > 100_000) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
