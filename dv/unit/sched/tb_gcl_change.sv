// ============================================================================
// tb_gcl_change.sv : gate list changes with a base in the past
// ============================================================================
`timescale 1ns / 1ps
module tb_gcl_change;
  import rbt_pkg::*;

  localparam int unsigned LEN = 16;
  localparam int unsigned PAYLOAD_W = 8;
  localparam logic [PAYLOAD_W-1:0] IDLE_PAYLOAD = 8'hA5;
  localparam longint STEP_THRESH = 1000;
  localparam int WATCHDOG = 4_000_000;
  localparam int CASE_LIMIT = 2_000;

  // List Change: the change time is the first cycle start at or after the
  // approval time plus this lead.
  localparam longint CHANGE_LEAD_NS = 256;

  // List Change: LIST_STATUS bit 3 follows the approval time by at most this
  // many cycles.
  localparam int VALID_CYCLES = 74;

  // Bases run back over this many cycles of each list.
  localparam int PAST_CYCLES = 4;

  `include "gcl_engine_bench.svh"
  `include "gcl_time_unit.svh"
  `include "gcl_list_model.svh"
  `include "gcl_shown_check.svh"

  // First of base + n x cycle, n >= 0, at or after the approval time plus
  // the lead
  function automatic longint expected_change(longint base, longint cycle, longint approved);
    longint due;
    due = approved + CHANGE_LEAD_NS;
    if (base >= due) return base;
    return base + (due - base + cycle - 1) / cycle * cycle;
  endfunction

  // --------------------------------------------------------------------------
  // Checker
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    take_sample();
    if (check_en && rst_n && init_done) void'(check_shown(""));
  end

  // Cycles from the commit, whose cycle samples the approval time, to the
  // first cycle with the change pending
  int   commit_at;
  int   valid_late;
  int   valid_max;
  logic pending_q;

  always @(posedge clk) begin
    if (commit) commit_at = cycles;
    if (rst_n && pending && !pending_q) begin
      if (cycles - commit_at > valid_max) valid_max = cycles - commit_at;
      if (cycles - commit_at > VALID_CYCLES) begin
        valid_late++;
        if (valid_late < 5)
          $error(
              "change time valid %0d cycles after the approval, at most %0d expected",
              cycles - commit_at,
              VALID_CYCLES
          );
      end
    end
    pending_q = pending;
  end

  // --------------------------------------------------------------------------
  // Driver tasks
  // --------------------------------------------------------------------------
  typedef enum {
    LIST_SHORT,
    LIST_LONG
  } list_e;

  // Two payload sets in turn, every state distinct, so that a late or early
  // swap shows at the gates.
  bit flip;

  task automatic load_list(input list_e kind);
    logic [PAYLOAD_W-1:0] first;
    while (copying || pending || computing) @(posedge clk);
    flip  = !flip;
    first = flip ? 8'h10 : 8'h40;
    if (kind == LIST_SHORT) begin
      admin_m.len     = 3;
      admin_m.intv[0] = 16;
      admin_m.intv[1] = 16;
      admin_m.intv[2] = 16;
    end else begin
      admin_m.len     = 2;
      admin_m.intv[0] = 100;
      admin_m.intv[1] = 300;
    end
    admin_m.cycle = 0;
    for (int i = 0; i < admin_m.len; i++) begin
      admin_m.pay[i] = first + PAYLOAD_W'(i + 1);
      admin_m.cycle += admin_m.intv[i];
      write_entry(i, admin_m.pay[i], admin_m.intv[i]);
    end
    admin_m.valid = 1'b1;
  endtask

  // Change time classes, by where the first cycle start at or after the
  // approval lies against the lead
  int near;
  int far;
  int ahead;
  int cases;
  longint known_min;

  // Commits with the base this far before the time of the approval, which
  // is the time sampled in the commit cycle, and follows the change through
  // its first edges.
  task automatic change_case(input list_e kind, input longint distance);
    longint approved;
    longint first_start;
    longint expected;
    int     waited;
    load_list(kind);
    while (copying || pending || computing) @(posedge clk);

    @(negedge clk);
    approved     = longint'(time_ns);
    admin_m.base = approved - distance;
    expected     = expected_change(admin_m.base, admin_m.cycle, approved);
    first_start  = expected_change(admin_m.base, admin_m.cycle, approved - CHANGE_LEAD_NS);
    if (distance < 0) ahead++;
    else if (first_start < approved + CHANGE_LEAD_NS) near++;
    else far++;
    admin_base  = admin_m.base;
    admin_cycle = INTERVAL_W'(admin_m.cycle);
    admin_len   = NUM_W'(admin_m.len);
    change_m    = expected;
    pending_m   = 1'b1;
    commit      = 1'b1;
    @(negedge clk);
    commit = 1'b0;

    waited = 0;
    while (!pending) begin
      @(posedge clk);
      waited++;
      if (waited > CASE_LIMIT) $fatal(1, "change never pending");
    end
    if (longint'(change_time) != expected) begin
      errors++;
      if (errors < 20)
        $error(
            "base %0d ns before approval at %0d, cycle %0d: change time %0d, expected %0d",
            distance,
            approved,
            admin_m.cycle,
            change_time,
            expected
        );
    end
    if (longint'(change_time) - longint'(time_ns) < known_min)
      known_min = longint'(change_time) - longint'(time_ns);

    // swap, then the first edges of the new list
    while (longint'(time_ns) < expected + admin_m.cycle + 20) begin
      @(posedge clk);
      waited++;
      if (waited > CASE_LIMIT) $fatal(1, "change never done");
    end
    if (pending) begin
      errors++;
      $error("change at %0d still pending at %0d", expected, time_ns);
    end
    oper_m    = admin_m;
    pending_m = 1'b0;
    cases++;
  endtask

  task automatic reset_engine();
    check_en = 1'b0;
    pulse_reset(5);
    clear_lists();
    repeat (3) @(posedge clk);
    check_en = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  longint idle_distances[] = '{0, 1, 2, 47, 48, 49, 100, 150, 160, 255, 256, 257, 399, 400, 1000};

  initial begin
    start_time(64'd10_000_000_000_000);
    clear_inputs();
    clear_lists();
    clear_checks();
    flip       = 1'b0;
    near       = 0;
    far        = 0;
    ahead      = 0;
    cases      = 0;
    known_min  = 1 << 30;
    commit_at  = 0;
    valid_late = 0;
    valid_max  = 0;
    pending_q  = 1'b0;

    // first change with no list running
    foreach (idle_distances[i]) begin
      reset_engine();
      change_case(LIST_SHORT, idle_distances[i]);
      reset_engine();
      change_case(LIST_LONG, idle_distances[i]);
    end

    // every distance over several cycles of a running list
    for (longint d = 0; d <= PAST_CYCLES * 48; d++) change_case(LIST_SHORT, d);
    for (longint d = 0; d <= PAST_CYCLES * 400; d++) change_case(LIST_LONG, d);

    // bases ahead, but within the lead
    for (longint d = -1; d >= -300; d--) change_case(LIST_LONG, d);

    $display("%0d changes (%0d first start within the lead, %0d beyond, %0d base ahead)", cases,
             near, far, ahead);
    $display("change time valid at most %0d cycles after approval and then at least %0d ns ahead",
             valid_max, known_min);
    $display("%0d cycles checked", checked);
    $display("%0d errors", errors);
    if (errors == 0 && valid_late == 0 && near > 100 && far > 100 && known_min > 0)
      $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
