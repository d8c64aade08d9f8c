// ============================================================================
// tb_gcl_engine.sv : gate list engine testbench against a list model
// ============================================================================
`timescale 1ns / 1ps
module tb_gcl_engine;
  import rbt_pkg::*;

  localparam int unsigned LEN = 16;
  localparam int unsigned PAYLOAD_W = 8;
  localparam int unsigned IDX_W = $clog2(LEN);
  localparam int unsigned NUM_W = $clog2(LEN + 1);
  localparam longint CYCLE_FS = 2_083_333;
  localparam int WATCHDOG = 200_000;

  logic                   clk = 1'b0;
  logic                   rst_n;
  logic  [    TIME_W-1:0] time_ns;
  logic                   time_step;
  logic  [    TIME_W-1:0] admin_base;
  logic  [INTERVAL_W-1:0] admin_cycle;
  logic  [INTERVAL_W-1:0] admin_ext;
  logic  [     NUM_W-1:0] admin_len;
  logic                   commit;
  logic                   mem_req;
  logic                   mem_write;
  bank_e                  mem_bank;
  logic  [     IDX_W-1:0] mem_idx;
  logic  [ PAYLOAD_W-1:0] mem_wpayload;
  logic  [INTERVAL_W-1:0] mem_winterval;
  logic                   mem_ready;
  logic  [ PAYLOAD_W-1:0] mem_rpayload;
  logic  [INTERVAL_W-1:0] mem_rinterval;
  logic  [ PAYLOAD_W-1:0] scan_payload;
  logic  [INTERVAL_W-1:0] scan_interval;
  logic                   init_done;
  logic  [ PAYLOAD_W-1:0] payload;
  logic  [     IDX_W-1:0] entry_idx;
  logic                   entry_start;
  logic                   running;
  logic                   restarting;
  logic                   computing;
  logic                   pending;
  logic  [    TIME_W-1:0] change_time;
  logic                   swap;
  logic                   copying;
  logic  [    TIME_W-1:0] oper_base;
  logic  [INTERVAL_W-1:0] oper_cycle;
  logic  [INTERVAL_W-1:0] oper_ext;
  logic  [     NUM_W-1:0] oper_len;
  logic                   entry_end_valid;
  logic  [    TIME_W-1:0] entry_end;
  logic                   cycle_end_valid;
  logic  [    TIME_W-1:0] cycle_end;
  logic                   cycle_end_swap;
  logic  [    TIME_W-1:0] time_sampled;
  logic  [          31:0] step_count;

  always #1.0417 clk = ~clk;

  // The step comes from the scheduler time base, so that it meets the
  // engine's own compare of the first sample after the step.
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
      .i_idle_payload   (8'hA5),
      .i_commit         (commit),
      .i_mem_req        (mem_req),
      .i_mem_write      (mem_write),
      .i_mem_bank       (mem_bank),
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
  // Time model
  // --------------------------------------------------------------------------
  longint unsigned time_fs;
  longint unsigned step_to_ns;
  bit              step_req;
  int              steps_m;
  longint unsigned hist       [4];
  int              cycles;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog expired");
    if (step_req) begin
      time_fs  = step_to_ns * 1_000_000;
      step_req = 1'b0;
      steps_m++;
    end else begin
      time_fs = time_fs + CYCLE_FS;
    end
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
  longint boundary;

  function automatic logic [PAYLOAD_W-1:0] list_state(list_t l, longint t);
    longint pos;
    longint acc;
    pos = (t - l.base) % l.cycle;
    if (pos < 0) pos += l.cycle;
    acc = 0;
    for (int i = 0; i < l.len; i++) begin
      acc += l.intv[i];
      if (pos < acc || i == l.len - 1) return l.pay[i];
    end
    return l.pay[l.len-1];
  endfunction

  // An extended cycle has no modulo, so its entries run on past the nominal
  // cycle end and the last one holds.
  function automatic logic [PAYLOAD_W-1:0] extended_state(list_t l, longint start, longint t);
    longint acc;
    acc = 0;
    for (int i = 0; i < l.len; i++) begin
      acc += l.intv[i];
      if (t - start < acc) return l.pay[i];
    end
    return l.pay[l.len-1];
  endfunction

  // The cycle before the change is extended when the change falls less than
  // the extension after the next cycle boundary.
  function automatic logic [PAYLOAD_W-1:0] expect_at(longint t);
    longint boundary;
    longint pos;
    if (pending_m && t >= change_m) return list_state(admin_m, t);
    if (!oper_m.valid) return 8'hA5;
    if (pending_m) begin
      pos = (change_m - oper_m.base) % oper_m.cycle;
      if (pos < 0) pos += oper_m.cycle;
      boundary = change_m - pos;
      if (pos != 0 && pos < oper_m.ext && t >= boundary - oper_m.cycle)
        return extended_state(oper_m, boundary - oper_m.cycle, t);
    end
    return list_state(oper_m, t);
  endfunction

  // --------------------------------------------------------------------------
  // Checker
  // --------------------------------------------------------------------------
  int errors;
  int checked;
  bit check_en;
  logic [PAYLOAD_W-1:0] exp1;
  logic [PAYLOAD_W-1:0] exp2;

  always @(posedge clk) begin
    hist[3] = hist[2];
    hist[2] = hist[1];
    hist[1] = hist[0];
    hist[0] = time_ns;
    if (check_en && !restarting && rst_n && init_done) begin
      exp1 = expect_at(longint'(hist[1]));
      exp2 = expect_at(longint'(hist[2]));
      if (payload !== exp1 && payload !== exp2) begin
        errors++;
        if (errors < 10) $error("t=%0d payload %h expected %h or %h", hist[1], payload, exp1, exp2);
      end
      checked++;
    end
    if (swap && pending_m) begin
      oper_m    = admin_m;
      oper_m.valid = 1'b1;
      pending_m = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Driver tasks
  // --------------------------------------------------------------------------
  task automatic mem_access(input bit write, input bank_e bank, input int idx,
                            input logic [PAYLOAD_W-1:0] pay, input int intv);
    @(negedge clk);
    mem_req       = 1'b1;
    mem_write     = write;
    mem_bank      = bank;
    mem_idx       = IDX_W'(idx);
    mem_wpayload  = pay;
    mem_winterval = intv;
    do @(posedge clk); while (!mem_ready);
    @(negedge clk);
    mem_req = 1'b0;
  endtask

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
      mem_access(1'b1, BANK_ADMIN, i, pays[i], int'(intvs[i]));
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

  task automatic wait_ns(input longint ns);
    longint t_end;
    t_end = longint'(time_ns) + ns;
    while (longint'(time_ns) < t_end) @(posedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    static logic   [PAYLOAD_W-1:0] p1[] = '{8'h01, 8'h02, 8'h04};
    static longint                 i1[] = '{300, 500, 120};
    static logic   [PAYLOAD_W-1:0] p2[] = '{8'h10, 8'h20, 8'h40, 8'h80};
    static longint                 i2[] = '{250, 250, 250, 250};
    static logic   [PAYLOAD_W-1:0] p3[] = '{8'h03, 8'h0C};
    static longint                 i3[] = '{700, 900};
    static logic   [PAYLOAD_W-1:0] p4[] = '{8'h81, 8'h7E, 8'h55};
    static longint                 i4[] = '{500, 500, 300};

    time_fs      = 64'd1_000_000_000;
    time_ns      = 1000;
    step_req     = 1'b0;
    steps_m      = 0;
    rst_n        = 1'b0;
    commit       = 1'b0;
    mem_req      = 1'b0;
    mem_write    = 1'b0;
    mem_bank     = BANK_ADMIN;
    mem_idx      = '0;
    check_en     = 1'b0;
    errors       = 0;
    cycles       = 0;
    oper_m.valid = 1'b0;
    pending_m    = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);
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

    if (step_count != steps_m) begin
      errors++;
      $error("%0d steps declared, expected %0d", step_count, steps_m);
    end
    $display("checked %0d cycles, %0d errors", checked, errors);
    if (errors == 0 && checked > 1000) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
