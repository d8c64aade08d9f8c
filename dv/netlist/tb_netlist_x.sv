// ============================================================================
// tb_netlist_x.sv : synthesized netlist leaving reset from unknown state
// ============================================================================
`timescale 1ns / 1ps

module tb_netlist_x;

  // --------------------------------------------------------------------------
  // Sizes and limits
  // --------------------------------------------------------------------------
  localparam int PORTS = 8;
  localparam int CLASSES = 8;
  localparam int DATA_W = 64;
  localparam int KEEP_W = 8;
  localparam int TIME_W = 64;
  localparam int RESET_CYCLES = 16;
  localparam int INIT_LIMIT = 2048;
  localparam int WATCH_CYCLES = 1000;
  localparam int READ_LIMIT = 256;
  localparam int TAIL_CYCLES = 16;
  localparam int REPORT_LIMIT = 5;

  localparam logic [31:0] STATUS_ADDR = 32'h0000_000C;
  localparam int STATUS_INIT_DONE = 0;

  // --------------------------------------------------------------------------
  // Netlist
  // --------------------------------------------------------------------------
  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic [       TIME_W-1:0] time_ns = '0;
  logic                     arvalid = 1'b0;
  logic [             31:0] araddr = '0;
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

  always @(posedge clk) time_ns <= time_ns + 64'd2;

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
      .i_axil_arvalid(arvalid),
      .o_axil_arready(arready),
      .i_axil_araddr (araddr),
      .o_axil_rvalid (rvalid),
      .i_axil_rready (1'b1),
      .o_axil_rdata  (rdata),
      .o_axil_rresp  (rresp),
      .o_irq         (irq)
  );

  // --------------------------------------------------------------------------
  // Control outputs
  // --------------------------------------------------------------------------
  // Handshakes, hold, gate states and the interrupt must be known in every
  // cycle. Data, keep, last, user and responses must be known while their
  // valid is asserted.
  logic [4*PORTS+PORTS*CLASSES+6-1:0] control;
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

  function automatic logic payload_unknown();
    logic unknown = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      if (txe_tvalid[port] === 1'b1) begin
        unknown |= $isunknown(
            {
              txe_tdata[port*DATA_W+:DATA_W],
              txe_tkeep[port*KEEP_W+:KEEP_W],
              txe_tlast[port],
              txe_tuser[port]
            }
        );
      end
      if (txp_tvalid[port] === 1'b1) begin
        unknown |= $isunknown(
            {
              txp_tdata[port*DATA_W+:DATA_W],
              txp_tkeep[port*KEEP_W+:KEEP_W],
              txp_tlast[port],
              txp_tuser[port]
            }
        );
      end
    end
    if (bvalid === 1'b1) unknown |= $isunknown(bresp);
    if (rvalid === 1'b1) unknown |= $isunknown({rdata, rresp});
    return unknown;
  endfunction

  // --------------------------------------------------------------------------
  // Checker
  // --------------------------------------------------------------------------
  // Outputs are sampled at the falling edge, from the first cycle after the
  // reset ends.
  bit watching = 1'b0;
  int cycle = 0;
  int unknown_cycles = 0;

  always @(negedge clk) begin
    if (watching) begin
      if ($isunknown(control) || payload_unknown()) begin
        unknown_cycles++;
        if (unknown_cycles <= REPORT_LIMIT) begin
          $display("cycle %0d after reset: unknown output, control %b", cycle, control);
        end
      end
      cycle++;
    end
  end

  // --------------------------------------------------------------------------
  // Reset, initialization and one register read
  // --------------------------------------------------------------------------
  // The macros have no reset, and their models check that every enable is
  // known. Registers that drive the enables hold x until the first one or two
  // edges of the reset, so these checks start when the reset ends.
  string failure = "";
  int init_cycles = -1;
  logic [31:0] status;
  bit accepted = 1'b0;
  bit answered = 1'b0;

  initial begin
    $assertoff(0, dut);
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    $asserton(0, dut);
    watching = 1'b1;

    // initialization ends with every receive port ready
    for (int wait_cycle = 0; wait_cycle <= INIT_LIMIT; wait_cycle++) begin
      @(negedge clk);
      if (rx_tready === '1) begin
        init_cycles = wait_cycle;
        break;
      end
    end
    if (init_cycles < 0) begin
      failure = $sformatf("initialization not done %0d cycles after reset", INIT_LIMIT);
    end else begin
      $display("initialization done %0d cycles after reset", init_cycles);
    end

    // idle after initialization
    repeat (WATCH_CYCLES) @(negedge clk);

    // STATUS read
    // The handshake is judged a quarter cycle before the rising edge, once the
    // ready has settled on the valid.
    if (failure == "") begin
      arvalid = 1'b1;
      araddr  = STATUS_ADDR;
      for (int wait_cycle = 0; wait_cycle < READ_LIMIT && !answered; wait_cycle++) begin
        #0.5;
        accepted = arvalid && arready === 1'b1;
        @(negedge clk);
        if (accepted) arvalid = 1'b0;
        if (rvalid === 1'b1) begin
          answered = 1'b1;
          status   = rdata;
        end
      end
      if (!answered) begin
        failure = "STATUS read not answered";
      end else if (status[STATUS_INIT_DONE] !== 1'b1) begin
        failure = $sformatf("STATUS reads %h after initialization", status);
      end else begin
        $display("STATUS reads %h", status);
      end
      repeat (TAIL_CYCLES) @(negedge clk);
    end

    $display("%0d cycles watched after reset, %0d with an unknown output", cycle, unknown_cycles);
    if (failure == "" && unknown_cycles != 0) failure = "outputs unknown after reset";
    if (failure == "") begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %s", failure);
    end
    $finish;
  end

endmodule
