// ============================================================================
// tb_gcl_short.sv : gate list restarts with short entries and steps
// ============================================================================
`timescale 1ns / 1ps
module tb_gcl_short;
  import rbt_pkg::*;

  localparam int unsigned LEN = 128;
  localparam int unsigned PAYLOAD_W = 8;
  localparam int unsigned IDX_W = $clog2(LEN);
  localparam int unsigned NUM_W = $clog2(LEN + 1);
  localparam longint CYCLE_FS = 2_083_333;
  localparam int WATCHDOG = 400_000;
  localparam int RESTART_LIMIT = 1000;
  localparam int MIN_INTERVAL_NS = 16;
  localparam int STEPS_PER_LIST = 8;
  localparam int FAR_STEPS_PER_LIST = 16;

  // Interface Specification, Time: TIME_STEP_THRESH at reset
  localparam int STEP_THRESH = 16;

  logic                  clk = 1'b0;
  logic                  rst_n;
  logic [    TIME_W-1:0] time_ns;
  logic                  time_step;
  logic [    TIME_W-1:0] admin_base;
  logic [INTERVAL_W-1:0] admin_cycle;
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
  logic                  restarting;
  logic                  pending;
  logic [    TIME_W-1:0] change_time;
  logic                  swap;
  logic                  copying;
  logic [          31:0] step_count;

  // Outputs the checks do not use.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ PAYLOAD_W-1:0] mem_rpayload;
  logic [INTERVAL_W-1:0] mem_rinterval;
  logic [ PAYLOAD_W-1:0] scan_payload;
  logic [INTERVAL_W-1:0] scan_interval;
  logic [     IDX_W-1:0] entry_idx;
  logic                  entry_start;
  logic                  running;
  logic                  computing;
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
  /* verilator lint_on UNUSEDSIGNAL */

  always #1.0417 clk = ~clk;

  rbt_sched_time u_time (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_time_ns    (time_ns),
      .i_step_thresh(32'(STEP_THRESH)),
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
      .i_admin_ext      ('0),
      .i_admin_len      (admin_len),
      .i_idle_payload   (8'hA5),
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
  longint unsigned step_to_ns;
  bit              step_req;
  int              steps_sent;
  longint unsigned far_ns;
  bit              far_req;
  int              far_sent;
  int              cycles;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog expired");
    if (step_req) begin
      time_fs  = step_to_ns * 1_000_000;
      step_req = 1'b0;
      steps_sent++;
    end else if (far_req) begin
      time_fs = time_fs + far_ns * 1_000_000;
      far_req = 1'b0;
      far_sent++;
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
    int                   len;
    logic [PAYLOAD_W-1:0] pay[LEN];
    longint               intv[LEN];
  } list_t;

  list_t  oper_m;
  list_t  admin_m;
  longint change_m;
  bit     pending_m;

  // Entry i starts at the sum of the intervals before it, and the last entry
  // holds to the cycle end.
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

  function automatic logic [PAYLOAD_W-1:0] expect_at(longint t);
    if (pending_m && t >= change_m) return list_state(admin_m, t);
    if (!oper_m.valid) return 8'hA5;
    return list_state(oper_m, t);
  endfunction

  // --------------------------------------------------------------------------
  // Checker
  // --------------------------------------------------------------------------
  // The state shown changes in the first or second cycle whose sampled time
  // is at or after the edge, so it must equal the state at one of the two
  // samples before. That holds for lists whose entries are at least the
  // minimum interval. A step closes the gates from its first sample, and
  // the restart must end within the limit for every list.
  int                              errors;
  int                              checked;
  int                              restarts;
  int                              restart_max;
  int                              restart_age;
  bit                              check_en;
  bit                              full_check;
  bit                              step_seen;
  bit                              in_restart;
  longint unsigned                 hist        [3];
  logic            [PAYLOAD_W-1:0] exp1;
  logic            [PAYLOAD_W-1:0] exp2;

  always @(posedge clk) begin
    hist[2] = hist[1];
    hist[1] = hist[0];
    hist[0] = time_ns;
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
      if (full_check && !in_restart && !restarting) begin
        exp1 = expect_at(longint'(hist[1]));
        exp2 = expect_at(longint'(hist[2]));
        if (payload !== exp1 && payload !== exp2) begin
          errors++;
          if (errors < 20)
            $error("t=%0d payload %h expected %h or %h", hist[1], payload, exp1, exp2);
        end
        checked++;
      end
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
  task automatic write_entry(input int idx, input logic [PAYLOAD_W-1:0] pay, input int intv);
    @(negedge clk);
    mem_req       = 1'b1;
    mem_write     = 1'b1;
    mem_idx       = IDX_W'(idx);
    mem_wpayload  = pay;
    mem_winterval = intv;
    do @(posedge clk); while (!mem_ready);
    @(negedge clk);
    mem_req = 1'b0;
  endtask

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
      write_entry(i, admin_m.pay[i], int'(admin_m.intv[i]));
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

  task automatic wait_ns(input longint ns);
    longint t_end;
    t_end = longint'(time_ns) + ns;
    while (longint'(time_ns) < t_end) @(posedge clk);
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
    time_fs      = 64'd10_000_000_000_000;
    time_ns      = 10_000_000;
    step_req     = 1'b0;
    steps_sent   = 0;
    far_req      = 1'b0;
    far_sent     = 0;
    rst_n        = 1'b0;
    commit       = 1'b0;
    mem_req      = 1'b0;
    mem_write    = 1'b0;
    mem_idx      = '0;
    check_en     = 1'b0;
    full_check   = 1'b0;
    step_seen    = 1'b0;
    errors       = 0;
    checked      = 0;
    restarts     = 0;
    restart_max  = 0;
    in_restart   = 1'b0;
    cycles       = 0;
    oper_m.valid = 1'b0;
    pending_m    = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);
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
