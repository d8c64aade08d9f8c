// ============================================================================
// tb_gcl_extend.sv : extended cycle of a change close to its approval
// ============================================================================
`timescale 1ns / 1ps
module tb_gcl_extend;
  import rbt_pkg::*;

  localparam int unsigned LEN = 16;
  localparam int unsigned PAYLOAD_W = 8;
  localparam logic [PAYLOAD_W-1:0] IDLE_PAYLOAD = 8'hA5;
  localparam longint STEP_THRESH = 1000;
  localparam int WATCHDOG = 2_000_000;

  // List Change: the earliest change time lies this far after the approval
  // time, and an extension needs the cycle end it moves to lie there or later.
  localparam longint CHANGE_LEAD_NS = 256;

  // Every list: two entries that fill a cycle of 1,000 ns, extension 300 ns
  localparam longint CYCLE_NS = 1000;
  localparam longint EXT_NS = 300;
  localparam longint FIRST_NS = 400;

  `include "gcl_engine_bench.svh"
  `include "gcl_time_unit.svh"

  // --------------------------------------------------------------------------
  // List model
  // --------------------------------------------------------------------------
  // Each list has two entries of distinct states. An accepted change extends
  // the cycle that would start at ext_from_m, and its last entry holds until
  // the change time.
  typedef struct {
    bit                   valid;
    longint               base;
    logic [PAYLOAD_W-1:0] pay[2];
  } list_t;

  list_t  oper_m;
  list_t  admin_m;
  longint change_m;
  longint ext_from_m;
  bit     pending_m;

  function automatic logic [PAYLOAD_W-1:0] list_state(list_t l, longint t);
    longint pos;
    pos = (t - l.base) % CYCLE_NS;
    if (pos < 0) pos += CYCLE_NS;
    return (pos < FIRST_NS) ? l.pay[0] : l.pay[1];
  endfunction

  function automatic logic [PAYLOAD_W-1:0] expect_at(longint t);
    if (pending_m && t >= change_m) return list_state(admin_m, t);
    if (!oper_m.valid) return IDLE_PAYLOAD;
    if (pending_m && t >= ext_from_m) return oper_m.pay[1];
    return list_state(oper_m, t);
  endfunction

  `include "gcl_shown_check.svh"

  // --------------------------------------------------------------------------
  // Checker
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    take_sample();
    if (check_en && rst_n && init_done) void'(check_shown(""));
  end

  int refusals;

  always @(posedge clk) begin
    if (rst_n && refused) refusals++;
  end

  // --------------------------------------------------------------------------
  // Driver tasks
  // --------------------------------------------------------------------------
  logic [PAYLOAD_W-1:0] next_pay = 8'h10;

  task automatic load_list();
    while (copying || pending || computing) @(posedge clk);
    for (int i = 0; i < 2; i++) begin
      admin_m.pay[i] = next_pay;
      next_pay += 8'h11;
    end
    write_entry(0, admin_m.pay[0], FIRST_NS);
    write_entry(1, admin_m.pay[1], CYCLE_NS - FIRST_NS);
  endtask

  task automatic do_commit(input longint base);
    @(negedge clk);
    admin_base = TIME_W'(base);
    commit = 1'b1;
    @(negedge clk);
    commit = 1'b0;
  endtask

  // Commits so that a cycle end lies lead_ns after the approval time and the
  // change gap_ns after that cycle end, and checks the outcome against the
  // rule, taking the earliest change time that the engine reports.
  longint commit_delay;

  task automatic change_case(input longint lead_ns, input longint gap_ns);
    longint now;
    longint cycle_end_ns;
    longint approve_ns;
    longint earliest;
    longint refusals_before;
    bit     expect_refuse;
    bit     seen_refuse;

    load_list();
    now = longint'(time_ns);
    cycle_end_ns = oper_m.base + ((now - oper_m.base) / CYCLE_NS + 2) * CYCLE_NS;
    approve_ns = cycle_end_ns - lead_ns;
    while (longint'(time_ns) + commit_delay < approve_ns) @(posedge clk);

    refusals_before = refusals;
    do_commit(cycle_end_ns + gap_ns);
    while (computing && !pending) @(posedge clk);
    earliest = longint'(change_min);
    expect_refuse = (gap_ns > 0) && (gap_ns < EXT_NS) && (cycle_end_ns < earliest);

    // The model takes the change once its outcome is known, which is long
    // before the cycle end that the outcome decides.
    if (!expect_refuse) begin
      change_m     = cycle_end_ns + gap_ns;
      admin_m.base = change_m;
      ext_from_m   = (gap_ns < EXT_NS) ? cycle_end_ns : change_m;
      pending_m    = 1'b1;
    end
    repeat (20) @(posedge clk);
    seen_refuse = (refusals != refusals_before);
    $display("  lead %0d ns, change %0d ns after the cycle end: cycle end %0s T + 256, %0s",
             lead_ns, gap_ns, (cycle_end_ns < earliest) ? "before" : "at or after",
             seen_refuse ? "refused" : "accepted");
    if (seen_refuse != expect_refuse) begin
      errors++;
      $error("refusal %0d, expected %0d (cycle end %0d, earliest change time %0d)", seen_refuse,
             expect_refuse, cycle_end_ns, earliest);
    end
    if (seen_refuse && pending) begin
      errors++;
      $error("change still pending after its refusal");
    end

    if (!seen_refuse) begin
      while (!swap) @(posedge clk);
      if (longint'(time_ns) < change_m) begin
        errors++;
        $error("swap at %0d, before the change time %0d", time_ns, change_m);
      end
      repeat (4) @(posedge clk);
      oper_m.base = change_m;
      oper_m.pay  = admin_m.pay;
      pending_m   = 1'b0;
    end
    repeat (400) @(posedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    start_time(64'd5_000_000_000_000);
    clear_inputs();
    clear_checks();
    admin_cycle  = INTERVAL_W'(CYCLE_NS);
    admin_ext    = INTERVAL_W'(EXT_NS);
    admin_len    = NUM_W'(2);
    refusals     = 0;
    oper_m.valid = 1'b0;
    pending_m    = 1'b0;
    release_reset(4);
    check_en = 1'b1;

    // first list, far ahead, also measures the delay from the commit to the
    // approval time
    $display("[%0d] first list", cycles);
    load_list();
    begin
      longint committed;
      committed = longint'(time_ns);
      do_commit(committed + 20_000);
      while (!pending) @(posedge clk);
      commit_delay = longint'(change_min) - CHANGE_LEAD_NS - committed;
      $display("  approval time %0d ns after the commit", commit_delay);
      change_m     = committed + 20_000;
      admin_m.base = change_m;
      ext_from_m   = change_m;
      pending_m    = 1'b1;
      while (!swap) @(posedge clk);
      repeat (4) @(posedge clk);
      oper_m.valid = 1'b1;
      oper_m.base  = change_m;
      oper_m.pay   = admin_m.pay;
      pending_m    = 1'b0;
    end

    // Cycle end at the earliest change time and around it, with the change
    // inside the extension, then outside it, then far from the approval.
    $display("[%0d] changes near the approval", cycles);
    begin
      static longint leads[$] = '{256, 257, 258, 255, 254, 240, 200, 100, 300, 600};
      foreach (leads[i]) begin
        change_case(leads[i], 200);
      end
      change_case(100, 400);
      change_case(100, 299);
      change_case(256, 299);
      change_case(255, 299);
    end

    check_en = 1'b0;
    $display("cycles %0d, gate checks %0d, refusals %0d, errors %0d", cycles, checked, refusals,
             errors);
    if (errors == 0 && checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
