// ============================================================================
// tb_start_lag.sv : header beat to stream gate read, idle and loaded
// ============================================================================
`timescale 1ns / 1ps

module tb_start_lag;
  import rbt_pkg::*;

  localparam int HALF = 5;
  localparam real CYCLE_NS = 1000.0 / 480.0;

  // Filtering reads the stream gate in stage 1, one cycle after o_evt_valid.
  localparam int READ_AFTER_EVENT = 1;

  // Gate read after the header beat with no other traffic (Interface
  // Specification, Filtering and Policing). A tagged frame is also bound by
  // its SA beat, which starts the lookup.
  localparam int LAG_UNTAGGED = 11;
  localparam int LAG_TAGGED = 6;
  localparam int LAG_AFTER_SA = 11;

  // Most that waiting can add, by ingress port speed (same section)
  localparam int WAIT_MAX_10G = 37;
  localparam int WAIT_MAX_1G = 48;

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  logic                                      clk = 1'b0;
  logic                                      rst_n;
  logic     [NUM_PORTS-1:0]                  rx_tvalid;
  logic     [NUM_PORTS-1:0]                  rx_tready;
  logic     [NUM_PORTS-1:0][     AXIS_W-1:0] rx_tdata;
  logic     [NUM_PORTS-1:0][     KEEP_W-1:0] rx_tkeep;
  logic     [NUM_PORTS-1:0]                  rx_tlast;
  logic     [NUM_PORTS-1:0]                  rx_tuser;
  logic                                      init_done;
  logic     [NUM_PORTS-1:0]                  wr_valid;
  logic     [NUM_PORTS-1:0]                  wr_ready;
  wr_word_t [NUM_PORTS-1:0]                  wr_word;
  logic                                      evt_valid;
  evt_t                                      evt;
  logic     [NUM_PORTS-1:0][NUM_CLASSES-1:0] express_map;
  logic                                      table_busy;
  cfg_req_t                                  cfg_req;
  cfg_rsp_t                                  cfg_rsp;
  logic                                      irq_table;

  always #HALF clk = !clk;

  rbt_ingress u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_rx_tvalid    (rx_tvalid),
      .o_rx_tready    (rx_tready),
      .i_rx_tdata     (rx_tdata),
      .i_rx_tkeep     (rx_tkeep),
      .i_rx_tlast     (rx_tlast),
      .i_rx_tuser     (rx_tuser),
      .i_init_done    (init_done),
      .o_init_done    (init_done),
      .o_wr_valid     (wr_valid),
      .i_wr_ready     (wr_ready),
      .o_wr_word      (wr_word),
      .o_evt_valid    (evt_valid),
      .o_evt          (evt),
      .i_express_map  (express_map),
      .i_flip         (1'b0),
      .i_flip_pending (1'b0),
      .i_table_restore(1'b0),
      .o_table_busy   (table_busy),
      .i_cfg_req      (cfg_req),
      .o_cfg_rsp      (cfg_rsp),
      .o_irq_table    (irq_table)
  );

  // --------------------------------------------------------------------------
  // Bookkeeping
  // --------------------------------------------------------------------------
  int     errors = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    errors++;
    $error("%0t %s", $time, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic bit fast_port(int p);
    return p < 2;
  endfunction

  // --------------------------------------------------------------------------
  // Frames
  // --------------------------------------------------------------------------
  typedef struct {
    logic [7:0] bytes[$];
    int         spacing[$];  // cycles from beat b to b+1, empty for the wire schedule
    int         pause;       // idle cycles before the frame
  } frame_t;

  typedef struct {
    bit     measured;
    bit     has_tag;
    longint header;
    longint sa;
  } record_t;

  frame_t  tx_queue [NUM_PORTS][$];
  record_t records  [NUM_PORTS][$];
  real     wire_free[NUM_PORTS];
  bit      jitter;
  bit      exact;
  int      starts_seen;
  int      starts_measured;
  int      lag_min  [2][2];
  int      lag_max  [2][2];
  int      wait_max [2][2];

  function automatic frame_t build(int tag_kind, logic [2:0] pcp, int length);
    frame_t f;
    for (int i = 0; i < 6; i++) f.bytes.push_back(i == 0 ? 8'h02 : 8'($urandom));
    for (int i = 0; i < 6; i++) f.bytes.push_back(i == 0 ? 8'h04 : 8'($urandom));
    if (tag_kind == 1 || tag_kind == 3) begin
      f.bytes.push_back(8'h81);
      f.bytes.push_back(8'h00);
      f.bytes.push_back({pcp, 5'h00});
      f.bytes.push_back(8'h64);
    end
    if (tag_kind == 2 || tag_kind == 3) begin
      f.bytes.push_back(8'hF1);
      f.bytes.push_back(8'hC1);
      repeat (4) f.bytes.push_back(8'($urandom));
    end
    f.bytes.push_back(8'h88);
    f.bytes.push_back(8'hB5);
    while (f.bytes.size() < length) f.bytes.push_back(8'($urandom));
    while (f.bytes.size() > length) void'(f.bytes.pop_back());
    f.pause = 0;
    return f;
  endfunction

  function automatic bit is_tagged(ref frame_t f);
    logic [15:0] type_field = {f.bytes[12], f.bytes[13]};
    return (f.bytes.size() >= 14) && (type_field == 16'h8100 || type_field == 16'hF1C1);
  endfunction

  // --------------------------------------------------------------------------
  // Port drivers at line rate
  // --------------------------------------------------------------------------
  // Beats follow the wire schedule of the port (6.4 or 64 ns a beat, 24 bytes
  // of preamble, gap and FCS between frames), each late by up to one beat
  // time when jitter is on, or the explicit spacing of the frame.
  task automatic drive_port(int p);
    forever begin
      frame_t  f;
      record_t r;
      int      beats;
      real     beat_cycles;
      real     base;
      longint  last_cycle;
      @(negedge clk);
      if (tx_queue[p].size() == 0) continue;
      f           = tx_queue[p].pop_front();
      beats       = (f.bytes.size() + 7) / 8;
      beat_cycles = (fast_port(p) ? 6.4 : 64.0) / CYCLE_NS;
      base        = wire_free[p] + f.pause;
      if (base < real'(cycle)) base = real'(cycle);
      last_cycle  = cycle - 1;
      r           = '{measured: f.bytes.size() > 16, has_tag: is_tagged(f), header: 0, sa: 0};
      for (int b = 0; b < beats; b++) begin
        real         due_real;
        longint      due;
        int          count = (b == beats - 1) ? f.bytes.size() - 8 * b : 8;
        logic [63:0] data = '0;
        if (f.spacing.size() != 0) begin
          due = (b == 0) ? longint'($ceil(base)) : last_cycle + f.spacing[b-1];
        end else begin
          due_real = base + b * beat_cycles;
          if (jitter) due_real += beat_cycles * $urandom_range(0, 100) / 100.0;
          due = longint'($ceil(due_real));
        end
        if (due <= last_cycle) due = last_cycle + 1;
        while (cycle < due) begin
          rx_tvalid[p] = 1'b0;
          @(negedge clk);
        end
        for (int i = 0; i < count; i++) data[8*i+:8] = f.bytes[8*b+i];
        rx_tvalid[p] = 1'b1;
        rx_tdata[p]  = data;
        rx_tkeep[p]  = 8'((9'h1 << count) - 1);
        rx_tlast[p]  = (b == beats - 1);
        rx_tuser[p]  = 1'b0;
        #1;
        if (!rx_tready[p]) fail($sformatf("port %0d: tready low at line rate", p));
        if (b == 1) r.sa = cycle;
        if (b == (r.has_tag ? 2 : 1)) r.header = cycle;
        // The record goes in with the header beat, because START can come
        // before the frame ends.
        if (b == (r.has_tag ? 2 : 1) || (b == beats - 1 && b < (r.has_tag ? 2 : 1))) begin
          records[p].push_back(r);
        end
        last_cycle = cycle;
        @(negedge clk);
      end
      rx_tvalid[p] = 1'b0;
      wire_free[p] = base + (f.bytes.size() + 24) * beat_cycles / 8.0;
    end
  endtask

  // --------------------------------------------------------------------------
  // START monitor
  // --------------------------------------------------------------------------
  always @(negedge clk) begin
    #2;
    if (rst_n && evt_valid && evt.kind == EVT_START) begin
      int      p;
      record_t r;
      int      lag;
      int      fixed;
      int      waited;
      bit      speed;
      p = int'(evt.port);
      starts_seen++;
      if (records[p].size() == 0) begin
        fail($sformatf("port %0d: START before its header beat was recorded", p));
      end else begin
        r = records[p].pop_front();
        if (r.measured) begin
          speed  = fast_port(p);
          lag    = int'(cycle - r.header) + READ_AFTER_EVENT;
          fixed  = LAG_UNTAGGED;
          if (r.has_tag) begin
            fixed = LAG_TAGGED;
            if (int'(r.sa - r.header) + LAG_AFTER_SA > fixed) begin
              fixed = int'(r.sa - r.header) + LAG_AFTER_SA;
            end
          end
          waited = lag - fixed;
          if (waited < 0 || (exact && waited != 0)) begin
            fail($sformatf("port %0d: gate read %0d cycles after the header beat, expected %0d",
                           p, lag, fixed));
          end
          if (waited > (speed ? WAIT_MAX_10G : WAIT_MAX_1G)) begin
            fail($sformatf("port %0d: START waited %0d cycles", p, waited));
          end
          if (lag < lag_min[speed][r.has_tag]) lag_min[speed][r.has_tag] = lag;
          if (lag > lag_max[speed][r.has_tag]) lag_max[speed][r.has_tag] = lag;
          if (waited > wait_max[speed][r.has_tag]) wait_max[speed][r.has_tag] = waited;
          starts_measured++;
        end
      end
    end
  end

  task automatic clear_figures();
    for (int s = 0; s < 2; s++) begin
      for (int t = 0; t < 2; t++) begin
        lag_min[s][t]  = 1000;
        lag_max[s][t]  = 0;
        wait_max[s][t] = 0;
      end
    end
  endtask

  task automatic report(string title);
    $display("%s", title);
    for (int s = 1; s >= 0; s--) begin
      for (int t = 0; t < 2; t++) begin
        if (lag_max[s][t] == 0) continue;
        $display("  %s %-8s gate read %0d to %0d cycles after the header beat, wait at most %0d",
                 s ? "10G" : "1G ", t ? "tagged" : "untagged", lag_min[s][t], lag_max[s][t],
                 wait_max[s][t]);
      end
    end
  endtask

  task automatic wait_drained();
    int idle = 0;
    int limit = 0;
    while (idle < 200) begin
      @(negedge clk);
      limit++;
      idle++;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (tx_queue[p].size() != 0 || rx_tvalid[p]) idle = 0;
      end
      if (limit > 2_000_000) $fatal(1, "traffic did not drain");
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (records[p].size() != 0) fail($sformatf("port %0d: %0d frames without START", p,
                                                  records[p].size()));
    end
  endtask

  task automatic align_ports();
    for (int p = 0; p < NUM_PORTS; p++) wire_free[p] = real'(cycle + 4);
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  // One frame at a time, every tag kind, SA to header beat spacing 1 to 8
  task automatic test_idle();
    clear_figures();
    exact  = 1;
    jitter = 0;
    for (int p = 0; p < 3; p += 2) begin
      for (int kind = 0; kind < 4; kind++) begin
        for (int spacing = 1; spacing <= 8; spacing++) begin
          frame_t f = build(kind, 3'd0, 60);
          f.spacing = '{3, spacing, 3, 3, 3, 3, 3};
          f.pause   = 100;
          tx_queue[p].push_back(f);
          wait_drained();
        end
      end
    end
    report("one frame at a time, SA to header beat spacing 1 to 8 cycles");
  endtask

  // One port at a time on its wire schedule
  task automatic test_line_rate_alone();
    clear_figures();
    exact  = 1;
    jitter = 0;
    for (int p = 0; p < 3; p += 2) begin
      align_ports();
      for (int i = 0; i < 40; i++) tx_queue[p].push_back(build(i % 4, 3'd0, 60));
      wait_drained();
    end
    report("one port at line rate, 64-byte frames");
  endtask

  // All eight ports start together, with express classes and short frames
  task automatic test_loaded(bit with_runts);
    clear_figures();
    exact  = 0;
    jitter = 1;
    for (int round = 0; round < 40; round++) begin
      int length = (round % 2) ? 60 : $urandom_range(60, 128);
      for (int p = 0; p < NUM_PORTS; p++) express_map[p] = 8'($urandom);
      align_ports();
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int i = 0; i < (fast_port(p) ? 24 : 3); i++) begin
          int     kind = (round + i) % 4;
          frame_t f;
          if (with_runts && $urandom_range(0, 2) == 0) begin
            f = build(kind, 3'($urandom), $urandom_range(1, 59));
          end else begin
            f = build(kind, 3'($urandom), (round < 20) ? length : $urandom_range(60, 200));
          end
          tx_queue[p].push_back(f);
        end
      end
      wait_drained();
    end
    report(with_runts ? "eight ports together, express classes and runts"
                      : "eight ports together, express classes");
  endtask

  // Both 10 Gb/s ports send the shortest frames back to back, so that their
  // events come as fast as the line allows.
  task automatic test_runt_flood();
    clear_figures();
    exact  = 0;
    jitter = 1;
    for (int round = 0; round < 20; round++) begin
      for (int p = 0; p < NUM_PORTS; p++) express_map[p] = 8'($urandom);
      align_ports();
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int i = 0; i < (fast_port(p) ? 60 : 4); i++) begin
          int length;
          if (fast_port(p)) length = ($urandom_range(0, 1) == 0) ? $urandom_range(1, 8) : 17;
          else length = ($urandom_range(0, 1) == 0) ? $urandom_range(1, 8) : $urandom_range(17, 60);
          tx_queue[p].push_back(build($urandom_range(0, 3), 3'($urandom), length));
        end
      end
      wait_drained();
    end
    report("shortest frames back to back on the 10 Gb/s ports");
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_n       = 1'b0;
    rx_tvalid   = '0;
    rx_tdata    = '0;
    rx_tkeep    = '0;
    rx_tlast    = '0;
    rx_tuser    = '0;
    wr_ready    = '1;
    express_map = '0;
    cfg_req     = '0;
    for (int p = 0; p < NUM_PORTS; p++) wire_free[p] = 0.0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) @(negedge clk);
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int port = p;
      fork
        drive_port(port);
      join_none
    end

    test_idle();
    test_line_rate_alone();
    test_loaded(0);
    test_loaded(1);
    test_runt_flood();

    $display("%0d STARTs, %0d timed", starts_seen, starts_measured);
    if (starts_measured == 0) fail("no START was timed");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

  initial begin
    #100ms;
    $fatal(1, "watchdog");
  end

endmodule
