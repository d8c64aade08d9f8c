// ============================================================================
// tb_gcl_edges.sv : gate list edges near changes and cut entries
// ============================================================================
`timescale 1ns / 1ps
module tb_gcl_edges;
  import rbt_pkg::*;

  localparam int unsigned LEN = 16;
  localparam int unsigned PAYLOAD_W = 8;
  localparam logic [PAYLOAD_W-1:0] IDLE_PAYLOAD = 8'hA5;
  localparam longint STEP_THRESH = 1000;
  localparam int WATCHDOG = 3_000_000;
  localparam int CASE_LIMIT = 40_000;

  `include "gcl_engine_bench.svh"
  `include "gcl_time_unit.svh"
  `include "gcl_list_model.svh"
  `include "gcl_shown_check.svh"

  // --------------------------------------------------------------------------
  // Checker
  // --------------------------------------------------------------------------
  string case_name;
  int    case_errors;

  always @(posedge clk) begin
    take_sample();
    if (check_en && rst_n && init_done) begin
      if (!check_shown({case_name, ": "})) case_errors++;
    end
    follow_swap();
  end

  // --------------------------------------------------------------------------
  // Driver tasks
  // --------------------------------------------------------------------------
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
    start_time(64'd68_719_300_000_000_000);
    clear_inputs();
    clear_lists();
    clear_checks();
    changes     = 0;
    refusals    = 0;
    extended    = 0;
    case_errors = 0;
    next_pay    = 8'h10;
    release_reset(5);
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
