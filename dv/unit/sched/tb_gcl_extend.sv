// ============================================================================
// tb_gcl_extend.sv : extended cycle of a change close to its approval
// ============================================================================
`timescale 1ns / 1ps
module tb_gcl_extend;
  import rbt_pkg::*;

  localparam int unsigned LEN = 16;
  localparam int unsigned PAYLOAD_W = 8;
  localparam int unsigned IDX_W = $clog2(LEN);
  localparam int unsigned NUM_W = $clog2(LEN + 1);
  localparam longint CYCLE_FS = 2_083_333;
  localparam int WATCHDOG = 2_000_000;
  localparam logic [PAYLOAD_W-1:0] IDLE_PAYLOAD = 8'hA5;

  // List Change: the earliest change time lies this far after the approval
  // time, and an extension needs the cycle end it moves to lie there or later.
  localparam longint CHANGE_LEAD_NS = 256;

  // Every list: two entries that fill a cycle of 1,000 ns, extension 300 ns
  localparam longint CYCLE_NS = 1000;
  localparam longint EXT_NS = 300;
  localparam longint FIRST_NS = 400;

  logic                  clk = 1'b0;
  logic                  rst_n;
  logic [    TIME_W-1:0] time_ns;
  logic                  time_step;
  logic [    TIME_W-1:0] admin_base;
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
      .i_admin_cycle    (INTERVAL_W'(CYCLE_NS)),
      .i_admin_ext      (INTERVAL_W'(EXT_NS)),
      .i_admin_len      (NUM_W'(2)),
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
  longint unsigned time_fs;
  int              cycles;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog expired");
    time_fs = time_fs + CYCLE_FS;
    time_ns <= time_fs / 1_000_000;
  end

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

  // --------------------------------------------------------------------------
  // Checker
  // --------------------------------------------------------------------------
  // The state shown changes in the first or second cycle whose sampled time
  // is at or after the edge, so it must equal the state at one of the two
  // samples before.
  int                              errors;
  int                              checked;
  bit                              check_en;
  longint unsigned                 hist     [3];
  logic            [PAYLOAD_W-1:0] exp1;
  logic            [PAYLOAD_W-1:0] exp2;

  always @(posedge clk) begin
    hist[2] = hist[1];
    hist[1] = hist[0];
    hist[0] = time_ns;
    if (check_en && rst_n && init_done) begin
      exp1 = expect_at(longint'(hist[1]));
      exp2 = expect_at(longint'(hist[2]));
      if (payload !== exp1 && payload !== exp2) begin
        errors++;
        if (errors < 20)
          $error(
              "t=%0d payload %h expected %h or %h (change at %0d)",
              hist[1],
              payload,
              exp1,
              exp2,
              change_m
          );
      end
      checked++;
    end
  end

  int refusals;

  always @(posedge clk) begin
    if (rst_n && refused) refusals++;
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
    rst_n         = 1'b0;
    commit        = 1'b0;
    admin_base    = '0;
    mem_req       = 1'b0;
    mem_write     = 1'b0;
    mem_idx       = '0;
    mem_wpayload  = '0;
    mem_winterval = '0;
    time_fs       = 64'd5_000_000_000_000;
    time_ns       = TIME_W'(time_fs / 1_000_000);
    cycles        = 0;
    errors        = 0;
    checked       = 0;
    check_en      = 1'b0;
    refusals      = 0;
    oper_m.valid  = 1'b0;
    pending_m     = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);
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
