// ============================================================================
// tb_gcl_short.sv : gate list restarts with short entries and steps
// ============================================================================
`timescale 1ns / 1ps
module tb_gcl_short;
  import rbt_pkg::*;

  localparam int unsigned LEN = 128;
  localparam int unsigned PAYLOAD_W = 8;
  localparam logic [PAYLOAD_W-1:0] IDLE_PAYLOAD = 8'hA5;
  localparam int WATCHDOG = 400_000;
  localparam int RESTART_LIMIT = 1000;
  localparam int MIN_INTERVAL_NS = 16;
  localparam int STEPS_PER_LIST = 8;
  localparam int FAR_STEPS_PER_LIST = 16;

  // Interface Specification, Time: TIME_STEP_THRESH at reset
  localparam int STEP_THRESH = 16;

  `include "gcl_engine_bench.svh"
  `include "gcl_time_unit.svh"
  `include "gcl_list_model.svh"
  `include "gcl_shown_check.svh"

  // --------------------------------------------------------------------------
  // Checker
  // --------------------------------------------------------------------------
  // A step closes the gates from its first sample, and the restart must end
  // within the limit for every list. The payload is checked only for lists
  // whose entries are at least the minimum interval.
  int restarts;
  int restart_max;
  int restart_age;
  bit full_check;
  bit step_seen;
  bit in_restart;

  always @(posedge clk) begin
    take_sample();
    if (check_en && rst_n && init_done) begin
      if (step_seen && !restarting) begin
        errors++;
        $error("gates not closed at the first sample after the step");
      end
      step_seen = time_step;
      if (time_step) begin
        in_restart  = 1'b1;
        restart_age = 0;
        restarts++;
      end else if (in_restart) begin
        restart_age++;
      end
      if (in_restart && !restarting && restart_age > 2) begin
        in_restart = 1'b0;
        if (restart_age > restart_max) restart_max = restart_age;
      end
      if (in_restart && restart_age > RESTART_LIMIT) begin
        errors++;
        $error("restart still running %0d cycles after the step", restart_age);
        in_restart = 1'b0;
      end
      if (full_check && !in_restart && !restarting) void'(check_shown(""));
    end
    follow_swap();
  end

  // --------------------------------------------------------------------------
  // Driver tasks
  // --------------------------------------------------------------------------
  // Entries of one to six cycles (2.083 to 12.5 ns), as whole ns.
  function automatic longint cycles_ns(int n);
    return (longint'(n) * CYCLE_FS + 500_000) / 1_000_000;
  endfunction

  typedef enum {
    KIND_RISING,
    KIND_ONE,
    KIND_RANDOM,
    KIND_MINIMUM,
    KIND_ABOVE,
    KIND_FAR
  } kind_e;

  task automatic load_list(input int n, input kind_e kind);
    longint sum;
    sum = 0;
    admin_m.valid = 1'b1;
    admin_m.len = n;
    for (int i = 0; i < n; i++) begin
      case (kind)
        KIND_RISING:  admin_m.intv[i] = cycles_ns(1 + i % 6);
        KIND_ONE:     admin_m.intv[i] = cycles_ns(1);
        KIND_RANDOM:  admin_m.intv[i] = cycles_ns($urandom_range(1, 6));
        KIND_MINIMUM: admin_m.intv[i] = MIN_INTERVAL_NS;
        KIND_FAR:     admin_m.intv[i] = $urandom_range(MIN_INTERVAL_NS, 40);
        default:      admin_m.intv[i] = $urandom_range(MIN_INTERVAL_NS, 3 * MIN_INTERVAL_NS);
      endcase
      admin_m.pay[i] = PAYLOAD_W'($urandom_range(0, 255));
      if (i > 0 && admin_m.pay[i] == admin_m.pay[i-1]) admin_m.pay[i] = ~admin_m.pay[i];
      sum += admin_m.intv[i];
      write_entry(i, admin_m.pay[i], admin_m.intv[i]);
    end
    admin_m.cycle = sum;
    // The base lies ahead, so the change happens exactly at it.
    admin_m.base  = longint'(time_ns) + longint'($urandom_range(3000, 4000));
    @(negedge clk);
    admin_base  = admin_m.base;
    admin_cycle = admin_m.cycle;
    admin_len   = NUM_W'(n);
  endtask

  task automatic do_commit();
    while (copying || pending) @(posedge clk);
    @(negedge clk);
    commit = 1'b1;
    @(negedge clk);
    commit = 1'b0;
    while (!pending) @(posedge clk);
    change_m  = longint'(change_time);
    pending_m = 1'b1;
    while (pending) @(posedge clk);
  endtask

  task automatic step_by(input longint delta);
    step_to_ns = longint'(time_ns) + delta;
    step_req   = 1'b1;
    @(posedge clk);
    wait_ns(3000);
  endtask

  task automatic far_step_by(input longint delta);
    far_ns  = delta;
    far_req = 1'b1;
    @(posedge clk);
    wait_ns(3000);
  endtask

  // Forward steps of a few hundred ns that pass many entries
  task automatic run_far_steps(input int n);
    full_check = 1'b0;
    load_list(n, KIND_FAR);
    do_commit();
    full_check = 1'b1;
    wait_ns(2000);
    for (int s = 0; s < FAR_STEPS_PER_LIST; s++) far_step_by(longint'($urandom_range(100, 950)));
  endtask

  task automatic run_list(input int n, input kind_e kind);
    bit compliant;
    compliant  = (kind == KIND_MINIMUM || kind == KIND_ABOVE || kind == KIND_FAR);
    full_check = full_check && compliant;
    load_list(n, kind);
    do_commit();
    full_check = compliant;
    wait_ns(2000);
    for (int s = 0; s < STEPS_PER_LIST; s++) begin
      if (s % 2 == 0) step_by(longint'($urandom_range(1_001, 2_000_000)));
      else step_by(-longint'($urandom_range(1, 1_000_000)));
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    start_time(64'd10_000_000_000_000);
    clear_inputs();
    clear_lists();
    clear_checks();
    full_check  = 1'b0;
    step_seen   = 1'b0;
    restarts    = 0;
    restart_max = 0;
    in_restart  = 1'b0;
    release_reset(5);
    check_en = 1'b1;

    // one to six cycles in turn, every entry of one cycle, random lengths
    run_list(6, KIND_RISING);
    run_list(12, KIND_RISING);
    run_list(16, KIND_ONE);
    run_list(LEN, KIND_ONE);
    run_list(40, KIND_RANDOM);
    run_list(LEN, KIND_RANDOM);

    // at and above the minimum interval, every cycle checked
    run_list(3, KIND_MINIMUM);
    run_list(LEN, KIND_MINIMUM);
    run_list(20, KIND_ABOVE);
    run_list(LEN, KIND_ABOVE);

    // steps of 100 to 950 ns through a list of 40 entries of 16 to 40 ns
    run_far_steps(40);
    run_far_steps(40);

    if (step_count != steps_sent + far_sent) begin
      errors++;
      $error("%0d steps declared, expected %0d", step_count, steps_sent + far_sent);
    end
    $display(
        "checked %0d cycles, %0d restarts (%0d steps, %0d far steps), longest %0d cycles, %0d errors",
        checked, restarts, steps_sent, far_sent, restart_max, errors);
    if (errors == 0 && checked > 10000 && restarts == steps_sent + far_sent)
      $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
