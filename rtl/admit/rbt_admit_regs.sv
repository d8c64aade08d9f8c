// ============================================================================
// rbt_admit_regs.sv : admission request and result registers
// ============================================================================
module rbt_admit_regs
  import rbt_pkg::*;
  import rbt_admit_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic     i_init_done,
    input  cfg_req_t i_cfg_req,
    output cfg_rsp_t o_cfg_rsp,

    // request queue and result FIFO
    input  logic                    i_swap_req,
    input  logic                    i_req_full,
    output logic                    o_push,
    output request_t                o_request,
    output logic                    o_pop,
    input  logic     [QCOUNT_W-1:0] i_queue_count,
    input  logic                    i_result_empty,
    input  result_t                 i_result_head,
    input  logic                    i_result_push,
    input  kind_e                   i_result_kind,
    input  logic                    i_result_accepted,
    input  reason_e                 i_result_reason,

    // admitted ports of one handle, read between buffer lookups
    input  logic                 i_sel_valid,
    output logic                 o_mask_rd,
    output logic [ HANDLE_W-1:0] o_mask_handle,
    input  logic [NUM_PORTS-1:0] i_mask,

    // port tables
    output logic [NUM_PORTS-1:0][      LEN_W-1:0]            o_residue,
    output logic [NUM_PORTS-1:0][ INTERVAL_W-1:0]            o_ungated_cycle,
    input  logic [NUM_PORTS-1:0]                             i_reserved,
    input  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][LAT_W-1:0] i_bound,
    input  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][LAT_W-1:0] i_headroom
);

  // --------------------------------------------------------------------------
  // Addresses
  // --------------------------------------------------------------------------
  localparam logic [CFG_ADDR_W-1:0] A_REQ_HANDLE = 16'h0000;
  localparam logic [CFG_ADDR_W-1:0] A_REQ_CTRL = 16'h0004;
  localparam logic [CFG_ADDR_W-1:0] A_REQ_MAX_FRAME = 16'h0008;
  localparam logic [CFG_ADDR_W-1:0] A_REQ_FPI = 16'h000C;
  localparam logic [CFG_ADDR_W-1:0] A_REQ_ACC_LAT = 16'h0010;
  localparam logic [CFG_ADDR_W-1:0] A_REQ_BUDGET = 16'h0014;
  localparam logic [CFG_ADDR_W-1:0] A_REQ_PUSH = 16'h0018;
  localparam logic [CFG_ADDR_W-1:0] A_RES_STATUS = 16'h0020;
  localparam logic [CFG_ADDR_W-1:0] A_RES_BOUND_OP = 16'h0024;
  localparam logic [CFG_ADDR_W-1:0] A_RES_BOUND_AD = 16'h0028;
  localparam logic [CFG_ADDR_W-1:0] A_RES_POP = 16'h002C;
  localparam logic [CFG_ADDR_W-1:0] A_BRIDGE_DELAY = 16'h0030;
  localparam logic [CFG_ADDR_W-1:0] A_ACCEPTED = 16'h0040;
  localparam logic [CFG_ADDR_W-1:0] A_LIST_ACCEPTED = 16'h0064;
  localparam logic [CFG_ADDR_W-1:0] A_LIST_REFUSED = 16'h0068;
  localparam logic [CFG_ADDR_W-1:0] A_RESIDUE = 16'h0100;
  localparam logic [CFG_ADDR_W-1:0] A_UNGATED_CYCLE = 16'h0140;
  localparam logic [CFG_ADDR_W-1:0] A_BOUND = 16'h0200;
  localparam logic [CFG_ADDR_W-1:0] A_HEADROOM = 16'h0400;
  localparam logic [CFG_ADDR_W-1:0] A_ADMITTED = 16'h0600;

  typedef enum logic [1:0] {
    RSP_IDLE,
    RSP_WAIT,
    RSP_DATA,
    RSP_HOLD
  } rsp_e;

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------
  rsp_e                                   rsp_r;
  rsp_e                                   rsp_nxt;
  logic                                   cfg_busy_r;
  logic                                   cfg_rd_wait_r;
  logic                                   cfg_done;
  logic                                   cfg_err;
  logic [           31:0]                 cfg_rdata;
  logic                                   cfg_write;
  logic                                   cfg_read;
  logic [ CFG_ADDR_W-1:0]                 cfg_addr;

  logic                                   hit_residue;
  logic                                   hit_ungated;
  logic                                   hit_bound;
  logic                                   hit_headroom;
  logic                                   hit_admitted;
  logic                                   hit_decisions;
  logic [     PORT_W-1:0]                 addr_port;
  logic [    QUEUE_W-1:0]                 addr_queue;
  logic [           31:0]                 res_status;

  // request registers
  logic [   HANDLE_W-1:0]                 req_handle_r;
  logic [     PORT_W-1:0]                 req_port_r;
  logic [    CLASS_W-1:0]                 req_class_r;
  logic                                   req_remove_r;
  logic                                   req_flip_r;
  logic [      LEN_W-1:0]                 req_max_frame_r;
  logic [      FPI_W-1:0]                 req_fpi_r;
  logic [      LAT_W-1:0]                 req_acc_lat_r;
  logic [      LAT_W-1:0]                 req_budget_r;
  logic [  NUM_PORTS-1:0][     LEN_W-1:0] residue_r;
  logic [  NUM_PORTS-1:0][INTERVAL_W-1:0] ungated_cycle_r;

  // decision counters, indexed by reason
  logic [NUM_REASONS-1:0][    STAT_W-1:0] decisions_r;
  logic [     STAT_W-1:0]                 list_accepted_r;
  logic [     STAT_W-1:0]                 list_refused_r;

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------
  assign cfg_addr = i_cfg_req.addr;
  assign cfg_write = i_cfg_req.valid && i_cfg_req.write && !cfg_busy_r && i_init_done;
  assign cfg_read = i_cfg_req.valid && !i_cfg_req.write && !cfg_busy_r && i_init_done;
  assign hit_residue = (cfg_addr[15:5] == A_RESIDUE[15:5]);
  assign hit_ungated = (cfg_addr[15:5] == A_UNGATED_CYCLE[15:5]);
  assign hit_bound = (cfg_addr[15:8] == A_BOUND[15:8]);
  assign hit_headroom = (cfg_addr[15:8] == A_HEADROOM[15:8]);
  assign hit_admitted = (cfg_addr >= A_ADMITTED) && (cfg_addr < (A_ADMITTED + 16'(4 * NUM_STREAMS)));
  assign hit_decisions = (cfg_addr[15:6] == A_ACCEPTED[15:6]) && (cfg_addr[5:2] < 4'(NUM_REASONS));
  assign o_mask_handle = HANDLE_W'((cfg_addr - A_ADMITTED) >> 2);
  assign addr_port = cfg_addr[2+:PORT_W];
  assign addr_queue = cfg_addr[2+:QUEUE_W];
  assign o_push = cfg_write && (cfg_addr == A_REQ_PUSH) && !i_req_full && !i_swap_req;
  assign o_pop = cfg_write && (cfg_addr == A_RES_POP);

  always_comb begin
    res_status        = '0;
    res_status[27:24] = 4'(i_queue_count);
    // result storage is not reset, so an empty FIFO shows zeros
    if (!i_result_empty) begin
      res_status[0]     = 1'b1;
      res_status[1]     = i_result_head.accepted;
      res_status[7:4]   = i_result_head.reason;
      res_status[9:8]   = i_result_head.kind;
      res_status[22:12] = i_result_head.id;
    end
  end

  // --------------------------------------------------------------------------
  // Access
  // --------------------------------------------------------------------------
  // A push that meets a swap request in the same cycle waits one cycle.
  always_comb begin
    cfg_done  = 1'b0;
    cfg_err   = 1'b0;
    cfg_rdata = '0;
    if (cfg_write) begin
      cfg_done = 1'b1;
      if (cfg_addr == A_REQ_PUSH) begin
        cfg_done = !i_swap_req || i_req_full;
        cfg_err  = i_req_full;
      end else if (hit_residue || hit_ungated) begin
        cfg_err = i_reserved[addr_port];
      end else if (!((cfg_addr == A_REQ_HANDLE) || (cfg_addr == A_REQ_CTRL) || (cfg_addr == A_REQ_MAX_FRAME)
                     || (cfg_addr == A_REQ_FPI) || (cfg_addr == A_REQ_ACC_LAT)
                     || (cfg_addr == A_REQ_BUDGET) || (cfg_addr == A_RES_POP))) begin
        cfg_err = 1'b1;
      end
    end else if (cfg_read) begin
      cfg_done = !hit_admitted;
      unique case (cfg_addr)
        A_REQ_HANDLE: cfg_rdata = 32'(req_handle_r);
        A_REQ_CTRL:
        cfg_rdata = 32'({req_flip_r, req_remove_r, 1'b0, req_class_r, 1'b0, req_port_r});
        A_REQ_MAX_FRAME: cfg_rdata = 32'(req_max_frame_r);
        A_REQ_FPI: cfg_rdata = 32'(req_fpi_r);
        A_REQ_ACC_LAT: cfg_rdata = req_acc_lat_r;
        A_REQ_BUDGET: cfg_rdata = req_budget_r;
        A_REQ_PUSH: cfg_rdata = '0;
        A_RES_POP: cfg_rdata = '0;
        A_RES_STATUS: cfg_rdata = res_status;
        A_RES_BOUND_OP: cfg_rdata = i_result_empty ? '0 : i_result_head.bound_oper;
        A_RES_BOUND_AD: cfg_rdata = i_result_empty ? '0 : i_result_head.bound_pend;
        A_BRIDGE_DELAY: cfg_rdata = 32'(BRIDGE_DELAY);
        A_LIST_ACCEPTED: cfg_rdata = list_accepted_r;
        A_LIST_REFUSED: cfg_rdata = list_refused_r;
        default: begin
          if (hit_decisions) begin
            for (int r = 0; r < NUM_REASONS; r++) begin
              if (cfg_addr[5:2] == 4'(r)) begin
                cfg_rdata = decisions_r[r];
              end
            end
          end else if (hit_residue) begin
            cfg_rdata = 32'(residue_r[addr_port]);
          end else if (hit_ungated) begin
            cfg_rdata = 32'(ungated_cycle_r[addr_port]);
          end else if (hit_bound) begin
            cfg_rdata = i_bound[addr_queue[QUEUE_W-1:CLASS_W]][addr_queue[CLASS_W-1:0]];
          end else if (hit_headroom) begin
            cfg_rdata = i_headroom[addr_queue[QUEUE_W-1:CLASS_W]][addr_queue[CLASS_W-1:0]];
          end else if (!hit_admitted) begin
            cfg_err = 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_handle_r    <= '0;
      req_port_r      <= '0;
      req_class_r     <= '0;
      req_remove_r    <= 1'b0;
      req_flip_r      <= 1'b0;
      req_max_frame_r <= '0;
      req_fpi_r       <= '0;
      req_acc_lat_r   <= '0;
      req_budget_r    <= '0;
      residue_r       <= {NUM_PORTS{LEN_W'(143)}};
      ungated_cycle_r <= '0;
    end else if (cfg_write && cfg_done && !cfg_err) begin
      unique case (cfg_addr)
        A_REQ_HANDLE:    req_handle_r <= i_cfg_req.wdata[HANDLE_W-1:0];
        A_REQ_CTRL: begin
          req_port_r   <= i_cfg_req.wdata[2:0];
          req_class_r  <= i_cfg_req.wdata[6:4];
          req_remove_r <= i_cfg_req.wdata[8];
          req_flip_r   <= i_cfg_req.wdata[9];
        end
        A_REQ_MAX_FRAME: req_max_frame_r <= i_cfg_req.wdata[LEN_W-1:0];
        A_REQ_FPI:       req_fpi_r <= i_cfg_req.wdata[FPI_W-1:0];
        A_REQ_ACC_LAT:   req_acc_lat_r <= i_cfg_req.wdata;
        A_REQ_BUDGET:    req_budget_r <= i_cfg_req.wdata;
        default: begin
          if (hit_residue) begin
            residue_r[addr_port] <= i_cfg_req.wdata[LEN_W-1:0];
          end
          if (hit_ungated) begin
            ungated_cycle_r[addr_port] <= i_cfg_req.wdata[INTERVAL_W-1:0];
          end
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Decision counters
  // --------------------------------------------------------------------------
  // Counted as the result enters the result FIFO, so a result seen in
  // RES_STATUS is already counted.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decisions_r     <= '0;
      list_accepted_r <= '0;
      list_refused_r  <= '0;
    end else if (i_result_push) begin
      for (int r = 0; r < NUM_REASONS; r++) begin
        if (i_result_reason == reason_e'(r)) begin
          decisions_r[r] <= decisions_r[r] + 1'b1;
        end
      end
      if ((i_result_kind == KIND_SWAP) && i_result_accepted) begin
        list_accepted_r <= list_accepted_r + 1'b1;
      end
      if ((i_result_kind == KIND_SWAP) && !i_result_accepted) begin
        list_refused_r <= list_refused_r + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Response
  // --------------------------------------------------------------------------
  // ADMITTED reads wait for a cycle without a buffer lookup.
  always_comb begin
    rsp_nxt = rsp_r;
    unique case (rsp_r)
      RSP_IDLE: begin
        if (cfg_read && hit_admitted) begin
          rsp_nxt = RSP_WAIT;
        end else if (cfg_done) begin
          rsp_nxt = RSP_HOLD;
        end
      end
      RSP_WAIT: begin
        if (!i_sel_valid) begin
          rsp_nxt = RSP_DATA;
        end
      end
      RSP_DATA: rsp_nxt = RSP_HOLD;
      default:  rsp_nxt = RSP_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r     <= RSP_IDLE;
      o_cfg_rsp <= '0;
    end else begin
      rsp_r     <= rsp_nxt;
      o_cfg_rsp <= '0;
      if ((rsp_r == RSP_IDLE) && cfg_done) begin
        o_cfg_rsp <= '{ready: 1'b1, err: cfg_err, rdata: cfg_rdata};
      end
      if (rsp_r == RSP_DATA) begin
        o_cfg_rsp <= '{ready: 1'b1, err: 1'b0, rdata: 32'(i_mask)};
      end
    end
  end

  assign cfg_busy_r      = (rsp_r != RSP_IDLE);
  assign cfg_rd_wait_r   = (rsp_r == RSP_WAIT);
  assign o_mask_rd       = cfg_rd_wait_r && !i_sel_valid;
  assign o_residue       = residue_r;
  assign o_ungated_cycle = ungated_cycle_r;

  always_comb begin
    o_request           = '0;
    o_request.kind      = req_remove_r ? KIND_REMOVE : KIND_ADD;
    o_request.handle    = req_handle_r;
    o_request.port      = req_port_r;
    o_request.tclass    = req_class_r;
    o_request.flip      = req_flip_r;
    o_request.max_frame = req_max_frame_r;
    o_request.fpi       = req_fpi_r;
    o_request.acc_lat   = req_acc_lat_r;
    o_request.budget    = req_budget_r;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_cfg_one_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg_rsp.ready |=> !o_cfg_rsp.ready);
  a_push_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_push |-> !i_swap_req && !i_req_full);
  a_no_access_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                          !i_init_done |-> !o_push && !o_pop && !o_mask_rd);

  // decision counters against a count of every result written
  logic [STAT_W-1:0] results_written_r;
  logic [STAT_W-1:0] decisions_sum;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      results_written_r <= '0;
    end else if (i_result_push) begin
      results_written_r <= results_written_r + 1'b1;
    end
  end

  always_comb begin
    decisions_sum = '0;
    for (int r = 0; r < NUM_REASONS; r++) begin
      decisions_sum = decisions_sum + decisions_r[r];
    end
  end

  a_decisions_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decisions_sum == results_written_r);
  a_reason_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_push |-> (32'(i_result_reason) < NUM_REASONS)
                        && (i_result_accepted == (i_result_reason == REASON_OK)));
`endif

endmodule
