// ============================================================================
// tb_regs.sv : unit testbench of the register slave
// ============================================================================
module tb_regs;
  import rbt_pkg::*;

  parameter bit FRER_EN = 1'b1;
  parameter bit PREEMPT_EN = 1'b1;
  parameter int unsigned NUM_RANDOM = 600;

  localparam int unsigned NUM_IRQ = 5;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic                     clk;
  logic                     rst_n;
  logic                     awvalid;
  logic                     awready;
  logic     [         31:0] awaddr;
  logic                     wvalid;
  logic                     wready;
  logic     [         31:0] wdata;
  logic     [          3:0] wstrb;
  logic                     bvalid;
  logic                     bready;
  logic     [          1:0] bresp;
  logic                     arvalid;
  logic                     arready;
  logic     [         31:0] araddr;
  logic                     rvalid;
  logic                     rready;
  logic     [         31:0] rdata;
  logic     [          1:0] rresp;
  cfg_req_t [NUM_UNITS-1:0] cfg_req;
  cfg_rsp_t [NUM_UNITS-1:0] cfg_rsp;
  logic                     init_done;
  logic     [  NUM_IRQ-1:0] irq_event;
  logic                     irq;

  cfg_rsp_t                 unit_rsp  [NUM_UNITS];

  initial clk = 1'b0;
  always #1 clk = !clk;

  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) cfg_rsp[u] = unit_rsp[u];
  end

  rbt_regs #(
      .FRER_EN   (FRER_EN),
      .PREEMPT_EN(PREEMPT_EN),
      .NUM_IRQ   (NUM_IRQ)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_axil_awvalid(awvalid),
      .o_axil_awready(awready),
      .i_axil_awaddr (awaddr),
      .i_axil_wvalid (wvalid),
      .o_axil_wready (wready),
      .i_axil_wdata  (wdata),
      .i_axil_wstrb  (wstrb),
      .o_axil_bvalid (bvalid),
      .i_axil_bready (bready),
      .o_axil_bresp  (bresp),
      .i_axil_arvalid(arvalid),
      .o_axil_arready(arready),
      .i_axil_araddr (araddr),
      .o_axil_rvalid (rvalid),
      .i_axil_rready (rready),
      .o_axil_rdata  (rdata),
      .o_axil_rresp  (rresp),
      .o_cfg_req     (cfg_req),
      .i_cfg_rsp     (cfg_rsp),
      .i_init_done   (init_done),
      .i_irq_event   (irq_event),
      .o_irq         (irq)
  );

  int     errors;
  longint cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 200_000) $fatal(1, "watchdog expired");
  end

  // --------------------------------------------------------------------------
  // Unit models
  // --------------------------------------------------------------------------
  // Offsets 0xF000 and up answer err; 0xE000 to 0xEFFF are read-only.
  typedef struct {
    int          unit;
    bit          write;
    logic [15:0] addr;
    logic [31:0] wdata;
  } unit_access_t;

  logic         [31:0] unit_mem       [NUM_UNITS] [logic [15:0]];
  unit_access_t        unit_log       [        $];
  int unsigned         unit_max_delay;

  function automatic bit unit_err(bit write, logic [15:0] addr);
    return (addr[15:12] == 4'hF) || (write && addr[15:12] == 4'hE);
  endfunction

  function automatic logic [31:0] unit_value(int u, logic [15:0] addr);
    if (unit_mem[u].exists(addr)) return unit_mem[u][addr];
    return {8'(u), 8'h5A, addr};
  endfunction

  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_unit
    int wait_left;
    bit busy;
    bit answered;
    bit answered_before;

    always @(posedge clk) begin
      unit_rsp[u] <= '0;
      if (!rst_n) begin
        busy            = 1'b0;
        answered        = 1'b0;
        answered_before = 1'b0;
      end else if (u == 0) begin
        if (cfg_req[u].valid) begin
          $error("request on window 0");
          errors++;
        end
      end else begin
        // the request stays up in the ready cycle and must drop after it
        if (answered_before && cfg_req[u].valid) begin
          $error("unit %0d: request still valid after ready", u);
          errors++;
        end
        answered_before = answered;
        answered        = 1'b0;
        if (cfg_req[u].valid && !busy && !answered_before) begin
          busy      = 1'b1;
          wait_left = $urandom_range(0, unit_max_delay);
          unit_log.push_back('{u, cfg_req[u].write, cfg_req[u].addr, cfg_req[u].wdata});
        end
        if (busy) begin
          if (wait_left == 0) begin
            cfg_rsp_t rsp;
            rsp       = '0;
            rsp.ready = 1'b1;
            rsp.err   = unit_err(cfg_req[u].write, cfg_req[u].addr);
            if (!rsp.err) begin
              if (cfg_req[u].write) unit_mem[u][cfg_req[u].addr] = cfg_req[u].wdata;
              else rsp.rdata = unit_value(u, cfg_req[u].addr);
            end
            unit_rsp[u] <= rsp;
            busy     = 1'b0;
            answered = 1'b1;
          end else begin
            wait_left--;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // AXI4-Lite master
  // --------------------------------------------------------------------------
  int unsigned resp_delay_max;

  // handshakes during reset or initialization
  always @(posedge clk) begin
    if (!rst_n || !init_done) begin
      if (awready || wready || arready || bvalid || rvalid) begin
        $error("handshake signal high in reset or initialization");
        errors++;
      end
      if (!rst_n && (irq || any_request())) begin
        $error("irq or unit request during reset");
        errors++;
      end
    end
  end

  function automatic bit any_request();
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (cfg_req[u].valid) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic aw_phase(logic [31:0] addr);
    awvalid <= 1'b1;
    awaddr  <= addr;
    do @(posedge clk); while (!awready);
    awvalid <= 1'b0;
    awaddr  <= 32'($urandom);
  endtask

  task automatic w_phase(logic [31:0] data, logic [3:0] strb);
    wvalid <= 1'b1;
    wdata  <= data;
    wstrb  <= strb;
    do @(posedge clk); while (!wready);
    wvalid <= 1'b0;
    wdata  <= 32'($urandom);
  endtask

  task automatic b_phase(output logic [1:0] resp);
    bready <= 1'b0;
    do @(posedge clk); while (!bvalid);
    repeat ($urandom_range(0, resp_delay_max)) @(posedge clk);
    bready <= 1'b1;
    @(posedge clk);
    resp = bresp;
    bready <= 1'b0;
  endtask

  task automatic r_phase(output logic [31:0] data, output logic [1:0] resp);
    rready <= 1'b0;
    do @(posedge clk); while (!rvalid);
    repeat ($urandom_range(0, resp_delay_max)) @(posedge clk);
    rready <= 1'b1;
    @(posedge clk);
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
  endtask

  // aw and w with a random skew either way
  task automatic axi_write(logic [31:0] addr, logic [31:0] data, logic [3:0] strb,
                           output logic [1:0] resp);
    int skew;
    skew = $urandom_range(0, 8) - 4;
    fork
      begin
        if (skew > 0) repeat (skew) @(posedge clk);
        aw_phase(addr);
      end
      begin
        if (skew < 0) repeat (-skew) @(posedge clk);
        w_phase(data, strb);
      end
      b_phase(resp);
    join
  endtask

  task automatic axi_read(logic [31:0] addr, output logic [31:0] data, output logic [1:0] resp);
    arvalid <= 1'b1;
    araddr  <= addr;
    fork
      begin
        do @(posedge clk); while (!arready);
        arvalid <= 1'b0;
        araddr  <= 32'($urandom);
      end
      r_phase(data, resp);
    join
  endtask

  task automatic expect_write(logic [31:0] addr, logic [31:0] data, logic [3:0] strb,
                              logic [1:0] exp_resp);
    logic [1:0] resp;
    axi_write(addr, data, strb, resp);
    if (resp !== exp_resp) begin
      $error("write %h strb %h: resp %0d, expected %0d", addr, strb, resp, exp_resp);
      errors++;
    end
  endtask

  task automatic expect_read(logic [31:0] addr, logic [31:0] exp_data, logic [1:0] exp_resp);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    if (resp !== exp_resp || (exp_resp == OKAY && data !== exp_data)) begin
      $error("read %h: %h resp %0d, expected %h resp %0d", addr, data, resp, exp_data, exp_resp);
      errors++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Reference of the global registers and unit windows
  // --------------------------------------------------------------------------
  logic [NUM_IRQ-1:0] ref_irq_status;
  logic [NUM_IRQ-1:0] ref_irq_enable;
  logic [       31:0] ref_scratch;
  logic [       31:0] ref_unit       [NUM_UNITS][logic [15:0]];

  function automatic void ref_reset();
    ref_irq_status = '0;
    ref_irq_enable = '0;
    ref_scratch    = '0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      ref_unit[u].delete();
      unit_mem[u].delete();
    end
  endfunction

  // expected response of one access, applying a write to the reference
  function automatic void ref_access(bit write, logic [31:0] addr, logic [31:0] data,
                                     logic [3:0] strb, output logic [31:0] exp_data,
                                     output logic [1:0] exp_resp);
    int          u;
    logic [15:0] offset;
    exp_data = '0;
    exp_resp = SLVERR;
    u        = addr[19:16];
    offset   = addr[15:0];
    if (addr[31:20] != 0 || addr[19] || addr[1:0] != 0) return;
    if (write && strb != 4'hF) return;
    if (u != 0) begin
      if (unit_err(write, offset)) return;
      exp_resp = OKAY;
      if (write) ref_unit[u][offset] = data;
      else if (ref_unit[u].exists(offset)) exp_data = ref_unit[u][offset];
      else exp_data = {8'(u), 8'h5A, offset};
      return;
    end
    exp_resp = OKAY;
    case (offset)
      16'h0000: exp_data = 32'h5254_534E;
      16'h0004: exp_data = 32'h0001_0000;
      16'h0008: exp_data = {30'd0, PREEMPT_EN, FRER_EN};
      16'h000C: exp_data = 32'h1;
      16'h0010: begin
        exp_data = 32'(ref_irq_status);
        if (write) ref_irq_status &= ~data[NUM_IRQ-1:0];
      end
      16'h0014: begin
        exp_data = 32'(ref_irq_enable);
        if (write) ref_irq_enable = data[NUM_IRQ-1:0];
      end
      16'h0018: begin
        exp_data = ref_scratch;
        if (write) ref_scratch = data;
      end
      default:  exp_resp = SLVERR;
    endcase
    if (write && offset <= 16'h000C) exp_resp = SLVERR;
  endfunction

  task automatic checked_write(logic [31:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] exp_data;
    logic [ 1:0] exp_resp;
    ref_access(1'b1, addr, data, strb, exp_data, exp_resp);
    expect_write(addr, data, strb, exp_resp);
  endtask

  task automatic checked_read(logic [31:0] addr);
    logic [31:0] exp_data;
    logic [ 1:0] exp_resp;
    ref_access(1'b0, addr, 32'h0, 4'h0, exp_data, exp_resp);
    expect_read(addr, exp_data, exp_resp);
  endtask

  function automatic logic [31:0] random_addr();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 30) return {12'd0, 4'd0, 16'(4 * $urandom_range(0, 8))};
    if (pick < 85)
      return {12'd0, 4'($urandom_range(1, 7)), 4'($urandom_range(13, 15)), 10'($urandom), 2'b00};
    if (pick < 90) return {12'($urandom_range(1, 4095)), 20'($urandom)} & 32'hFFFF_FFFC;
    if (pick < 95) return {12'd0, 4'($urandom_range(8, 15)), 14'($urandom), 2'b00};
    return {12'd0, 4'($urandom_range(0, 7)), 14'($urandom), 2'($urandom_range(1, 3))};
  endfunction

  // --------------------------------------------------------------------------
  // Interrupt events
  // --------------------------------------------------------------------------
  task automatic pulse_irq(logic [NUM_IRQ-1:0] bits);
    irq_event <= bits;
    @(posedge clk);
    irq_event <= '0;
    ref_irq_status |= bits;
  endtask

  task automatic check_irq_pin();
    repeat (2) @(posedge clk);
    if (irq !== |(ref_irq_status & ref_irq_enable)) begin
      $error("o_irq %0b, expected %0b (status %h enable %h)", irq,
             |(ref_irq_status & ref_irq_enable), ref_irq_status, ref_irq_enable);
      errors++;
    end
  endtask

  task automatic start_reset(int init_cycles);
    rst_n     <= 1'b0;
    init_done <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    ref_reset();
    fork
      begin
        repeat (init_cycles) @(posedge clk);
        init_done <= 1'b1;
      end
    join_none
  endtask

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  initial begin
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [ 1:0] wresp;
    int          log_mark;

    errors         = 0;
    cycle          = 0;
    awvalid        = 1'b0;
    wvalid         = 1'b0;
    arvalid        = 1'b0;
    bready         = 1'b0;
    rready         = 1'b0;
    awaddr         = '0;
    wdata          = '0;
    wstrb          = '0;
    araddr         = '0;
    irq_event      = '0;
    unit_max_delay = 4;
    resp_delay_max = 2;

    // accesses presented in the first cycle after reset wait for initialization
    start_reset(40);
    fork
      expect_read(32'h0000_0000, 32'h5254_534E, OKAY);
      expect_write(32'h0000_0018, 32'hCAFE_0001, 4'hF, OKAY);
    join
    ref_scratch = 32'hCAFE_0001;
    if (cycle < 40) begin
      $error("access served before initialization");
      errors++;
    end

    // reset values and access types of the global registers
    start_reset(5);
    wait (init_done);
    checked_read(32'h0000_0000);
    checked_read(32'h0000_0004);
    checked_read(32'h0000_0008);
    checked_read(32'h0000_000C);
    checked_read(32'h0000_0010);
    checked_read(32'h0000_0014);
    checked_read(32'h0000_0018);
    for (int a = 'h0; a <= 'h0C; a += 4) begin
      checked_write(32'(a), 32'hFFFF_FFFF, 4'hF);
      checked_read(32'(a));
    end
    checked_write(32'h0000_0018, 32'h1234_5678, 4'hF);
    checked_read(32'h0000_0018);
    checked_write(32'h0000_0014, 32'hFFFF_FFFF, 4'hF);
    checked_read(32'h0000_0014);
    checked_write(32'h0000_0014, 32'h0, 4'hF);

    // SLVERR paths
    log_mark = unit_log.size();
    checked_write(32'h0000_0018, 32'hDEAD_BEEF, 4'h7);
    checked_read(32'h0000_0018);
    checked_write(32'h0003_0010, 32'h1, 4'hE);
    checked_write(32'h0005_0010, 32'h1, 4'h0);
    checked_read(32'h0010_0000);
    checked_write(32'h8002_0000, 32'h1, 4'hF);
    checked_read(32'h0008_0000);
    checked_read(32'h000F_0004);
    checked_read(32'h0002_0006);
    checked_write(32'h0000_0001, 32'h1, 4'hF);
    checked_read(32'h0000_001C);
    checked_read(32'h0000_FFFC);
    checked_write(32'h0000_0100, 32'h1, 4'hF);
    if (unit_log.size() != log_mark) begin
      $error("refused access reached a unit");
      errors++;
    end
    for (int u = 1; u < NUM_UNITS; u++) begin
      checked_read(32'(u << 16) | 32'h0000_F004);
      checked_write(32'(u << 16) | 32'h0000_E008, 32'h55, 4'hF);
      checked_read(32'(u << 16) | 32'h0000_E008);
      checked_write(32'(u << 16) | 32'h0000_0040, 32'(u * 3), 4'hF);
      checked_read(32'(u << 16) | 32'h0000_0040);
    end

    // interrupts: set, enable, clear, and an event racing its clear
    pulse_irq(5'b00101);
    check_irq_pin();
    checked_read(32'h0000_0010);
    checked_write(32'h0000_0014, 32'h0000_0004, 4'hF);
    check_irq_pin();
    checked_write(32'h0000_0010, 32'h0000_0001, 4'hF);
    checked_read(32'h0000_0010);
    check_irq_pin();
    fork
      checked_write(32'h0000_0010, 32'h0000_0004, 4'hF);
      begin
        // the event lands in the cycle the clearing write executes
        wait (dut.xstate_r == 2'd1 && dut.op_write_r);
        irq_event <= 5'b00100;
        @(posedge clk);
        irq_event <= '0;
      end
    join
    ref_irq_status |= 5'b00100;
    checked_read(32'h0000_0010);
    check_irq_pin();
    for (int i = 0; i < 40; i++) begin
      pulse_irq(NUM_IRQ'($urandom));
      if ($urandom_range(0, 1)) checked_write(32'h0000_0014, $urandom, 4'hF);
      if ($urandom_range(0, 1)) checked_write(32'h0000_0010, $urandom, 4'hF);
      check_irq_pin();
    end

    // a waiting write is served before a waiting read
    for (int i = 0; i < 20; i++) begin
      logic [31:0] addr;
      logic [31:0] value;
      logic [31:0] exp_data;
      logic [ 1:0] exp_resp;
      addr  = (i % 2) ? 32'h0000_0018 : {12'd0, 4'($urandom_range(1, 7)), 16'h0100};
      value = $urandom;
      @(posedge clk);
      awvalid <= 1'b1;
      awaddr  <= addr;
      wvalid  <= 1'b1;
      wdata   <= value;
      wstrb   <= 4'hF;
      arvalid <= 1'b1;
      araddr  <= addr;
      ref_access(1'b1, addr, value, 4'hF, exp_data, exp_resp);
      ref_access(1'b0, addr, 32'h0, 4'h0, exp_data, exp_resp);
      fork
        begin
          do @(posedge clk); while (!awready);
          awvalid <= 1'b0;
        end
        begin
          do @(posedge clk); while (!wready);
          wvalid <= 1'b0;
        end
        begin
          do @(posedge clk); while (!arready);
          arvalid <= 1'b0;
        end
        b_phase(wresp);
        r_phase(data, resp);
      join
      if (wresp !== OKAY || resp !== OKAY || data !== value) begin
        $error("write then read of %h: read %h, expected %h", addr, data, value);
        errors++;
      end
    end

    // random accesses with slow units and slow responses
    unit_max_delay = 12;
    resp_delay_max = 4;
    for (int i = 0; i < NUM_RANDOM; i++) begin
      logic [31:0] addr;
      addr = random_addr();
      if ($urandom_range(0, 1)) begin
        checked_write(addr, $urandom, ($urandom_range(0, 7) == 0) ? 4'($urandom) : 4'hF);
      end else begin
        checked_read(addr);
      end
      repeat ($urandom_range(0, 2)) @(posedge clk);
    end

    // reset while a unit request waits, then an access in the first cycle
    // after initialization
    unit_max_delay = 30;
    fork
      begin
        logic [1:0] lost;
        axi_write(32'h0004_0200, 32'h1, 4'hF, lost);
      end
      begin
        wait (cfg_req[4].valid);
        @(posedge clk);
      end
    join_any
    disable fork;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b0;
    start_reset(20);
    unit_max_delay = 3;
    wait (init_done);
    checked_read(32'h0000_0018);
    checked_read(32'h0004_0200);
    checked_read(32'h0000_000C);

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

endmodule
