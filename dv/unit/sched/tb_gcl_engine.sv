// ============================================================================
// tb_gcl_engine.sv : gate list engine testbench against a list model
// ============================================================================
`timescale 1ns / 1ps
module tb_gcl_engine;
  import rbt_pkg::*;

  localparam int unsigned LEN = 16;
  localparam int unsigned PAYLOAD_W = 8;
  localparam logic [PAYLOAD_W-1:0] IDLE_PAYLOAD = 8'hA5;
  localparam longint STEP_THRESH = 1000;
  localparam int WATCHDOG = 200_000;

  `include "gcl_engine_bench.svh"
  `include "gcl_time_unit.svh"
  `include "gcl_list_model.svh"
  `include "gcl_shown_check.svh"

  // --------------------------------------------------------------------------
  // Checker
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    take_sample();
    if (check_en && !restarting && rst_n && init_done) void'(check_shown(""));
    follow_swap();
  end

  // --------------------------------------------------------------------------
  // Driver tasks
  // --------------------------------------------------------------------------
  task automatic load_admin(input longint base, input longint cyc, input longint ext, input int n,
                            input logic [PAYLOAD_W-1:0] pays[], input longint intvs[]);
    admin_m.valid = 1'b1;
    admin_m.base  = base;
    admin_m.cycle = cyc;
    admin_m.ext   = ext;
    admin_m.len   = n;
    for (int i = 0; i < n; i++) begin
      admin_m.pay[i]  = pays[i];
      admin_m.intv[i] = intvs[i];
      write_entry(i, pays[i], intvs[i]);
    end
    @(negedge clk);
    admin_base  = base;
    admin_cycle = cyc;
    admin_ext   = ext;
    admin_len   = n;
  endtask

  task automatic do_commit(input bit in_future);
    longint t0;
    longint ct;
    while (copying) @(posedge clk);
    @(negedge clk);
    t0     = longint'(time_ns);
    commit = 1'b1;
    @(negedge clk);
    commit = 1'b0;
    while (!pending) @(posedge clk);
    ct = longint'(change_time);
    if (in_future) begin
      if (ct != admin_m.base) $error("change time %0d, expected base %0d", ct, admin_m.base);
    end else begin
      if ((ct - admin_m.base) % admin_m.cycle != 0 || ct < t0 || ct > t0 + admin_m.cycle + 10)
        $error("change time %0d not a cycle boundary after %0d", ct, t0);
    end
    change_m  = ct;
    pending_m = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    static logic   [PAYLOAD_W-1:0] p1       [] = '{8'h01, 8'h02, 8'h04};
    static longint                 i1       [] = '{300, 500, 120};
    static logic   [PAYLOAD_W-1:0] p2       [] = '{8'h10, 8'h20, 8'h40, 8'h80};
    static longint                 i2       [] = '{250, 250, 250, 250};
    static logic   [PAYLOAD_W-1:0] p3       [] = '{8'h03, 8'h0C};
    static longint                 i3       [] = '{700, 900};
    static logic   [PAYLOAD_W-1:0] p4       [] = '{8'h81, 8'h7E, 8'h55};
    static longint                 i4       [] = '{500, 500, 300};
    longint                        boundary;

    start_time(64'd1_000_000_000);
    clear_inputs();
    clear_lists();
    clear_checks();
    release_reset(5);
    check_en = 1'b1;

    // first list, base in the future
    load_admin(longint'(time_ns) + 3000, 1000, 0, 3, p1, i1);
    do_commit(1'b1);
    wait_ns(8000);

    // readback of the admin bank after the copy
    while (copying) @(posedge clk);
    mem_access(1'b0, BANK_ADMIN, 1, '0, 0);
    if (mem_rpayload !== 8'h02 || mem_rinterval !== 500)
      $error("admin readback %h %0d", mem_rpayload, mem_rinterval);
    mem_access(1'b0, BANK_OPER, 2, '0, 0);
    if (mem_rpayload !== 8'h04 || mem_rinterval !== 120)
      $error("oper readback %h %0d", mem_rpayload, mem_rinterval);

    // second list, base in the past, extension on the oper list of 0
    load_admin(100, 1000, 400, 4, p2, i2);
    do_commit(1'b0);
    wait_ns(6000);

    // third list, base in the past, the oper extension of 400 applies
    load_admin(37, 1600, 0, 2, p3, i3);
    do_commit(1'b0);
    wait_ns(6000);

    // an extended cycle reaches the entry past its nominal end
    load_admin(longint'(time_ns) + 2000, 1000, 800, 3, p4, i4);
    do_commit(1'b1);
    wait_ns(4000);
    boundary = longint'(time_ns) + 3000 - (longint'(time_ns) - oper_m.base) % 1000;
    load_admin(boundary + 300, 1600, 0, 2, p3, i3);
    do_commit(1'b1);
    wait_ns(6000);

    // time step forward mid-cycle
    step_to_ns = longint'(time_ns) + 123_457;
    step_req   = 1'b1;
    wait_ns(5000);

    // time step backward
    step_to_ns = longint'(time_ns) - 50_311;
    step_req   = 1'b1;
    wait_ns(5000);

    // steps onto 50 ns before an entry end and before the cycle end, both
    // of which pass while the list restarts
    step_to_ns = longint'(time_ns) + 20_000;
    step_to_ns += (oper_m.intv[0] - 50 - (step_to_ns - oper_m.base) % oper_m.cycle + oper_m.cycle)
        % oper_m.cycle;
    step_req = 1'b1;
    wait_ns(5000);
    step_to_ns = longint'(time_ns) - 20_000;
    step_to_ns += (oper_m.cycle - 50 - (step_to_ns - oper_m.base) % oper_m.cycle + oper_m.cycle)
        % oper_m.cycle;
    step_req = 1'b1;
    wait_ns(5000);

    // a change pending across a backward step keeps its time
    load_admin(longint'(time_ns) + 4000, 1000, 0, 3, p1, i1);
    do_commit(1'b1);
    wait_ns(1000);
    step_to_ns = longint'(time_ns) - 2000;
    step_req   = 1'b1;
    wait_ns(9000);

    if (step_count != steps_sent) begin
      errors++;
      $error("%0d steps declared, expected %0d", step_count, steps_sent);
    end
    $display("checked %0d cycles, %0d errors", checked, errors);
    if (errors == 0 && checked > 1000) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
