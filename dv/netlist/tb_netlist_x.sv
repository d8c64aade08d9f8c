// ============================================================================
// tb_netlist_x.sv : synthesized netlist leaving reset from unknown state
// ============================================================================
`timescale 1ns / 1ps

module tb_netlist_x;

  // --------------------------------------------------------------------------
  // Sizes of the top-level ports
  // --------------------------------------------------------------------------
  localparam int PORTS = 8;
  localparam int CLASSES = 8;
  localparam int DATA_W = 64;
  localparam int KEEP_W = 8;
  localparam int TIME_W = 64;
  localparam int RESET_CYCLES = 16;
  localparam int WATCH_CYCLES = 1500;

  // --------------------------------------------------------------------------
  // Netlist
  // --------------------------------------------------------------------------
  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic [       TIME_W-1:0] time_ns = '0;
  logic [        PORTS-1:0] rx_tready;
  logic [        PORTS-1:0] txe_tvalid;
  logic [ PORTS*DATA_W-1:0] txe_tdata;
  logic [ PORTS*KEEP_W-1:0] txe_tkeep;
  logic [        PORTS-1:0] txe_tlast;
  logic [        PORTS-1:0] txe_tuser;
  logic [        PORTS-1:0] txp_tvalid;
  logic [ PORTS*DATA_W-1:0] txp_tdata;
  logic [ PORTS*KEEP_W-1:0] txp_tkeep;
  logic [        PORTS-1:0] txp_tlast;
  logic [        PORTS-1:0] txp_tuser;
  logic [        PORTS-1:0] mm_hold;
  logic [PORTS*CLASSES-1:0] gate_state;
  logic                     awready;
  logic                     wready;
  logic                     bvalid;
  logic [              1:0] bresp;
  logic                     arready;
  logic                     rvalid;
  logic [             31:0] rdata;
  logic [              1:0] rresp;
  logic                     irq;

  always #1 clk = ~clk;

  rbt_top dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_time_ns     (time_ns),
      .i_rx_tvalid   ('0),
      .o_rx_tready   (rx_tready),
      .i_rx_tdata    ('0),
      .i_rx_tkeep    ('0),
      .i_rx_tlast    ('0),
      .i_rx_tuser    ('0),
      .o_txe_tvalid  (txe_tvalid),
      .i_txe_tready  ('1),
      .o_txe_tdata   (txe_tdata),
      .o_txe_tkeep   (txe_tkeep),
      .o_txe_tlast   (txe_tlast),
      .o_txe_tuser   (txe_tuser),
      .o_txp_tvalid  (txp_tvalid),
      .i_txp_tready  ('1),
      .o_txp_tdata   (txp_tdata),
      .o_txp_tkeep   (txp_tkeep),
      .o_txp_tlast   (txp_tlast),
      .o_txp_tuser   (txp_tuser),
      .o_mm_hold     (mm_hold),
      .o_gate_state  (gate_state),
      .i_axil_awvalid(1'b0),
      .o_axil_awready(awready),
      .i_axil_awaddr ('0),
      .i_axil_wvalid (1'b0),
      .o_axil_wready (wready),
      .i_axil_wdata  ('0),
      .i_axil_wstrb  ('0),
      .o_axil_bvalid (bvalid),
      .i_axil_bready (1'b1),
      .o_axil_bresp  (bresp),
      .i_axil_arvalid(1'b0),
      .o_axil_arready(arready),
      .i_axil_araddr ('0),
      .o_axil_rvalid (rvalid),
      .i_axil_rready (1'b1),
      .o_axil_rdata  (rdata),
      .o_axil_rresp  (rresp),
      .o_irq         (irq)
  );

  // --------------------------------------------------------------------------
  // Control outputs
  // --------------------------------------------------------------------------
  // Handshakes, hold, gate states and the interrupt. Data, keep, last and
  // user are qualified by their valid and may stay unknown.
  logic [5*PORTS+PORTS*CLASSES+6-1:0] control;
  assign control = {
    rx_tready,
    txe_tvalid,
    txp_tvalid,
    mm_hold,
    gate_state,
    awready,
    wready,
    bvalid,
    arready,
    rvalid,
    irq
  };

  int unknown_cycles = 0;

  always @(posedge clk) time_ns <= time_ns + 64'd2;

  // --------------------------------------------------------------------------
  // Reset, then every cycle checked
  // --------------------------------------------------------------------------
  // The macros have no reset, and their models check that every enable is
  // known. Registers that drive the enables hold x until the first one or two
  // edges of the reset, so these checks start when the reset ends.
  initial begin
    $assertoff(0, dut);
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    $asserton(0, dut);
    for (int cycle = 0; cycle < WATCH_CYCLES; cycle++) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        unknown_cycles++;
        if (unknown_cycles <= 5) begin
          $display("cycle %0d after reset: control outputs unknown %b", cycle, control);
        end
      end
    end
    $display("%0d cycles watched after reset, %0d with an unknown control output", WATCH_CYCLES,
             unknown_cycles);
    if (unknown_cycles == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: control outputs unknown after reset");
    end
    $finish;
  end

endmodule
