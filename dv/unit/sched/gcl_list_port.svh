// ============================================================================
// gcl_list_port.svh : clock, time base and gate list port signals
// ============================================================================
// Included in the module body after LEN, PAYLOAD_W and STEP_THRESH.

  localparam int unsigned IDX_W = $clog2(LEN);
  localparam int unsigned NUM_W = $clog2(LEN + 1);
  localparam longint CYCLE_FS = 2_083_333;

  logic                   clk = 1'b0;
  logic                   rst_n;
  logic  [    TIME_W-1:0] time_ns;
  logic                   time_step;
  logic  [          31:0] step_count;

  // list port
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

  // list status
  logic                   init_done;
  logic                   restarting;
  logic  [    TIME_W-1:0] change_time;
  logic                   swap;
  logic                   copying;

  // Outputs that not every testbench reads.
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [ PAYLOAD_W-1:0] mem_rpayload;
  logic  [INTERVAL_W-1:0] mem_rinterval;
  logic                   running;
  logic  [    TIME_W-1:0] change_min;
  logic                   refused;
  logic  [    TIME_W-1:0] oper_base;
  logic  [INTERVAL_W-1:0] oper_cycle;
  logic  [INTERVAL_W-1:0] oper_ext;
  logic  [     NUM_W-1:0] oper_len;
  logic  [     IDX_W-1:0] entry_idx;
  logic  [    TIME_W-1:0] time_sampled;
  /* verilator lint_on UNUSEDSIGNAL */

  always #1.0417 clk = ~clk;

  // The step comes from the scheduler time base, so that it meets the
  // list's own compare of the first sample after the step.
  rbt_sched_time u_time (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_time_ns    (time_ns),
      .i_step_thresh(32'(STEP_THRESH)),
      .o_time_ns    (time_sampled),
      .o_time_step  (time_step),
      .o_step_count (step_count)
  );

  // --------------------------------------------------------------------------
  // Port tasks
  // --------------------------------------------------------------------------
  // reset asserted, no request
  function automatic void clear_inputs();
    rst_n         = 1'b0;
    commit        = 1'b0;
    admin_base    = '0;
    admin_cycle   = '0;
    admin_ext     = '0;
    admin_len     = '0;
    mem_req       = 1'b0;
    mem_write     = 1'b0;
    mem_bank      = BANK_ADMIN;
    mem_idx       = '0;
    mem_wpayload  = '0;
    mem_winterval = '0;
  endfunction

  task automatic release_reset(input int held);
    repeat (held) @(posedge clk);
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);
  endtask

  // reset asserted again for held cycles
  task automatic pulse_reset(input int held);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (held) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);
  endtask

  task automatic mem_access(input bit write, input bank_e bank, input int idx,
                            input logic [PAYLOAD_W-1:0] pay, input longint intv);
    @(negedge clk);
    mem_req       = 1'b1;
    mem_write     = write;
    mem_bank      = bank;
    mem_idx       = IDX_W'(idx);
    mem_wpayload  = pay;
    mem_winterval = INTERVAL_W'(intv);
    do @(posedge clk); while (!mem_ready);
    @(negedge clk);
    mem_req = 1'b0;
  endtask

  task automatic write_entry(input int idx, input logic [PAYLOAD_W-1:0] pay, input longint intv);
    mem_access(1'b1, BANK_ADMIN, idx, pay, intv);
  endtask

  task automatic wait_until(input longint t);
    while (longint'(time_ns) < t) @(posedge clk);
  endtask

  task automatic wait_ns(input longint ns);
    wait_until(longint'(time_ns) + ns);
  endtask
