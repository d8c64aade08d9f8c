// ============================================================================
// tb_gcl_banks.sv : gate list bank reads under walker, scan and copy
// ============================================================================
`timescale 1ns / 1ps
module tb_gcl_banks;
  import rbt_pkg::*;

  localparam int unsigned LEN = 128;
  localparam int unsigned PAYLOAD_W = 10;
  localparam int unsigned IDX_W = $clog2(LEN);
  localparam int unsigned ENTRY_W = PAYLOAD_W + INTERVAL_W;
  localparam int BUSY_PERCENT = 75;
  localparam int NUM_ROUNDS = 4;
  localparam int OPS_PER_ROUND = 300;
  localparam int WATCHDOG = 400_000;

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  logic                   clk = 1'b0;
  logic                   rst_n;
  logic                   init;
  logic                   init_last;
  logic                   swap;
  logic                   copying;
  logic                   mem_req;
  logic                   mem_write;
  bank_e                  mem_bank;
  logic  [     IDX_W-1:0] mem_idx;
  logic  [ PAYLOAD_W-1:0] mem_wpayload;
  logic  [INTERVAL_W-1:0] mem_winterval;
  logic                   mem_ready;
  logic  [ PAYLOAD_W-1:0] mem_rpayload;
  logic  [INTERVAL_W-1:0] mem_rinterval;
  logic                   scan_rd;
  logic  [     IDX_W-1:0] scan_idx;
  logic  [ PAYLOAD_W-1:0] scan_payload;
  logic  [INTERVAL_W-1:0] scan_interval;
  logic                   walk_rd;
  logic  [     IDX_W-1:0] walk_idx;
  logic  [ PAYLOAD_W-1:0] oper_payload;
  logic  [INTERVAL_W-1:0] oper_interval;

  // Entry 0 shadows are not checked here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [ PAYLOAD_W-1:0] oper_first_payload;
  logic  [INTERVAL_W-1:0] oper_first_interval;
  logic  [ PAYLOAD_W-1:0] admin_first_payload;
  logic  [INTERVAL_W-1:0] admin_first_interval;
  /* verilator lint_on UNUSEDSIGNAL */

  always #1.0417 clk = ~clk;

  rbt_gcl_banks #(
      .LEN      (LEN),
      .PAYLOAD_W(PAYLOAD_W)
  ) dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_init                (init),
      .o_init_last           (init_last),
      .i_swap                (swap),
      .i_revert              (1'b0),
      .i_shown               (swap),
      .i_swap_waiting        (1'b0),
      .o_copying             (copying),
      .i_mem_req             (mem_req),
      .i_mem_write           (mem_write),
      .i_mem_bank            (mem_bank),
      .i_mem_idx             (mem_idx),
      .i_mem_wpayload        (mem_wpayload),
      .i_mem_winterval       (mem_winterval),
      .o_mem_ready           (mem_ready),
      .o_mem_rpayload        (mem_rpayload),
      .o_mem_rinterval       (mem_rinterval),
      .i_scan_rd             (scan_rd),
      .i_scan_idx            (scan_idx),
      .o_scan_payload        (scan_payload),
      .o_scan_interval       (scan_interval),
      .i_walk_rd             (walk_rd),
      .i_walk_idx            (walk_idx),
      .o_oper_payload        (oper_payload),
      .o_oper_interval       (oper_interval),
      .o_oper_first_payload  (oper_first_payload),
      .o_oper_first_interval (oper_first_interval),
      .o_admin_first_payload (admin_first_payload),
      .o_admin_first_interval(admin_first_interval)
  );

  // --------------------------------------------------------------------------
  // Own copy of both lists
  // --------------------------------------------------------------------------
  logic [ENTRY_W-1:0] oper_model      [LEN];
  logic [ENTRY_W-1:0] admin_model     [LEN];
  int                 errors = 0;
  int                 reads = 0;
  int                 walk_checks = 0;
  int                 scan_checks = 0;

  function automatic logic [ENTRY_W-1:0] random_entry();
    return {PAYLOAD_W'($urandom()), INTERVAL_W'($urandom())};
  endfunction

  // --------------------------------------------------------------------------
  // Walker and scan, busy most cycles
  // --------------------------------------------------------------------------
  // The sequence stops both around a swap, and the scan check waits while
  // the copy rewrites the admin bank or a register write is in flight.
  bit               background_on = 1'b0;
  bit               write_busy = 1'b0;
  logic             walk_rd_q = 1'b0;
  logic [IDX_W-1:0] walk_idx_q;
  logic             scan_rd_q = 1'b0;
  logic [IDX_W-1:0] scan_idx_q;
  logic             scan_valid_q = 1'b0;

  always @(posedge clk) begin
    if (walk_rd_q) begin
      walk_checks++;
      if ({oper_payload, oper_interval} !== oper_model[walk_idx_q]) begin
        $error("walker read of entry %0d: %h, expected %h", walk_idx_q, {
               oper_payload, oper_interval}, oper_model[walk_idx_q]);
        errors++;
      end
    end
    if (scan_rd_q && scan_valid_q && !copying && !write_busy) begin
      scan_checks++;
      if ({scan_payload, scan_interval} !== admin_model[scan_idx_q]) begin
        $error("scan read of entry %0d: %h, expected %h", scan_idx_q, {scan_payload, scan_interval
               }, admin_model[scan_idx_q]);
        errors++;
      end
    end

    walk_rd_q    = walk_rd;
    walk_idx_q   = walk_idx;
    scan_rd_q    = scan_rd;
    scan_idx_q   = scan_idx;
    scan_valid_q = !copying && !write_busy;

    walk_rd  <= background_on && ($urandom_range(0, 99) < BUSY_PERCENT);
    walk_idx <= IDX_W'($urandom());
    scan_rd  <= background_on && ($urandom_range(0, 99) < BUSY_PERCENT);
    scan_idx <= IDX_W'($urandom());
  end

  // --------------------------------------------------------------------------
  // Register access, request held until ready
  // --------------------------------------------------------------------------
  task automatic access (input bit write, input bank_e bank, input int idx,
                         input logic [ENTRY_W-1:0] wdata, output logic [ENTRY_W-1:0] rdata);
    @(posedge clk);
    mem_req       <= 1'b1;
    mem_write     <= write;
    mem_bank      <= bank;
    mem_idx       <= IDX_W'(idx);
    mem_wpayload  <= wdata[ENTRY_W-1:INTERVAL_W];
    mem_winterval <= wdata[INTERVAL_W-1:0];
    do @(posedge clk); while (!mem_ready);
    rdata = {mem_rpayload, mem_rinterval};
    mem_req   <= 1'b0;
    mem_write <= 1'b0;
  endtask

  task automatic write_admin(input int idx, input logic [ENTRY_W-1:0] value);
    logic [ENTRY_W-1:0] unused;
    write_busy = 1'b1;
    access (1'b1, BANK_ADMIN, idx, value, unused);
    admin_model[idx] = value;
    @(posedge clk);
    write_busy = 1'b0;
  endtask

  task automatic check_read(input bank_e bank, input int idx, input string tag);
    logic [ENTRY_W-1:0] value;
    logic [ENTRY_W-1:0] expected;
    access (1'b0, bank, idx, '0, value);
    expected = (bank == BANK_OPER) ? oper_model[idx] : admin_model[idx];
    reads++;
    if (value !== expected) begin
      $error("%s: %s entry %0d read %h, expected %h", tag, (bank == BANK_OPER) ? "oper" : "admin",
             idx, value, expected);
      errors++;
    end
  endtask

  // The admin list becomes the oper list and the copy refills the admin
  // bank from it, so both lists then hold the same entries.
  task automatic swap_lists();
    background_on = 1'b0;
    repeat (3) @(posedge clk);
    swap <= 1'b1;
    @(posedge clk);
    swap <= 1'b0;
    for (int i = 0; i < LEN; i++) oper_model[i] = admin_model[i];
    background_on = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    int seed;
    seed = 1;
    if ($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    rst_n         = 1'b0;
    init          = 1'b0;
    swap          = 1'b0;
    mem_req       = 1'b0;
    mem_write     = 1'b0;
    mem_bank      = BANK_OPER;
    mem_idx       = '0;
    mem_wpayload  = '0;
    mem_winterval = '0;
    walk_rd       = 1'b0;
    walk_idx      = '0;
    scan_rd       = 1'b0;
    scan_idx      = '0;
    for (int i = 0; i < LEN; i++) begin
      oper_model[i]  = '0;
      admin_model[i] = '0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // clear both banks
    @(posedge clk);
    init <= 1'b1;
    do @(posedge clk); while (!init_last);
    init <= 1'b0;
    @(posedge clk);

    // first list, made oper
    for (int i = 0; i < LEN; i++) write_admin(i, random_entry());
    swap_lists();

    for (int round = 0; round < NUM_ROUNDS; round++) begin
      string tag;
      tag = $sformatf("round %0d", round);

      // oper reads queue behind the copy
      for (int i = 0; i < 8; i++) check_read(BANK_OPER, $urandom_range(0, LEN - 1), tag);
      wait (!copying);
      @(posedge clk);

      // the next admin list differs from the oper list
      for (int i = 0; i < LEN; i++) write_admin(i, random_entry());

      for (int op = 0; op < OPS_PER_ROUND; op++) begin
        int idx;
        idx = $urandom_range(0, LEN - 1);
        unique case ($urandom_range(
            0, 4
        ))
          0: write_admin(idx, random_entry());
          1, 2: check_read(BANK_OPER, idx, tag);
          default: check_read(BANK_ADMIN, idx, tag);
        endcase
      end

      swap_lists();
    end

    background_on = 1'b0;
    repeat (4) @(posedge clk);
    $display("gcl banks: %0d register reads, %0d walker and %0d scan reads checked", reads,
             walk_checks, scan_checks);
    if (errors == 0 && reads > 0 && walk_checks > 0 && scan_checks > 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "TEST FAILED: cycle watchdog");
  end

endmodule
