// ============================================================================
// tb_gcl_change.sv : gate list changes with a base in the past
// ============================================================================
`timescale 1ns / 1ps
module tb_gcl_change;
  import rbt_pkg::*;

  localparam int unsigned LEN = 16;
  localparam int unsigned PAYLOAD_W = 8;
  localparam int unsigned IDX_W = $clog2(LEN);
  localparam int unsigned NUM_W = $clog2(LEN + 1);
  localparam longint CYCLE_FS = 2_083_333;
  localparam int WATCHDOG = 4_000_000;
  localparam int CASE_LIMIT = 2_000;
  localparam logic [PAYLOAD_W-1:0] IDLE_PAYLOAD = 8'hA5;

  // List Change: the change time is the first cycle start at or after the
  // approval time plus this lead.
  localparam longint CHANGE_LEAD_NS = 256;

  // List Change: LIST_STATUS bit 3 follows the approval time by at most this
  // many cycles.
  localparam int VALID_CYCLES = 74;

  // Bases run back over this many cycles of each list.
  localparam int PAST_CYCLES = 4;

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
  logic                  computing;
  logic                  pending;
  logic [    TIME_W-1:0] change_time;
  logic                  copying;

  // Outputs the checks do not use.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ PAYLOAD_W-1:0] mem_rpayload;
  logic [INTERVAL_W-1:0] mem_rinterval;
  logic [ PAYLOAD_W-1:0] scan_payload;
  logic [INTERVAL_W-1:0] scan_interval;
  logic                  swap;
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
      .i_admin_ext      ('0),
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

  // With no extension the running cycle is cut short at the change.
  function automatic logic [PAYLOAD_W-1:0] expect_at(longint t);
    if (pending_m && t >= change_m) return list_state(admin_m, t);
    if (!oper_m.valid) return IDLE_PAYLOAD;
    return list_state(oper_m, t);
  endfunction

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
    @(negedge clk);
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n        = 1'b1;
    oper_m.valid = 1'b0;
    pending_m    = 1'b0;
    while (!init_done) @(posedge clk);
    repeat (3) @(posedge clk);
    check_en = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  longint idle_distances[] = '{0, 1, 2, 47, 48, 49, 100, 150, 160, 255, 256, 257, 399, 400, 1000};

  initial begin
    time_fs       = 64'd10_000_000_000_000;
    time_ns       = 10_000_000;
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
    check_en      = 1'b0;
    errors        = 0;
    checked       = 0;
    cycles        = 0;
    flip          = 1'b0;
    near          = 0;
    far           = 0;
    ahead         = 0;
    cases         = 0;
    known_min     = 1 << 30;
    commit_at     = 0;
    valid_late    = 0;
    valid_max     = 0;
    pending_q     = 1'b0;
    hist          = '{default: 0};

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
