// ============================================================================
// tb_psfp_row.sv : filter row of a frame taken at its START
// ============================================================================
`timescale 1ns / 1ps

module tb_psfp_row;
  import rbt_pkg::*;

  localparam int WATCHDOG = 20000;
  localparam logic [15:0] A_FILTER = 16'h0000;
  localparam int CFG_ENABLE = 32'h0000_0001;
  localparam int CFG_BLOCK = 32'h0002_0000;
  localparam int CFG_BLOCKED = 32'h0004_0000;

  // --------------------------------------------------------------------------
  // Clock, reset and unit
  // --------------------------------------------------------------------------
  logic                clk = 1'b0;
  logic                rst_n = 1'b0;
  logic   [TIME_W-1:0] time_ns = 64'd1_000_000;
  longint              cycle = 0;
  int                  errors = 0;

  always #1.0415 clk = ~clk;

  always @(posedge clk) begin
    cycle   <= cycle + 1;
    time_ns <= time_ns + 2;
    if (cycle > WATCHDOG) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
  end

  // The scheduler time base registers the sample and flags a step one cycle
  // after the sample that the unit compares.
  logic [TIME_W-1:0] time_sched;
  logic              step_sched;

  always @(posedge clk) begin
    time_sched <= time_ns;
    step_sched <= 1'b0;
  end

  logic     evt_valid = 1'b0;
  evt_t     evt = '0;
  logic     out_valid;
  evt_t     out_evt;
  logic     init_done;
  cfg_req_t cfg_req = '0;
  cfg_rsp_t cfg_rsp;
  logic     irq_gate;

  rbt_psfp u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_time_raw (time_ns),
      .i_time_ns  (time_sched),
      .i_time_step(step_sched),
      .i_evt_valid(evt_valid),
      .i_evt      (evt),
      .o_evt_valid(out_valid),
      .o_evt      (out_evt),
      .o_init_done(init_done),
      .i_cfg_req  (cfg_req),
      .o_cfg_rsp  (cfg_rsp),
      .o_irq_gate (irq_gate)
  );

  // --------------------------------------------------------------------------
  // Register access and events
  // --------------------------------------------------------------------------
  task automatic access (input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                         output logic [31:0] rdata);
    cfg_req.valid = 1'b1;
    cfg_req.write = write;
    cfg_req.addr  = addr;
    cfg_req.wdata = wdata;
    do @(posedge clk); while (!cfg_rsp.ready);
    rdata = cfg_rsp.rdata;
    if (cfg_rsp.err) begin
      $error("access to %h answered SLVERR", addr);
      errors++;
    end
    #0.2;
    cfg_req = '0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    access (1'b1, addr, wdata, rdata);
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] rdata);
    access (1'b0, addr, '0, rdata);
  endtask

  evt_t seen_q[$];

  always @(posedge clk) begin
    if (rst_n && out_valid) seen_q.push_back(out_evt);
  end

  task automatic send(input evt_kind_e kind, input int port, input int f, input int length);
    evt        = '0;
    evt.kind   = kind;
    evt.port   = PORT_W'(port);
    evt.hit    = 1'b1;
    evt.handle = HANDLE_W'(f);
    evt.length = LEN_W'(length);
    evt_valid  = 1'b1;
    @(posedge clk);
    #0.2;
    evt_valid = 1'b0;
  endtask

  // END of a frame whose row was changed after its START left for filtering
  task automatic frame_across_write(input int port, input int f, input logic [15:0] addr,
                                    input logic [31:0] wdata, input int length,
                                    input drop_e want_drop, input string what);
    seen_q.delete();
    send(EVT_START, port, f, 0);
    repeat (20) @(posedge clk);
    #0.2;
    wr(addr, wdata);
    send(EVT_END, port, f, length);
    repeat (20) @(posedge clk);
    #0.2;
    if (seen_q.size() != 2) begin
      $error("%s: %0d events out, expected 2", what, seen_q.size());
      errors++;
    end else if (seen_q[1].drop != want_drop) begin
      $error("%s: END drop %0d, expected %0d", what, seen_q[1].drop, want_drop);
      errors++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    logic [31:0] data;
    repeat (5) @(posedge clk);
    #0.2;
    rst_n = 1'b1;
    wait (init_done);
    @(posedge clk);
    #0.2;

    // MAX_SDU lowered and raised while a frame is in progress
    wr(A_FILTER + 16'd400 * 32 + 16'h04, 32'd500);
    wr(A_FILTER + 16'd400 * 32, CFG_ENABLE);
    frame_across_write(2, 400, A_FILTER + 16'd400 * 32 + 16'h04, 32'd0, 800, DROP_SDU,
                       "MAX_SDU removed after START");
    frame_across_write(2, 400, A_FILTER + 16'd400 * 32 + 16'h04, 32'd500, 800, DROP_NONE,
                       "MAX_SDU set after START");

    // BLOCK_OVERSIZE and the blocked flag cleared while an oversize frame runs
    wr(A_FILTER + 16'd401 * 32 + 16'h04, 32'd500);
    wr(A_FILTER + 16'd401 * 32, CFG_ENABLE | CFG_BLOCK);
    frame_across_write(3, 401, A_FILTER + 16'd401 * 32, CFG_ENABLE, 800, DROP_SDU,
                       "BLOCK_OVERSIZE cleared after START");
    rd(A_FILTER + 16'd401 * 32, data);
    if ((data & CFG_BLOCKED) == 0) begin
      $error("filter 401 not blocked by an END whose START row had BLOCK_OVERSIZE");
      errors++;
    end

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  end

endmodule
