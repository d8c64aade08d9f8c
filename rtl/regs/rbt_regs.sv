// ============================================================================
// rbt_regs.sv : AXI4-Lite slave and register access bus
// ============================================================================
module rbt_regs
  import rbt_pkg::*;
#(
    parameter bit FRER_EN    = 1'b1,
    parameter bit PREEMPT_EN = 1'b1,
    parameter int unsigned NUM_IRQ = 5
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite
    input  logic        i_axil_awvalid,
    output logic        o_axil_awready,
    input  logic [31:0] i_axil_awaddr,
    input  logic        i_axil_wvalid,
    output logic        o_axil_wready,
    input  logic [31:0] i_axil_wdata,
    input  logic [ 3:0] i_axil_wstrb,
    output logic        o_axil_bvalid,
    input  logic        i_axil_bready,
    output logic [ 1:0] o_axil_bresp,
    input  logic        i_axil_arvalid,
    output logic        o_axil_arready,
    input  logic [31:0] i_axil_araddr,
    output logic        o_axil_rvalid,
    input  logic        i_axil_rready,
    output logic [31:0] o_axil_rdata,
    output logic [ 1:0] o_axil_rresp,

    // unit windows 1..7, window 0 is served here
    output cfg_req_t [NUM_UNITS-1:0] o_cfg_req,
    input  cfg_rsp_t [NUM_UNITS-1:0] i_cfg_rsp,

    input  logic               i_init_done,
    input  logic [NUM_IRQ-1:0] i_irq_event,
    output logic               o_irq
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned WINDOW_W = 4;
  localparam int unsigned UNIT_W = 3;
  localparam logic [31:0] ID_VALUE = 32'h5254_534E;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  typedef enum logic [CFG_ADDR_W-1:0] {
    GREG_ID         = 16'h0000,
    GREG_VERSION    = 16'h0004,
    GREG_BUILD      = 16'h0008,
    GREG_STATUS     = 16'h000C,
    GREG_IRQ_STATUS = 16'h0010,
    GREG_IRQ_ENABLE = 16'h0014,
    GREG_SCRATCH    = 16'h0018
  } greg_e;

  typedef enum logic [1:0] {
    X_IDLE   = 2'd0,
    X_DECODE = 2'd1,
    X_UNIT   = 2'd2
  } xstate_e;

  // --------------------------------------------------------------------------
  // Channel acceptance
  // --------------------------------------------------------------------------
  logic        open_r;
  logic        aw_full_r;
  logic [31:0] aw_addr_r;
  logic        w_full_r;
  logic [31:0] w_data_r;
  logic [ 3:0] w_strb_r;
  logic        ar_full_r;
  logic [31:0] ar_addr_r;
  logic        aw_take;
  logic        w_take;
  logic        ar_take;
  logic        start_write;
  logic        start_read;

  // Reset closes the channels at once, not one cycle late.
  assign o_axil_awready = i_rst_n && open_r && !aw_full_r;
  assign o_axil_wready  = i_rst_n && open_r && !w_full_r;
  assign o_axil_arready = i_rst_n && open_r && !ar_full_r;
  assign aw_take        = i_axil_awvalid && o_axil_awready;
  assign w_take         = i_axil_wvalid && o_axil_wready;
  assign ar_take        = i_axil_arvalid && o_axil_arready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r    <= 1'b0;
      aw_full_r <= 1'b0;
      w_full_r  <= 1'b0;
      ar_full_r <= 1'b0;
    end else begin
      open_r <= i_init_done;
      if (aw_take) begin
        aw_full_r <= 1'b1;
      end else if (start_write) begin
        aw_full_r <= 1'b0;
      end
      if (w_take) begin
        w_full_r <= 1'b1;
      end else if (start_write) begin
        w_full_r <= 1'b0;
      end
      if (ar_take) begin
        ar_full_r <= 1'b1;
      end else if (start_read) begin
        ar_full_r <= 1'b0;
      end
    end
  end

  // Payload registers load only with their handshake and need no reset.
  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      aw_addr_r <= i_axil_awaddr;
    end
    if (w_take) begin
      w_data_r <= i_axil_wdata;
      w_strb_r <= i_axil_wstrb;
    end
    if (ar_take) begin
      ar_addr_r <= i_axil_araddr;
    end
  end

  // --------------------------------------------------------------------------
  // Access execution
  // --------------------------------------------------------------------------
  xstate_e                xstate_r;
  xstate_e                xstate_nxt;
  logic                   op_write_r;
  logic    [        31:0] op_addr_r;
  logic    [        31:0] op_data_r;
  logic    [         3:0] op_strb_r;
  logic                   req_valid_r;
  logic                   req_valid_nxt;
  logic    [  UNIT_W-1:0] unit_r;
  logic                   bvalid_r;
  logic    [         1:0] bresp_r;
  logic                   rvalid_r;
  logic    [        31:0] rdata_r;
  logic    [         1:0] rresp_r;

  logic    [ NUM_IRQ-1:0] irq_status_r;
  logic    [ NUM_IRQ-1:0] irq_status_nxt;
  logic    [ NUM_IRQ-1:0] irq_enable_r;
  logic    [        31:0] scratch_r;
  logic                   irq_r;

  logic                   write_waiting;
  logic                   op_bad_addr;
  logic                   op_bad_strb;
  logic    [WINDOW_W-1:0] op_window;
  logic                   unit_ready;
  logic                   unit_err;
  logic    [        31:0] unit_rdata;

  logic                   finish;
  logic                   finish_err;
  logic    [        31:0] finish_data;
  logic                   wr_irq_status;
  logic                   wr_irq_enable;
  logic                   wr_scratch;

  // a waiting write goes first
  assign write_waiting = aw_full_r && w_full_r;
  assign start_write = (xstate_r == X_IDLE) && write_waiting && !bvalid_r;
  assign start_read = (xstate_r == X_IDLE) && !write_waiting && ar_full_r && !rvalid_r;

  assign op_window = op_addr_r[CFG_ADDR_W+:WINDOW_W];
  assign op_bad_addr   = (op_addr_r[31:CFG_ADDR_W+WINDOW_W] != '0)
                      || (op_window >= WINDOW_W'(NUM_UNITS))
                      || (op_addr_r[1:0] != 2'b00);
  assign op_bad_strb = op_write_r && (op_strb_r != 4'hF);

  always_comb begin
    unit_ready = 1'b0;
    unit_err   = 1'b0;
    unit_rdata = '0;
    for (int u = 1; u < NUM_UNITS; u++) begin
      if (unit_r == UNIT_W'(u)) begin
        unit_ready = i_cfg_rsp[u].ready;
        unit_err   = i_cfg_rsp[u].err;
        unit_rdata = i_cfg_rsp[u].rdata;
      end
    end
  end

  always_comb begin
    xstate_nxt    = xstate_r;
    req_valid_nxt = req_valid_r;
    finish        = 1'b0;
    finish_err    = 1'b0;
    finish_data   = '0;
    wr_irq_status = 1'b0;
    wr_irq_enable = 1'b0;
    wr_scratch    = 1'b0;

    unique case (xstate_r)
      X_IDLE: begin
        if (start_write || start_read) begin
          xstate_nxt = X_DECODE;
        end
      end

      X_DECODE: begin
        xstate_nxt = X_IDLE;
        if (op_bad_addr || op_bad_strb) begin
          finish     = 1'b1;
          finish_err = 1'b1;
        end else if (op_window != '0) begin
          req_valid_nxt = 1'b1;
          xstate_nxt    = X_UNIT;
        end else begin
          finish = 1'b1;
          unique case (op_addr_r[CFG_ADDR_W-1:0])
            GREG_ID: begin
              finish_data = ID_VALUE;
              finish_err  = op_write_r;
            end
            GREG_VERSION: begin
              finish_data = VERSION_VALUE;
              finish_err  = op_write_r;
            end
            GREG_BUILD: begin
              finish_data = {30'd0, PREEMPT_EN, FRER_EN};
              finish_err  = op_write_r;
            end
            GREG_STATUS: begin
              finish_data = {31'd0, open_r};
              finish_err  = op_write_r;
            end
            GREG_IRQ_STATUS: begin
              finish_data   = 32'(irq_status_r);
              wr_irq_status = op_write_r;
            end
            GREG_IRQ_ENABLE: begin
              finish_data   = 32'(irq_enable_r);
              wr_irq_enable = op_write_r;
            end
            GREG_SCRATCH: begin
              finish_data = scratch_r;
              wr_scratch  = op_write_r;
            end
            default: begin
              finish_err = 1'b1;
            end
          endcase
        end
      end

      X_UNIT: begin
        if (unit_ready) begin
          req_valid_nxt = 1'b0;
          finish        = 1'b1;
          finish_err    = unit_err;
          finish_data   = unit_rdata;
          xstate_nxt    = X_IDLE;
        end
      end

      default: begin
        xstate_nxt = X_IDLE;
      end
    endcase

    // An event in the cycle of a clearing write wins, so no event is lost.
    irq_status_nxt = irq_status_r;
    if (wr_irq_status) begin
      irq_status_nxt = irq_status_nxt & ~op_data_r[NUM_IRQ-1:0];
    end
    irq_status_nxt = irq_status_nxt | i_irq_event;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xstate_r     <= X_IDLE;
      op_write_r   <= 1'b0;
      op_addr_r    <= '0;
      op_data_r    <= '0;
      op_strb_r    <= '0;
      req_valid_r  <= 1'b0;
      unit_r       <= '0;
      bvalid_r     <= 1'b0;
      bresp_r      <= RESP_OKAY;
      rvalid_r     <= 1'b0;
      rdata_r      <= '0;
      rresp_r      <= RESP_OKAY;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      scratch_r    <= '0;
      irq_r        <= 1'b0;
    end else begin
      xstate_r     <= xstate_nxt;
      req_valid_r  <= req_valid_nxt;
      irq_status_r <= irq_status_nxt;
      irq_r        <= |(irq_status_r & irq_enable_r);

      if (start_write) begin
        op_write_r <= 1'b1;
        op_addr_r  <= aw_addr_r;
        op_data_r  <= w_data_r;
        op_strb_r  <= w_strb_r;
      end else if (start_read) begin
        op_write_r <= 1'b0;
        op_addr_r  <= ar_addr_r;
        op_data_r  <= '0;
        op_strb_r  <= '0;
      end
      if ((xstate_r == X_DECODE) && req_valid_nxt) begin
        unit_r <= op_window[UNIT_W-1:0];
      end

      if (wr_irq_enable) begin
        irq_enable_r <= op_data_r[NUM_IRQ-1:0];
      end
      if (wr_scratch) begin
        scratch_r <= op_data_r;
      end

      // responses
      if (finish && op_write_r) begin
        bvalid_r <= 1'b1;
        bresp_r  <= finish_err ? RESP_SLVERR : RESP_OKAY;
      end else if (i_axil_bready) begin
        bvalid_r <= 1'b0;
      end
      if (finish && !op_write_r) begin
        rvalid_r <= 1'b1;
        rdata_r  <= finish_err ? '0 : finish_data;
        rresp_r  <= finish_err ? RESP_SLVERR : RESP_OKAY;
      end else if (i_axil_rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  assign o_axil_bvalid = bvalid_r && i_rst_n;
  assign o_axil_bresp  = bresp_r;
  assign o_axil_rvalid = rvalid_r && i_rst_n;
  assign o_axil_rdata  = rdata_r;
  assign o_axil_rresp  = rresp_r;
  assign o_irq         = irq_r && i_rst_n;

  // --------------------------------------------------------------------------
  // Unit requests
  // --------------------------------------------------------------------------
  always_comb begin
    o_cfg_req = '0;
    for (int u = 1; u < NUM_UNITS; u++) begin
      o_cfg_req[u].valid = req_valid_r && (unit_r == UNIT_W'(u)) && i_rst_n;
      o_cfg_req[u].write = op_write_r;
      o_cfg_req[u].addr  = op_addr_r[CFG_ADDR_W-1:0];
      o_cfg_req[u].wdata = op_data_r;
    end
  end

  // Window 0 has no unit behind it, and the top level answers it with zeros.
  // verilator lint_off UNUSEDSIGNAL
  cfg_rsp_t unused_rsp;
  assign unused_rsp = i_cfg_rsp[UNIT_GLOBAL];
  // verilator lint_on UNUSEDSIGNAL

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [NUM_UNITS-1:0] req_valids;
  logic [NUM_UNITS-1:0] rsp_readys;

  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) begin
      req_valids[u] = o_cfg_req[u].valid;
      rsp_readys[u] = i_cfg_rsp[u].ready && (u != 0);
    end
  end

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_awvalid && !o_axil_awready |=> i_axil_awvalid && $stable(
      i_axil_awaddr
  ));
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_wvalid && !o_axil_wready |=> i_axil_wvalid && $stable(
      {i_axil_wdata, i_axil_wstrb}
  ));
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_arvalid && !o_axil_arready |=> i_axil_arvalid && $stable(
      i_axil_araddr
  ));
  a_b_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(
      o_axil_bresp
  ));
  a_r_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable(
      {o_axil_rdata, o_axil_rresp}
  ));
  a_closed_in_init :
  assert property (@(posedge i_clk)
      !(i_rst_n && open_r) |-> !o_axil_awready && !o_axil_wready && !o_axil_arready);
  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(req_valids));
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_valid_r && !unit_ready |=> req_valid_r && $stable(
      {unit_r, op_write_r, op_addr_r, op_data_r}
  ));
  a_ready_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rsp_readys & ~req_valids) == '0);
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (xstate_r != X_IDLE) |-> !start_write && !start_read);
`endif

endmodule
