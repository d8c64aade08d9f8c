// ============================================================================
// rbt_admit.sv : hardware admission controller
// ============================================================================
module rbt_admit
  import rbt_pkg::*;
  import rbt_admit_pkg::*;
#(
    parameter bit PREEMPT_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // admitted egress ports per handle, answered one cycle after the request
    input  logic                 i_sel_valid,
    input  logic [ HANDLE_W-1:0] i_sel_handle,
    output logic [NUM_PORTS-1:0] o_sel_admitted,

    // stream table flip and restore
    output logic o_flip,
    output logic o_flip_pending,
    output logic o_table_restore,
    input  logic i_table_busy,

    // scheduler
    output logic                                                    o_sum_req,
    output logic      [     PORT_W-1:0]                             o_sum_port,
    output bank_e                                                   o_sum_bank,
    input  list_sum_t [NUM_CLASSES-1:0]                             i_sum,
    input  logic                                                    i_swap_req,
    input  logic      [     PORT_W-1:0]                             i_swap_port,
    output logic                                                    o_swap_ack,
    output logic      [     PORT_W-1:0]                             o_swap_ack_port,
    output logic                                                    o_swap_ok,
    output logic      [  NUM_PORTS-1:0]                             o_port_reserved,
    input  logic      [  NUM_PORTS-1:0][NUM_CLASSES-1:0]            i_express_map,
    input  logic      [  NUM_PORTS-1:0][NUM_CLASSES-1:0][LEN_W-1:0] i_qmax_sdu,
    input  logic      [  NUM_PORTS-1:0][NUM_CLASSES-1:0]            i_shaped_map,

    // buffer demotion settings
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] i_reserved_classes,
    input logic [NUM_PORTS-1:0][    CLASS_W-1:0] i_be_class,

    output logic     o_init_done,
    input  cfg_req_t i_cfg_req,
    output cfg_rsp_t o_cfg_rsp,
    output logic     o_irq_admit
);

  // --------------------------------------------------------------------------
  // Types and declarations
  // --------------------------------------------------------------------------
  localparam int unsigned SUM_W = 44;
  localparam int unsigned MULT_W = WIRE_W + FPI_W;
  localparam int unsigned COUNT_W = HANDLE_W + 1;
  localparam int unsigned QCOUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned RCOUNT_W = $clog2(RES_DEPTH + 1);
  localparam int unsigned ENTRY_W = NUM_PORTS + $bits(reservation_t);

  typedef enum logic [3:0] {
    CT_INIT,
    CT_IDLE,
    CT_READ,
    CT_SUMMARY,
    CT_ADMIN,
    CT_MULTIPLY,
    CT_CHECK,
    CT_CALC,
    CT_DECIDE,
    CT_COMMIT,
    CT_RESCAN,
    CT_RESULT
  } ctrl_e;

  typedef struct packed {
    logic [NUM_PORTS-1:0] mask;
    reservation_t         rsv;
  } entry_t;

  ctrl_e                                                             ctrl_r;
  ctrl_e                                                             ctrl_nxt;
  logic      [           HANDLE_W-1:0]                               index_r;
  logic      [           HANDLE_W-1:0]                               index_nxt;
  logic      [             HANDLE_W:0]                               scan_r;

  request_t                                                          cur_r;
  entry_t                                                            entry_r;
  logic      [            CLASS_W-1:0]                               class_r;
  list_sum_t [        NUM_CLASSES-1:0]                               sum_oper_r;
  list_sum_t [        NUM_CLASSES-1:0]                               sum_admin_r;
  logic      [             MULT_W-1:0]                               product_r;
  logic      [       WIRE_W+FPI_W-1:0]                               multiplicand_r;
  logic      [              FPI_W-1:0]                               multiplier_r;
  logic      [                    4:0]                               mult_count_r;
  logic                                                              accepted_r;
  reason_e                                                           reason_r;
  logic      [              LAT_W-1:0]                               scan_min_r;
  logic                                                              scan_valid_r;

  logic      [          NUM_PORTS-1:0][NUM_CLASSES-1:0][  SUM_W-1:0] burst_sum_r;
  logic      [          NUM_PORTS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] count_r;
  logic      [          NUM_PORTS-1:0][NUM_CLASSES-1:0][  LAT_W-1:0] headroom_r;
  logic      [          NUM_PORTS-1:0][NUM_CLASSES-1:0][  LAT_W-1:0] bound_r;
  logic      [          NUM_PORTS-1:0][      LEN_W-1:0]              residue_r;
  logic      [          NUM_PORTS-1:0]                               reserved_r;

  // request registers
  logic      [           HANDLE_W-1:0]                               req_handle_r;
  logic      [             PORT_W-1:0]                               req_port_r;
  logic      [            CLASS_W-1:0]                               req_class_r;
  logic                                                              req_remove_r;
  logic                                                              req_flip_r;
  logic      [              LEN_W-1:0]                               req_max_frame_r;
  logic      [              FPI_W-1:0]                               req_fpi_r;
  logic      [              LAT_W-1:0]                               req_acc_lat_r;
  logic      [              LAT_W-1:0]                               req_budget_r;

  // queues
  logic                                                              queue_push;
  request_t                                                          queue_in;
  logic                                                              queue_full;
  logic                                                              queue_pop;
  request_t                                                          queue_head;
  logic                                                              queue_empty;
  logic      [           QCOUNT_W-1:0]                               queue_count;
  logic      [$clog2(REQ_DEPTH+1)-1:0]                               req_count_r;
  logic      [           QCOUNT_W-1:0]                               flip_count_r;

  logic                                                              result_push;
  result_t                                                           result_in;
  logic                                                              result_full;
  logic                                                              result_pop;
  result_t                                                           result_head;
  logic                                                              result_empty;
  logic      [           RCOUNT_W-1:0]                               result_count;

  // RAM ports
  logic                                                              entry_wr_en;
  logic      [           HANDLE_W-1:0]                               entry_wr_addr;
  entry_t                                                            entry_wr_data;
  logic                                                              entry_rd_en;
  logic      [           HANDLE_W-1:0]                               entry_rd_addr;
  entry_t                                                            entry_rd_data;
  logic                                                              mask_rd_en;
  logic      [           HANDLE_W-1:0]                               mask_rd_addr;
  logic      [          NUM_PORTS-1:0]                               mask_rd_data;

  // bound calculator
  logic                                                              calc_start;
  logic                                                              calc_busy_r;
  logic                                                              calc_ran_r;
  logic                                                              calc_done;
  logic      [        NUM_CLASSES-1:0][      LAT_W-1:0]              calc_burst_sum;
  logic      [        NUM_CLASSES-1:0][      LAT_W-1:0]              calc_burst_sum_r;
  logic      [              LAT_W-1:0]                               calc_new_burst;
  logic      [              LAT_W-1:0]                               calc_new_burst_r;
  bound_t    [        NUM_CLASSES-1:0]                               calc_oper;
  bound_t    [        NUM_CLASSES-1:0]                               calc_pend;
  bound_t    [        NUM_CLASSES-1:0]                               calc_force;

  // register access
  typedef enum logic [1:0] {
    RSP_IDLE,
    RSP_WAIT,
    RSP_DATA,
    RSP_HOLD
  } rsp_e;

  rsp_e                  rsp_r;
  rsp_e                  rsp_nxt;
  logic                  cfg_busy_r;
  logic                  cfg_rd_wait_r;
  logic                  cfg_rd_issue;
  logic                  cfg_done;
  logic                  cfg_err;
  logic [          31:0] cfg_rdata;
  logic                  cfg_write;
  logic                  cfg_read;
  logic [CFG_ADDR_W-1:0] cfg_addr;
  logic [  HANDLE_W-1:0] cfg_handle;
  logic                  cfg_push;
  logic                  req_full;
  logic                  cfg_pop;

  function automatic logic [NUM_CLASSES-1:0] at_or_above(input logic [CLASS_W-1:0] tclass);
    return ~((NUM_CLASSES'(1) << tclass) - 1'b1);
  endfunction

  // --------------------------------------------------------------------------
  // Tables
  // --------------------------------------------------------------------------
  rbt_ram_1r1w #(
      .DEPTH(NUM_STREAMS),
      .WIDTH(ENTRY_W)
  ) u_entry_ram (
      .i_clk    (i_clk),
      .i_wr_en  (entry_wr_en),
      .i_wr_addr(entry_wr_addr),
      .i_wr_data(entry_wr_data),
      .i_rd_en  (entry_rd_en),
      .i_rd_addr(entry_rd_addr),
      .o_rd_data(entry_rd_data)
  );

  // Copy of the port masks, read by the buffer admission stage
  rbt_ram_1r1w #(
      .DEPTH(NUM_STREAMS),
      .WIDTH(NUM_PORTS)
  ) u_mask_ram (
      .i_clk    (i_clk),
      .i_wr_en  (entry_wr_en),
      .i_wr_addr(entry_wr_addr),
      .i_wr_data(entry_wr_data.mask),
      .i_rd_en  (mask_rd_en),
      .i_rd_addr(mask_rd_addr),
      .o_rd_data(mask_rd_data)
  );

  assign cfg_rd_issue   = cfg_rd_wait_r && !i_sel_valid;
  assign mask_rd_en     = i_sel_valid || cfg_rd_issue;
  assign mask_rd_addr   = i_sel_valid ? i_sel_handle : cfg_handle;
  assign o_sel_admitted = mask_rd_data;

  // --------------------------------------------------------------------------
  // Request queue and result FIFO
  // --------------------------------------------------------------------------
  always_comb begin
    queue_push = i_swap_req || cfg_push;
    queue_in   = '0;
    if (i_swap_req) begin
      queue_in.kind = KIND_SWAP;
      queue_in.port = i_swap_port;
    end else begin
      queue_in.kind      = req_remove_r ? KIND_REMOVE : KIND_ADD;
      queue_in.handle    = req_handle_r;
      queue_in.port      = req_port_r;
      queue_in.tclass    = req_class_r;
      queue_in.flip      = req_flip_r;
      queue_in.max_frame = req_max_frame_r;
      queue_in.fpi       = req_fpi_r;
      queue_in.acc_lat   = req_acc_lat_r;
      queue_in.budget    = req_budget_r;
    end
  end

  rbt_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(request_t))
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (queue_push),
      .i_data (queue_in),
      .o_full (queue_full),
      .i_pop  (queue_pop),
      .o_data (queue_head),
      .o_empty(queue_empty),
      .o_count(queue_count)
  );

  rbt_fifo #(
      .DEPTH(RES_DEPTH),
      .WIDTH($bits(result_t))
  ) u_results (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (result_push),
      .i_data (result_in),
      .o_full (result_full),
      .i_pop  (result_pop),
      .o_data (result_head),
      .o_empty(result_empty),
      .o_count(result_count)
  );

  assign queue_pop  = (ctrl_r == CT_IDLE) && !queue_empty && !result_full;
  assign result_pop = cfg_pop && !result_empty;

  always_comb begin
    result_in = '0;
    result_in.kind = cur_r.kind;
    result_in.accepted = accepted_r;
    result_in.reason = reason_r;
    result_in.id         = (cur_r.kind == KIND_SWAP) ? (HANDLE_W + 1)'(cur_r.port) : (HANDLE_W + 1)'(cur_r.handle);
    if ((cur_r.kind != KIND_SWAP) && calc_ran_r) begin
      result_in.bound_oper = calc_oper[class_r].value;
      result_in.bound_pend = calc_pend[class_r].value;
    end
  end

  // --------------------------------------------------------------------------
  // Controller
  // --------------------------------------------------------------------------
  logic              reserved_at_port;
  logic              rescan_needed;
  reason_e           check_reason;
  reason_e           decide_reason;
  logic              params_differ;
  logic    [LAT_W:0] need;
  logic              breaks;
  logic              table_ready;

  assign reserved_at_port = reserved_r[cur_r.port];
  assign rescan_needed    = (count_r[cur_r.port][class_r] != COUNT_W'(1))
                          && (headroom_r[cur_r.port][class_r] == (entry_r.rsv.budget - entry_r.rsv.acc_lat));
  assign table_ready = !i_table_busy;
  assign params_differ = (entry_r.rsv.tclass != cur_r.tclass) || (entry_r.rsv.max_frame != cur_r.max_frame)
                       || (entry_r.rsv.fpi != cur_r.fpi) || (entry_r.rsv.acc_lat != cur_r.acc_lat)
                       || (entry_r.rsv.budget != cur_r.budget);

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (calc_pend[c].infinite || calc_oper[c].infinite) begin
        calc_force[c] = '{infinite : 1'b1, value: LAT_INF};
      end else if (calc_pend[c].value > calc_oper[c].value) begin
        calc_force[c] = calc_pend[c];
      end else begin
        calc_force[c] = calc_oper[c];
      end
    end
  end

  always_comb begin
    need   = (LAT_W + 1)'(cur_r.acc_lat) + (LAT_W + 1)'(calc_force[class_r].value);
    breaks = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if ((count_r[cur_r.port][c] != '0) && ((cur_r.kind == KIND_SWAP) || (CLASS_W'(c) <= class_r))) begin
        if (calc_force[c].infinite || (calc_force[c].value > headroom_r[cur_r.port][c])) begin
          breaks = 1'b1;
        end
      end
    end
  end

  always_comb begin
    decide_reason = REASON_OK;
    if (cur_r.kind == KIND_ADD) begin
      if (calc_force[class_r].infinite) begin
        decide_reason = REASON_INFINITE;
      end else if (need > (LAT_W + 1)'(cur_r.budget)) begin
        decide_reason = REASON_BUDGET;
      end else if (breaks) begin
        decide_reason = REASON_BREAKS;
      end
    end else if ((cur_r.kind == KIND_SWAP) && breaks) begin
      decide_reason = REASON_BREAKS;
    end
  end

  always_comb begin
    check_reason = REASON_OK;
    unique case (cur_r.kind)
      KIND_ADD: begin
        if (!i_reserved_classes[cur_r.port][cur_r.tclass] || (cur_r.tclass <= i_be_class[cur_r.port])
            || (cur_r.fpi == '0)) begin
          check_reason = REASON_BAD_REQUEST;
        end else if (|(i_shaped_map[cur_r.port] & at_or_above(cur_r.tclass))) begin
          check_reason = REASON_SHAPED;
        end else if (entry_r.mask[cur_r.port] || ((entry_r.mask != '0) && params_differ)) begin
          check_reason = REASON_DUPLICATE;
        end
      end
      KIND_REMOVE: begin
        if (!entry_r.mask[cur_r.port]) begin
          check_reason = REASON_UNKNOWN;
        end
      end
      default: begin
        if (reserved_at_port && (sum_admin_r[0].cycle_time != sum_oper_r[0].cycle_time)) begin
          check_reason = REASON_CYCLE;
        end
      end
    endcase
  end

  always_comb begin
    ctrl_nxt  = ctrl_r;
    index_nxt = index_r;
    unique case (ctrl_r)
      CT_INIT: begin
        index_nxt = index_r + 1'b1;
        if (index_r == HANDLE_W'(NUM_STREAMS - 1)) begin
          ctrl_nxt = CT_IDLE;
        end
      end
      CT_IDLE: begin
        if (queue_pop) begin
          ctrl_nxt = CT_READ;
        end
      end
      CT_READ: ctrl_nxt = CT_SUMMARY;
      CT_SUMMARY: ctrl_nxt = CT_ADMIN;
      CT_ADMIN: ctrl_nxt = CT_MULTIPLY;
      CT_MULTIPLY: begin
        if (mult_count_r == '0) begin
          ctrl_nxt = CT_CHECK;
        end
      end
      CT_CHECK: begin
        if (check_reason != REASON_OK) begin
          ctrl_nxt = CT_RESULT;
        end else if (cur_r.kind == KIND_REMOVE) begin
          ctrl_nxt = CT_COMMIT;
        end else begin
          ctrl_nxt = CT_CALC;
        end
      end
      CT_CALC: begin
        if (calc_done) begin
          ctrl_nxt = CT_DECIDE;
        end
      end
      CT_DECIDE: begin
        if (cur_r.kind == KIND_ADD) begin
          ctrl_nxt = CT_COMMIT;
        end else begin
          ctrl_nxt = CT_RESULT;
        end
      end
      CT_COMMIT: begin
        if (!accepted_r || (cur_r.kind == KIND_SWAP)) begin
          ctrl_nxt = CT_RESULT;
        end else if (!cur_r.flip || table_ready) begin
          if (cur_r.kind == KIND_REMOVE) begin
            ctrl_nxt = rescan_needed ? CT_RESCAN : CT_CALC;
          end else begin
            ctrl_nxt = CT_RESULT;
          end
        end
      end
      CT_RESCAN: begin
        if (scan_r[HANDLE_W] && !scan_valid_r) begin
          ctrl_nxt = CT_CALC;
        end
      end
      CT_RESULT: begin
        if (!cur_r.flip || accepted_r || table_ready) begin
          ctrl_nxt = CT_IDLE;
        end
      end
      default: ctrl_nxt = CT_IDLE;
    endcase
  end

  // Removal goes through CALC after its commit, and DECIDE then only stores bounds.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r  <= CT_INIT;
      index_r <= '0;
    end else begin
      ctrl_r  <= ctrl_nxt;
      index_r <= index_nxt;
    end
  end

  // --------------------------------------------------------------------------
  // Request state
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_r        <= '0;
      class_r      <= '0;
      accepted_r   <= 1'b0;
      reason_r     <= REASON_OK;
      mult_count_r <= '0;
    end else begin
      unique case (ctrl_r)
        CT_IDLE: begin
          if (queue_pop) begin
            cur_r      <= queue_head;
            class_r    <= queue_head.tclass;
            accepted_r <= 1'b1;
            reason_r   <= REASON_OK;
          end
        end
        CT_SUMMARY: begin
          entry_r    <= entry_rd_data;
          sum_oper_r <= i_sum;
        end
        CT_ADMIN: begin
          sum_admin_r <= i_sum;
          if (cur_r.kind == KIND_REMOVE) begin
            class_r <= entry_r.rsv.tclass;
            multiplicand_r <= (WIRE_W + FPI_W)'(wire_time(
                (LEN_W + 1)'(entry_r.rsv.max_frame), is_fast_port(cur_r.port)
            ));
            multiplier_r <= entry_r.rsv.fpi;
          end else begin
            multiplicand_r <= (WIRE_W + FPI_W)'(wire_time(
                (LEN_W + 1)'(cur_r.max_frame), is_fast_port(cur_r.port)
            ));
            multiplier_r <= cur_r.fpi;
          end
          product_r    <= '0;
          mult_count_r <= 5'(FPI_W);
        end
        CT_MULTIPLY: begin
          if (mult_count_r != '0) begin
            if (multiplier_r[0]) begin
              product_r <= product_r + multiplicand_r;
            end
            multiplicand_r <= multiplicand_r << 1;
            multiplier_r   <= multiplier_r >> 1;
            mult_count_r   <= mult_count_r - 1'b1;
          end
        end
        CT_CHECK: begin
          if (check_reason != REASON_OK) begin
            accepted_r <= 1'b0;
            reason_r   <= check_reason;
          end
        end
        CT_DECIDE: begin
          if (decide_reason != REASON_OK) begin
            accepted_r <= 1'b0;
            reason_r   <= decide_reason;
          end
        end
        default: ;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Rescan of the least headroom after a removal
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_r       <= '0;
      scan_valid_r <= 1'b0;
      scan_min_r   <= LAT_INF;
    end else begin
      scan_valid_r <= (ctrl_r == CT_RESCAN) && !scan_r[HANDLE_W];
      if (ctrl_r != CT_RESCAN) begin
        scan_r     <= '0;
        scan_min_r <= LAT_INF;
      end else begin
        if (!scan_r[HANDLE_W]) begin
          scan_r <= scan_r + 1'b1;
        end
        if (scan_valid_r && entry_rd_data.mask[cur_r.port] && (entry_rd_data.rsv.tclass == class_r)
            && ((entry_rd_data.rsv.budget - entry_rd_data.rsv.acc_lat) < scan_min_r)) begin
          scan_min_r <= entry_rd_data.rsv.budget - entry_rd_data.rsv.acc_lat;
        end
      end
    end
  end

  always_comb begin
    entry_rd_en   = (ctrl_r == CT_READ) || ((ctrl_r == CT_RESCAN) && !scan_r[HANDLE_W]);
    entry_rd_addr = (ctrl_r == CT_RESCAN) ? scan_r[HANDLE_W-1:0] : cur_r.handle;
  end

  // --------------------------------------------------------------------------
  // Commit
  // --------------------------------------------------------------------------
  logic commit_now;

  assign commit_now = (ctrl_r == CT_COMMIT) && accepted_r && (cur_r.kind != KIND_SWAP)
                    && (!cur_r.flip || table_ready);

  always_comb begin
    entry_wr_en   = (ctrl_r == CT_INIT) || commit_now;
    entry_wr_addr = (ctrl_r == CT_INIT) ? index_r : cur_r.handle;
    entry_wr_data = '0;
    if (commit_now) begin
      if (cur_r.kind == KIND_ADD) begin
        entry_wr_data.mask          = entry_r.mask | (NUM_PORTS'(1) << cur_r.port);
        entry_wr_data.rsv.tclass    = cur_r.tclass;
        entry_wr_data.rsv.max_frame = cur_r.max_frame;
        entry_wr_data.rsv.fpi       = cur_r.fpi;
        entry_wr_data.rsv.acc_lat   = cur_r.acc_lat;
        entry_wr_data.rsv.budget    = cur_r.budget;
      end else begin
        entry_wr_data      = entry_r;
        entry_wr_data.mask = entry_r.mask & ~(NUM_PORTS'(1) << cur_r.port);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_sum_r <= '0;
      count_r     <= '0;
      headroom_r  <= '1;
      bound_r     <= '1;
      reserved_r  <= '0;
    end else begin
      if (commit_now && (cur_r.kind == KIND_ADD)) begin
        burst_sum_r[cur_r.port][class_r] <= burst_sum_r[cur_r.port][class_r] + SUM_W'(product_r);
        count_r[cur_r.port][class_r]     <= count_r[cur_r.port][class_r] + 1'b1;
        reserved_r[cur_r.port]           <= 1'b1;
        if ((cur_r.budget - cur_r.acc_lat) < headroom_r[cur_r.port][class_r]) begin
          headroom_r[cur_r.port][class_r] <= cur_r.budget - cur_r.acc_lat;
        end
      end
      if (commit_now && (cur_r.kind == KIND_REMOVE)) begin
        burst_sum_r[cur_r.port][class_r] <= burst_sum_r[cur_r.port][class_r] - SUM_W'(product_r);
        count_r[cur_r.port][class_r]     <= count_r[cur_r.port][class_r] - 1'b1;
        if (count_r[cur_r.port][class_r] == COUNT_W'(1)) begin
          headroom_r[cur_r.port][class_r] <= LAT_INF;
        end
      end
      if ((ctrl_r == CT_RESCAN) && scan_r[HANDLE_W] && !scan_valid_r) begin
        headroom_r[cur_r.port][class_r] <= scan_min_r;
      end
      if ((ctrl_r == CT_RESULT) && (cur_r.kind == KIND_REMOVE)) begin
        reserved_r[cur_r.port] <= |count_r[cur_r.port];
      end
      if ((ctrl_r == CT_DECIDE) && accepted_r && (decide_reason == REASON_OK)) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          bound_r[cur_r.port][c] <= calc_force[c].value;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Bound calculator
  // --------------------------------------------------------------------------
  // The port's burst sums and the new burst are registered ahead of the
  // bound pipeline. Neither changes while it runs, and it reads them first
  // ten cycles after its start.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      calc_burst_sum[c] = (burst_sum_r[cur_r.port][c] > SUM_W'(LAT_MAX)) ?
          LAT_MAX : burst_sum_r[cur_r.port][c][LAT_W-1:0];
    end
    calc_new_burst = (product_r > MULT_W'(LAT_MAX)) ? LAT_MAX : product_r[LAT_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    calc_burst_sum_r <= calc_burst_sum;
    calc_new_burst_r <= calc_new_burst;
  end

  assign calc_start = (ctrl_r == CT_CALC) && !calc_busy_r && !calc_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      calc_busy_r <= 1'b0;
      calc_ran_r  <= 1'b0;
    end else begin
      if (calc_start) begin
        calc_busy_r <= 1'b1;
        calc_ran_r  <= 1'b1;
      end else if (calc_done) begin
        calc_busy_r <= 1'b0;
      end
      if (queue_pop) begin
        calc_ran_r <= 1'b0;
      end
    end
  end

  rbt_admit_calc #(
      .PREEMPT_EN(PREEMPT_EN)
  ) u_calc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (calc_start),
      .i_fast      (is_fast_port(cur_r.port)),
      .i_qmax_sdu  (i_qmax_sdu[cur_r.port]),
      .i_express   (i_express_map[cur_r.port]),
      .i_residue   (residue_r[cur_r.port]),
      .i_burst_sum (calc_burst_sum_r),
      .i_new_valid (cur_r.kind == KIND_ADD),
      .i_new_class (class_r),
      .i_new_burst (calc_new_burst_r),
      .i_sum_oper  (sum_oper_r),
      .i_sum_admin (sum_admin_r),
      .o_done      (calc_done),
      .o_bound_oper(calc_oper),
      .o_bound_pend(calc_pend)
  );

  // --------------------------------------------------------------------------
  // Links to the scheduler and stream table
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flip_count_r <= '0;
      req_count_r  <= '0;
    end else begin
      flip_count_r <= flip_count_r + QCOUNT_W'(cfg_push && req_flip_r && !i_swap_req)
                    - QCOUNT_W'((ctrl_r == CT_RESULT) && (ctrl_nxt == CT_IDLE) && cur_r.flip);
      req_count_r <= req_count_r + ($clog2(
          REQ_DEPTH + 1
      ))'(cfg_push && !i_swap_req) - ($clog2(
          REQ_DEPTH + 1
      ))'(queue_pop && (queue_head.kind != KIND_SWAP));
    end
  end

  assign o_sum_req       = (ctrl_r == CT_READ) || (ctrl_r == CT_SUMMARY);
  assign o_sum_port      = cur_r.port;
  assign o_sum_bank      = (ctrl_r == CT_SUMMARY) ? BANK_ADMIN : BANK_OPER;
  assign o_flip          = commit_now && cur_r.flip;
  assign o_table_restore = (ctrl_r == CT_RESULT) && cur_r.flip && !accepted_r && table_ready;
  assign o_flip_pending  = (flip_count_r != '0);
  assign o_swap_ack      = (ctrl_r == CT_RESULT) && (cur_r.kind == KIND_SWAP);
  assign o_swap_ack_port = cur_r.port;
  assign o_swap_ok       = accepted_r;
  assign o_port_reserved = reserved_r;
  assign o_irq_admit     = result_push;
  assign o_init_done     = (ctrl_r != CT_INIT);
  assign result_push     = (ctrl_r == CT_RESULT) && (ctrl_nxt == CT_IDLE);

  // --------------------------------------------------------------------------
  // Registers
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
  localparam logic [CFG_ADDR_W-1:0] A_RESIDUE = 16'h0100;
  localparam logic [CFG_ADDR_W-1:0] A_BOUND = 16'h0200;
  localparam logic [CFG_ADDR_W-1:0] A_HEADROOM = 16'h0400;
  localparam logic [CFG_ADDR_W-1:0] A_ADMITTED = 16'h0600;

  logic               hit_residue;
  logic               hit_bound;
  logic               hit_headroom;
  logic               hit_admitted;
  logic [ PORT_W-1:0] addr_port;
  logic [QUEUE_W-1:0] addr_queue;
  logic [       31:0] res_status;

  assign cfg_addr = i_cfg_req.addr;
  assign cfg_write = i_cfg_req.valid && i_cfg_req.write && !cfg_busy_r && o_init_done;
  assign cfg_read = i_cfg_req.valid && !i_cfg_req.write && !cfg_busy_r && o_init_done;
  assign hit_residue = (cfg_addr[15:5] == A_RESIDUE[15:5]);
  assign hit_bound = (cfg_addr[15:8] == A_BOUND[15:8]);
  assign hit_headroom = (cfg_addr[15:8] == A_HEADROOM[15:8]);
  assign hit_admitted = (cfg_addr >= A_ADMITTED) && (cfg_addr < (A_ADMITTED + 16'(4 * NUM_STREAMS)));
  assign cfg_handle = HANDLE_W'((cfg_addr - A_ADMITTED) >> 2);
  assign addr_port = cfg_addr[2+:PORT_W];
  assign addr_queue = cfg_addr[2+:QUEUE_W];
  assign req_full = (32'(req_count_r) == REQ_DEPTH);
  assign cfg_push = cfg_write && (cfg_addr == A_REQ_PUSH) && !req_full && !i_swap_req;
  assign cfg_pop = cfg_write && (cfg_addr == A_RES_POP);

  always_comb begin
    res_status        = '0;
    res_status[27:24] = 4'(queue_count);
    // result storage is not reset, so an empty FIFO shows zeros
    if (!result_empty) begin
      res_status[0]     = 1'b1;
      res_status[1]     = result_head.accepted;
      res_status[7:4]   = result_head.reason;
      res_status[9:8]   = result_head.kind;
      res_status[22:12] = result_head.id;
    end
  end

  // A push that meets a swap request in the same cycle waits one cycle.
  always_comb begin
    cfg_done  = 1'b0;
    cfg_err   = 1'b0;
    cfg_rdata = '0;
    if (cfg_write) begin
      cfg_done = 1'b1;
      if (cfg_addr == A_REQ_PUSH) begin
        cfg_done = !i_swap_req || req_full;
        cfg_err  = req_full;
      end else if (hit_residue) begin
        cfg_err = reserved_r[addr_port];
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
        A_RES_BOUND_OP: cfg_rdata = result_empty ? '0 : result_head.bound_oper;
        A_RES_BOUND_AD: cfg_rdata = result_empty ? '0 : result_head.bound_pend;
        A_BRIDGE_DELAY: cfg_rdata = 32'(BRIDGE_DELAY);
        default: begin
          if (hit_residue) begin
            cfg_rdata = 32'(residue_r[addr_port]);
          end else if (hit_bound) begin
            cfg_rdata = bound_r[addr_queue[QUEUE_W-1:CLASS_W]][addr_queue[CLASS_W-1:0]];
          end else if (hit_headroom) begin
            cfg_rdata = headroom_r[addr_queue[QUEUE_W-1:CLASS_W]][addr_queue[CLASS_W-1:0]];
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
        end
      endcase
    end
  end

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
        o_cfg_rsp <= '{ready: 1'b1, err: 1'b0, rdata: 32'(mask_rd_data)};
      end
    end
  end

  assign cfg_busy_r    = (rsp_r != RSP_IDLE);
  assign cfg_rd_wait_r = (rsp_r == RSP_WAIT);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_push |-> !queue_full);
  a_one_swap_per_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_swap_req |-> queue_count < QCOUNT_W'(QUEUE_DEPTH));
  a_flip_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flip |-> !i_table_busy);
  a_count_nonneg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit_now && (cur_r.kind == KIND_REMOVE) |-> count_r[cur_r.port][class_r] != '0);
  a_result_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      result_push |-> 32'(result_count) < RES_DEPTH);
  a_cfg_one_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg_rsp.ready |=> !o_cfg_rsp.ready);
  a_calc_inputs_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      calc_busy_r |-> calc_burst_sum_r == calc_burst_sum && calc_new_burst_r == calc_new_burst);
`endif

endmodule
