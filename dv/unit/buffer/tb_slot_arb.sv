// ============================================================================
// tb_slot_arb.sv : slot arbiter grants against the buffer arbiter
// ============================================================================
`timescale 1ns / 1ps

module tb_slot_arb;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  // The write arbiter of the cell store serves the 8 port writers and takes
  // its slots in phase 0, the read arbiter serves the 16 readers in phase 1,
  // and the 10 Gb/s readers leave reset in the urgent tier.
  localparam int CYCLES = 200_000;
  localparam int WATCHDOG = CYCLES + 1_000;
  localparam int W_N = 8;
  localparam int R_N = 16;
  localparam logic [R_N-1:0] R_RST_URGENT = 16'h0303;

  // --------------------------------------------------------------------------
  // Clock and reset
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   slots = 0;
  int   contested = 0;

  always #1.0415 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  // Requests and next tiers are drawn every cycle, with runs of quiet and
  // crowded cycles and a reset now and then.
  logic [R_N-1:0] req;
  logic [R_N-1:0] urgent_nxt;
  logic [R_N-1:0] first_nxt;
  int             density;

  initial begin
    req        = '0;
    urgent_nxt = '0;
    first_nxt  = '0;
    density    = 50;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    while (cycle < CYCLES) begin
      @(posedge clk);
      if ($urandom_range(0, 499) == 0) density = $urandom_range(5, 95);
      for (int i = 0; i < R_N; i++) begin
        req[i]        <= ($urandom_range(0, 99) < density);
        urgent_nxt[i] <= ($urandom_range(0, 3) == 0);
        first_nxt[i]  <= ($urandom_range(0, 7) == 0);
      end
      if ($urandom_range(0, 19_999) == 0) begin
        rst_n <= 1'b0;
        repeat ($urandom_range(1, 3)) @(posedge clk);
        rst_n <= 1'b1;
      end
    end
    $display("slot_arb: %0d slots compared, %0d with more than one request", slots, contested);
    if (slots == 0) $fatal(1, "TEST FAILED: no slot compared");
    $display("TEST PASSED");
    $finish;
  end

  // --------------------------------------------------------------------------
  // Write and read arbiters beside the buffer arbiter
  // --------------------------------------------------------------------------
  for (genvar side = 0; side < 2; side++) begin : g_side
    localparam int N = (side == 0) ? W_N : R_N;
    localparam logic [N-1:0] RST_URGENT = (side == 0) ? '0 : R_RST_URGENT[N-1:0];
    localparam bit SLOT_PHASE = (side == 1);
    localparam int IDX_W = $clog2(N);

    logic             phase_r;
    logic [    N-1:0] urgent_r;
    logic [    N-1:0] first_r;
    logic             slot;
    logic             ref_valid;
    logic [    N-1:0] ref_grant;
    logic [IDX_W-1:0] ref_index;
    logic             dut_valid;
    logic [    N-1:0] dut_grant;
    logic [IDX_W-1:0] dut_index;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        phase_r  <= 1'b0;
        urgent_r <= RST_URGENT;
        first_r  <= '0;
      end else begin
        phase_r  <= !phase_r;
        urgent_r <= urgent_nxt[N-1:0];
        first_r  <= first_nxt[N-1:0];
      end
    end

    assign slot = (phase_r == SLOT_PHASE);

    rbt_buf_arb #(
        .N(N)
    ) u_ref (
        .i_clk   (clk),
        .i_rst_n (rst_n),
        .i_req   (req[N-1:0]),
        .i_urgent(urgent_r),
        .i_first (first_r),
        .i_accept(slot),
        .o_valid (ref_valid),
        .o_grant (ref_grant),
        .o_index (ref_index)
    );

    rbt_buf_slot_arb #(
        .N(N)
    ) u_dut (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .i_req       (req[N-1:0]),
        .i_urgent_nxt(rst_n ? urgent_nxt[N-1:0] : RST_URGENT),
        .i_first_nxt (rst_n ? first_nxt[N-1:0] : '0),
        .i_load      (!slot),
        .i_accept    (slot),
        .o_valid     (dut_valid),
        .o_grant     (dut_grant),
        .o_index     (dut_index)
    );

    always @(posedge clk) begin
      if (rst_n && slot) begin
        slots <= slots + 1;
        if ($countones(req[N-1:0]) > 1) contested <= contested + 1;
      end
    end

    // Properties
    a_same_grant :
    assert property (@(posedge clk) disable iff (!rst_n) slot |-> (dut_grant == ref_grant))
    else $fatal(1, "TEST FAILED: grant %h against %h at cycle %0d", dut_grant, ref_grant, cycle);

    a_same_index :
    assert property (@(posedge clk) disable iff (!rst_n) slot |-> (dut_index == ref_index))
    else $fatal(1, "TEST FAILED: index %0d against %0d at cycle %0d", dut_index, ref_index, cycle);

    a_same_valid :
    assert property (@(posedge clk) disable iff (!rst_n) dut_valid == ref_valid)
    else $fatal(1, "TEST FAILED: valid differs at cycle %0d", cycle);

    a_same_pointer :
    assert property (@(posedge clk) disable iff (!rst_n) u_dut.next_r == u_ref.next_r)
    else $fatal(1, "TEST FAILED: pointer differs at cycle %0d", cycle);
  end

endmodule
