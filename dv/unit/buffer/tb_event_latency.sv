// ============================================================================
// tb_event_latency.sv : event pipeline latency through the whole bridge
// ============================================================================
`timescale 1ns / 1ps

module tb_event_latency;
  import rbt_pkg::*;

  // --------------------------------------------------------------------------
  // Targets of the event pipeline (Microarchitecture, Event Pipeline)
  // --------------------------------------------------------------------------
  localparam int TO_ENQUEUE = 6;
  localparam int TO_HEAD = 10;
  localparam int WATCHDOG = 40000;

  localparam logic [31:0] A_PORT_CFG = 32'h0001_0000;
  localparam int SRC = 0;
  localparam int DST = 1;
  localparam int TCLASS = 7;
  localparam int QUEUE = DST * NUM_CLASSES + TCLASS;

  // --------------------------------------------------------------------------
  // Clock, reset, time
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

  // --------------------------------------------------------------------------
  // Bridge
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0]                  rx_tvalid;
  logic [NUM_PORTS-1:0]                  rx_tready;
  logic [NUM_PORTS-1:0][     AXIS_W-1:0] rx_tdata;
  logic [NUM_PORTS-1:0][     KEEP_W-1:0] rx_tkeep;
  logic [NUM_PORTS-1:0]                  rx_tlast;
  logic [NUM_PORTS-1:0]                  rx_tuser;
  logic [NUM_PORTS-1:0]                  txe_tvalid;
  logic [NUM_PORTS-1:0][     AXIS_W-1:0] txe_tdata;
  logic [NUM_PORTS-1:0][     KEEP_W-1:0] txe_tkeep;
  logic [NUM_PORTS-1:0]                  txe_tlast;
  logic [NUM_PORTS-1:0]                  txe_tuser;
  logic [NUM_PORTS-1:0]                  txp_tvalid;
  logic [NUM_PORTS-1:0][     AXIS_W-1:0] txp_tdata;
  logic [NUM_PORTS-1:0][     KEEP_W-1:0] txp_tkeep;
  logic [NUM_PORTS-1:0]                  txp_tlast;
  logic [NUM_PORTS-1:0]                  txp_tuser;
  logic [NUM_PORTS-1:0]                  mm_hold;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] gate_state;
  logic                                  awvalid = 1'b0;
  logic                                  awready;
  logic [         31:0]                  awaddr = '0;
  logic                                  wvalid = 1'b0;
  logic                                  wready;
  logic [         31:0]                  wdata = '0;
  logic                                  bvalid;
  logic                                  bready = 1'b0;
  logic [          1:0]                  bresp;
  logic                                  arvalid = 1'b0;
  logic                                  arready;
  logic                                  rvalid;
  logic [         31:0]                  rdata;
  logic [          1:0]                  rresp;
  logic                                  irq;
  logic [NUM_PORTS-1:0]                  tx_ready;
  int                                    tx_credit      [NUM_PORTS];

  rbt_top u_top (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_time_ns     (time_ns),
      .i_rx_tvalid   (rx_tvalid),
      .o_rx_tready   (rx_tready),
      .i_rx_tdata    (rx_tdata),
      .i_rx_tkeep    (rx_tkeep),
      .i_rx_tlast    (rx_tlast),
      .i_rx_tuser    (rx_tuser),
      .o_txe_tvalid  (txe_tvalid),
      .i_txe_tready  (tx_ready),
      .o_txe_tdata   (txe_tdata),
      .o_txe_tkeep   (txe_tkeep),
      .o_txe_tlast   (txe_tlast),
      .o_txe_tuser   (txe_tuser),
      .o_txp_tvalid  (txp_tvalid),
      .i_txp_tready  (tx_ready),
      .o_txp_tdata   (txp_tdata),
      .o_txp_tkeep   (txp_tkeep),
      .o_txp_tlast   (txp_tlast),
      .o_txp_tuser   (txp_tuser),
      .o_mm_hold     (mm_hold),
      .o_gate_state  (gate_state),
      .i_axil_awvalid(awvalid),
      .o_axil_awready(awready),
      .i_axil_awaddr (awaddr),
      .i_axil_wvalid (wvalid),
      .o_axil_wready (wready),
      .i_axil_wdata  (wdata),
      .i_axil_wstrb  (4'hF),
      .o_axil_bvalid (bvalid),
      .i_axil_bready (bready),
      .o_axil_bresp  (bresp),
      .i_axil_arvalid(arvalid),
      .o_axil_arready(arready),
      .i_axil_araddr ('0),
      .o_axil_rvalid (rvalid),
      .i_axil_rready (1'b1),
      .o_axil_rdata  (rdata),
      .o_axil_rresp  (rresp),
      .o_irq         (irq)
  );

  // --------------------------------------------------------------------------
  // Transmit MACs at line rate, one beat per 6.4 ns or 64 ns
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      int beat_cost;
      beat_cost = (p < NUM_FAST_PORTS) ? 3072 : 30720;
      if (!rst_n) begin
        tx_credit[p] <= 0;
      end else if ((txe_tvalid[p] || txp_tvalid[p]) && tx_ready[p]) begin
        tx_credit[p] <= tx_credit[p] + 1000 - beat_cost;
      end else if (tx_credit[p] < beat_cost) begin
        tx_credit[p] <= tx_credit[p] + 1000;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++)
    tx_ready[p] = (tx_credit[p] >= ((p < NUM_FAST_PORTS) ? 3072 : 30720) - 1000);
  end

  // --------------------------------------------------------------------------
  // Register write
  // --------------------------------------------------------------------------
  task automatic axil_write(input logic [31:0] addr, input logic [31:0] data);
    bit aw_done;
    bit w_done;
    aw_done = 0;
    w_done  = 0;
    @(posedge clk);
    awvalid <= 1'b1;
    awaddr  <= addr;
    wvalid  <= 1'b1;
    wdata   <= data;
    bready  <= 1'b1;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (awvalid && awready) begin
        aw_done = 1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        w_done = 1;
        wvalid <= 1'b0;
      end
    end
    while (!bvalid) @(posedge clk);
    if (bresp != 2'b00) begin
      $error("write of %h answered %0d", addr, bresp);
      errors++;
    end
    @(posedge clk);
    bready <= 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Receive MAC at 10 Gb/s: a beat every 6.4 ns on average
  // --------------------------------------------------------------------------
  task automatic send_frame(input int port, input int length, input int index);
    byte    frame [];
    int     beats;
    longint start;
    frame = new[length];
    foreach (frame[i]) frame[i] = byte'(i * 7 + index);
    // DA, SA, VLAN tag with PCP 7 and VID 100, EtherType
    frame[0] = 8'h02;
    frame[1] = 8'h00;
    frame[2] = 8'h00;
    frame[3] = 8'h00;
    frame[4] = 8'h09;
    frame[5] = byte'(index);
    frame[6] = 8'h02;
    frame[7] = 8'h00;
    frame[8] = 8'h00;
    frame[9] = 8'h00;
    frame[10] = byte'(port);
    frame[11] = 8'h50;
    frame[12] = 8'h81;
    frame[13] = 8'h00;
    frame[14] = 8'hE0;
    frame[15] = 8'h64;
    frame[16] = 8'h08;
    frame[17] = 8'h00;
    beats = (length + KEEP_W - 1) / KEEP_W;
    start = cycle;
    for (int b = 0; b < beats; b++) begin
      while (cycle < start + (longint'(b) * 3072) / 1000) @(posedge clk);
      rx_tvalid[port] <= 1'b1;
      for (int k = 0; k < KEEP_W; k++) begin
        rx_tdata[port][8*k+:8] <= (b * KEEP_W + k < length) ? frame[b*KEEP_W+k] : 8'h00;
        rx_tkeep[port][k] <= (b * KEEP_W + k < length);
      end
      rx_tlast[port] <= (b == beats - 1);
      @(posedge clk);
      while (!rx_tready[port]) @(posedge clk);
      rx_tvalid[port] <= 1'b0;
      rx_tlast[port]  <= 1'b0;
    end
  endtask

  // --------------------------------------------------------------------------
  // Probes: the entry arbiter output, the enqueue stage input, the head
  // --------------------------------------------------------------------------
  typedef struct {
    longint    cycle;
    evt_kind_e kind;
    int        port;
  } entry_t;

  entry_t entries       [        $];
  longint start_cycle   [NUM_PORTS];
  bit     wait_head;
  longint head_from;
  int     enqueue_worst;
  int     head_worst;
  int     samples;
  int     head_samples;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_top.ingress_evt_valid) begin
        entries.push_back('{cycle, u_top.ingress_evt.kind, int'(u_top.ingress_evt.port)});
      end

      if (u_top.enq_evt_valid && u_top.enq_evt.kind != EVT_RELEASE) begin
        if (entries.size() == 0) begin
          $error("event at the enqueue stage at cycle %0d with none entered", cycle);
          errors++;
        end else begin
          entry_t e;
          int     took;
          e    = entries.pop_front();
          took = int'(cycle - e.cycle);
          samples++;
          if (e.kind != u_top.enq_evt.kind || e.port != int'(u_top.enq_evt.port)) begin
            $error("events left the pipeline out of order at cycle %0d", cycle);
            errors++;
          end
          if (took > enqueue_worst) enqueue_worst = took;
          if (took != TO_ENQUEUE) begin
            $error("port %0d kind %0d reached the enqueue stage after %0d cycles, target %0d",
                   e.port, e.kind, took, TO_ENQUEUE);
            errors++;
          end
          if (e.kind == EVT_START && u_top.enq_evt.cut && u_top.enq_evt.mask[DST]) begin
            wait_head = 1'b1;
            head_from = e.cycle;
          end
        end
      end

      if (wait_head && u_top.head[QUEUE].valid) begin
        int took;
        took      = int'(cycle - head_from);
        wait_head = 1'b0;
        head_samples++;
        if (took > head_worst) head_worst = took;
        if (took > TO_HEAD) begin
          $error("cut-through head valid %0d cycles after its START left the arbiter, target %0d",
                 took, TO_HEAD);
          errors++;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    rx_tvalid = '0;
    rx_tdata  = '0;
    rx_tkeep  = '0;
    rx_tlast  = '0;
    rx_tuser  = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (u_top.init_done);
    axil_write(A_PORT_CFG + 32'(SRC * 'h40), 32'h0002_0001);
    axil_write(A_PORT_CFG + 32'(DST * 'h40), 32'h0001_0001);
    repeat (20) @(posedge clk);

    // single frames on an idle egress
    for (int n = 0; n < 6; n++) begin
      send_frame(SRC, 64 + 97 * n, n);
      repeat (800) @(posedge clk);
    end

    // one stream back to back: 20 bytes of preamble and gap between frames
    for (int n = 0; n < 4; n++) begin
      send_frame(SRC, 64 + 40 * n, 10 + n);
      repeat (7) @(posedge clk);
    end
    repeat (2000) @(posedge clk);

    $display("events %0d, worst entry to enqueue stage %0d cycles (target %0d)", samples,
             enqueue_worst, TO_ENQUEUE);
    $display("cut-through heads %0d, worst entry to valid head %0d cycles (target %0d)",
             head_samples, head_worst, TO_HEAD);
    if (samples < 20 || head_samples < 6) begin
      $error("too few samples: %0d events, %0d heads", samples, head_samples);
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
