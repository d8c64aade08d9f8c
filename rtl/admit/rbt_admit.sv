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
  localparam int unsigned MULT_W = WIRE_W + FPI_W;

  typedef enum logic [3:0] {
    CT_INIT,
    CT_IDLE,
    CT_READ,
    CT_SUMMARY,
    CT_ADMIN,
    CT_MULTIPLY,
    CT_CHECK,
    CT_CALC,
    CT_FORCE,
    CT_WEIGH,
    CT_DECIDE,
    CT_COMMIT,
    CT_RESCAN,
    CT_RESULT
  } ctrl_e;

  ctrl_e                                                      ctrl_r;
  ctrl_e                                                      ctrl_nxt;
  logic      [    HANDLE_W-1:0]                               index_r;
  logic      [    HANDLE_W-1:0]                               index_nxt;
  logic      [      HANDLE_W:0]                               scan_r;

  request_t                                                   cur_r;
  entry_t                                                     entry_r;
  logic      [     CLASS_W-1:0]                               class_r;
  list_sum_t [ NUM_CLASSES-1:0]                               sum_oper_r;
  list_sum_t [ NUM_CLASSES-1:0]                               sum_admin_r;
  logic      [      MULT_W-1:0]                               product_r;
  logic      [WIRE_W+FPI_W-1:0]                               multiplicand_r;
  logic      [       FPI_W-1:0]                               multiplier_r;
  logic      [             4:0]                               mult_count_r;
  logic                                                       accepted_r;
  reason_e                                                    reason_r;
  logic      [       LAT_W-1:0]                               scan_min_r;
  logic                                                       scan_valid_r;
  logic                                                       scan_hit_r;
  logic      [       LAT_W-1:0]                               scan_budget_r;
  logic      [       LAT_W-1:0]                               scan_acc_r;
  logic                                                       scan_room_valid_r;
  logic      [       LAT_W-1:0]                               scan_room_r;
  logic                                                       scan_busy;

  logic      [   NUM_PORTS-1:0][NUM_CLASSES-1:0][  SUM_W-1:0] burst_sum;
  logic      [   NUM_PORTS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] count;
  logic      [   NUM_PORTS-1:0][NUM_CLASSES-1:0][  LAT_W-1:0] headroom;
  logic      [   NUM_PORTS-1:0][NUM_CLASSES-1:0][  LAT_W-1:0] bound_r;
  logic      [   NUM_PORTS-1:0][      LEN_W-1:0]              residue;
  logic      [   NUM_PORTS-1:0][ INTERVAL_W-1:0]              ungated_cycle;
  logic      [   NUM_PORTS-1:0]                               reserved;
  logic      [   NUM_PORTS-1:0]                               add_pending;
  logic      [   NUM_PORTS-1:0]                               locked;

  // settings and tables of the request port
  logic      [ NUM_CLASSES-1:0][      LEN_W-1:0]              port_qmax_r;
  logic      [ NUM_CLASSES-1:0]                               port_express_r;
  logic      [       LEN_W-1:0]                               port_residue_r;
  logic      [  INTERVAL_W-1:0]                               port_ungated_r;
  logic      [ NUM_CLASSES-1:0][      SUM_W-1:0]              port_burst_r;
  logic      [ NUM_CLASSES-1:0][      LAT_W-1:0]              port_headroom_r;
  logic      [ NUM_CLASSES-1:0]                               port_held_r;

  // queues
  logic                                                       cfg_push;
  request_t                                                   cfg_request;
  logic                                                       req_full;
  logic                                                       queue_pop;
  request_t                                                   queue_head;
  logic                                                       queue_empty;
  logic      [    QCOUNT_W-1:0]                               queue_count;
  logic                                                       result_push;
  result_t                                                    result_in;
  logic                                                       result_full;
  logic                                                       cfg_pop;
  result_t                                                    result_head;
  logic                                                       result_empty;

  // tables
  logic                                                       entry_rd_en;
  logic      [    HANDLE_W-1:0]                               entry_rd_addr;
  entry_t                                                     entry_rd_data;
  logic                                                       mask_rd_en;
  logic      [    HANDLE_W-1:0]                               mask_rd_addr;
  logic      [   NUM_PORTS-1:0]                               mask_rd_data;
  logic                                                       cfg_rd_issue;
  logic      [    HANDLE_W-1:0]                               cfg_handle;

  // bound calculator
  logic                                                       calc_start;
  logic                                                       calc_busy_r;
  logic                                                       calc_ran_r;
  logic                                                       calc_done;
  logic      [ NUM_CLASSES-1:0][    BURST_W-1:0]              calc_burst_sum;
  logic      [ NUM_CLASSES-1:0][    BURST_W-1:0]              calc_burst_sum_r;
  logic      [     BURST_W-1:0]                               calc_new_burst;
  logic      [     BURST_W-1:0]                               calc_new_burst_r;
  bound_t    [ NUM_CLASSES-1:0]                               calc_oper;
  bound_t    [ NUM_CLASSES-1:0]                               calc_pend;
  bound_t    [ NUM_CLASSES-1:0]                               calc_force;
  bound_t    [ NUM_CLASSES-1:0]                               calc_force_r;
  bound_t                                                     own_force_r;

  // checks
  logic                                                       reserved_at_port;
  logic                                                       rescan_needed;
  reason_e                                                    check_reason;
  reason_e                                                    decide_reason;
  logic                                                       params_differ;
  logic      [         LAT_W:0]                               need;
  logic      [         LAT_W:0]                               need_r;
  logic                                                       need_over_r;
  logic                                                       breaks;
  logic                                                       breaks_r;
  logic                                                       table_ready;
  logic      [   NUM_PORTS-1:0]                               bound_wr_r;
  logic                                                       commit_now;

  function automatic logic [NUM_CLASSES-1:0] at_or_above(input logic [CLASS_W-1:0] tclass);
    return ~((NUM_CLASSES'(1) << tclass) - 1'b1);
  endfunction

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  rbt_admit_regs u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_done      (o_init_done),
      .i_cfg_req        (i_cfg_req),
      .o_cfg_rsp        (o_cfg_rsp),
      .i_swap_req       (i_swap_req),
      .i_req_full       (req_full),
      .o_push           (cfg_push),
      .o_request        (cfg_request),
      .o_pop            (cfg_pop),
      .i_queue_count    (queue_count),
      .i_result_empty   (result_empty),
      .i_result_head    (result_head),
      .i_result_push    (result_push),
      .i_result_kind    (result_in.kind),
      .i_result_accepted(result_in.accepted),
      .i_result_reason  (result_in.reason),
      .i_sel_valid      (i_sel_valid),
      .o_mask_rd        (cfg_rd_issue),
      .o_mask_handle    (cfg_handle),
      .i_mask           (mask_rd_data),
      .o_residue        (residue),
      .o_ungated_cycle  (ungated_cycle),
      .i_reserved       (locked),
      .i_bound          (bound_r),
      .i_headroom       (headroom)
  );

  // --------------------------------------------------------------------------
  // Request queue and result FIFO
  // --------------------------------------------------------------------------
  rbt_admit_queue u_queue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_push        (cfg_push),
      .i_request     (cfg_request),
      .o_req_full    (req_full),
      .i_swap_req    (i_swap_req),
      .i_swap_port   (i_swap_port),
      .i_pop         (queue_pop),
      .o_head        (queue_head),
      .o_empty       (queue_empty),
      .o_count       (queue_count),
      .i_result_push (result_push),
      .i_result      (result_in),
      .i_flip_done   (result_push && cur_r.flip),
      .i_add_done    (result_push && (cur_r.kind == KIND_ADD)),
      .i_add_port    (cur_r.port),
      .o_result_full (result_full),
      .i_result_pop  (cfg_pop),
      .o_result_head (result_head),
      .o_result_empty(result_empty),
      .o_flip_pending(o_flip_pending),
      .o_add_pending (add_pending)
  );

  assign queue_pop = (ctrl_r == CT_IDLE) && !queue_empty && !result_full;

  always_comb begin
    result_in = '0;
    result_in.kind = cur_r.kind;
    result_in.accepted = accepted_r;
    result_in.reason = reason_r;
    result_in.id         = (cur_r.kind == KIND_SWAP) ? (HANDLE_W + 1)'(cur_r.port) : (HANDLE_W + 1)'(cur_r.handle);
    if ((cur_r.kind != KIND_SWAP) && calc_ran_r) begin
      result_in.bound_oper = bound_image(calc_oper[class_r]);
      result_in.bound_pend = bound_image(calc_pend[class_r]);
    end
  end

  // --------------------------------------------------------------------------
  // Entry tables and port sums
  // --------------------------------------------------------------------------
  assign commit_now = (ctrl_r == CT_COMMIT) && accepted_r && (cur_r.kind != KIND_SWAP)
                    && (!cur_r.flip || table_ready);

  assign mask_rd_en = i_sel_valid || cfg_rd_issue;
  assign mask_rd_addr = i_sel_valid ? i_sel_handle : cfg_handle;
  assign o_sel_admitted = mask_rd_data;

  rbt_admit_commit #(
      .MULT_W(MULT_W)
  ) u_commit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init       (ctrl_r == CT_INIT),
      .i_init_index (index_r),
      .i_commit     (commit_now),
      .i_cur        (cur_r),
      .i_class      (class_r),
      .i_entry      (entry_r),
      .i_product    (product_r),
      .i_rescan_done((ctrl_r == CT_RESCAN) && scan_r[HANDLE_W] && !scan_busy),
      .i_rescan_min (scan_min_r),
      .i_remove_done((ctrl_r == CT_RESULT) && (cur_r.kind == KIND_REMOVE)),
      .i_entry_rd   (entry_rd_en),
      .i_entry_addr (entry_rd_addr),
      .o_entry      (entry_rd_data),
      .i_mask_rd    (mask_rd_en),
      .i_mask_addr  (mask_rd_addr),
      .o_mask       (mask_rd_data),
      .o_burst_sum  (burst_sum),
      .o_count      (count),
      .o_headroom   (headroom),
      .o_reserved   (reserved)
  );

  // --------------------------------------------------------------------------
  // Controller
  // --------------------------------------------------------------------------

  // The request port is fixed from the pop on, and every table and setting
  // below is read at least two cycles after a change.
  always_ff @(posedge i_clk) begin
    port_qmax_r     <= i_qmax_sdu[cur_r.port];
    port_express_r  <= i_express_map[cur_r.port];
    port_residue_r  <= residue[cur_r.port];
    port_ungated_r  <= ungated_cycle[cur_r.port];
    port_burst_r    <= burst_sum[cur_r.port];
    port_headroom_r <= headroom[cur_r.port];
    for (int c = 0; c < NUM_CLASSES; c++) begin
      port_held_r[c] <= count[cur_r.port][c] != '0;
    end
  end

  assign reserved_at_port = reserved[cur_r.port];
  assign rescan_needed    = (count[cur_r.port][class_r] != COUNT_W'(1))
                          && (headroom[cur_r.port][class_r] == (entry_r.rsv.budget - entry_r.rsv.acc_lat));
  assign table_ready = !i_table_busy;
  assign params_differ = (entry_r.rsv.tclass != cur_r.tclass) || (entry_r.rsv.max_frame != cur_r.max_frame)
                       || (entry_r.rsv.fpi != cur_r.fpi) || (entry_r.rsv.acc_lat != cur_r.acc_lat)
                       || (entry_r.rsv.budget != cur_r.budget);

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (calc_pend[c].infinite || calc_oper[c].infinite) begin
        calc_force[c] = '{infinite : 1'b1, value: '1};
      end else if (calc_pend[c].value > calc_oper[c].value) begin
        calc_force[c] = calc_pend[c];
      end else begin
        calc_force[c] = calc_oper[c];
      end
    end
  end

  // The decision takes three steps after the bounds: the larger bound of
  // each class, then the budget sum and headroom compares, then the reason.
  // A bound at its limit of 2^32 has a clear low half and fails the budget
  // by its top bit alone, so only the low half enters the sum.
  always_comb begin
    need   = (LAT_W + 1)'(cur_r.acc_lat) + (LAT_W + 1)'(own_force_r.value[LAT_W-1:0]);
    breaks = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (port_held_r[c] && ((cur_r.kind == KIND_SWAP) || (CLASS_W'(c) <= class_r))) begin
        if (calc_force_r[c].infinite
            || (calc_force_r[c].value > BOUND_W'(port_headroom_r[c]))) begin
          breaks = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctrl_r == CT_FORCE) begin
      calc_force_r <= calc_force;
      own_force_r  <= calc_force[class_r];
    end
    if (ctrl_r == CT_WEIGH) begin
      need_r      <= need;
      need_over_r <= own_force_r.value[LAT_W];
      breaks_r    <= breaks;
    end
  end

  always_comb begin
    decide_reason = REASON_OK;
    if (cur_r.kind == KIND_ADD) begin
      if (own_force_r.infinite) begin
        decide_reason = REASON_INFINITE;
      end else if (need_over_r || (need_r > (LAT_W + 1)'(cur_r.budget))) begin
        decide_reason = REASON_BUDGET;
      end else if (breaks_r) begin
        decide_reason = REASON_BREAKS;
      end
    end else if ((cur_r.kind == KIND_SWAP) && breaks_r) begin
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
          ctrl_nxt = CT_FORCE;
        end
      end
      CT_FORCE: ctrl_nxt = CT_WEIGH;
      CT_WEIGH: ctrl_nxt = CT_DECIDE;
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
        if (scan_r[HANDLE_W] && !scan_busy) begin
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
  // Each entry read passes three stages: match, headroom, least so far.
  assign scan_busy = scan_valid_r || scan_hit_r || scan_room_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_r            <= '0;
      scan_valid_r      <= 1'b0;
      scan_hit_r        <= 1'b0;
      scan_room_valid_r <= 1'b0;
      scan_min_r        <= LAT_INF;
    end else begin
      scan_valid_r <= (ctrl_r == CT_RESCAN) && !scan_r[HANDLE_W];
      scan_hit_r <= scan_valid_r && entry_rd_data.mask[cur_r.port]
                 && (entry_rd_data.rsv.tclass == class_r);
      scan_room_valid_r <= scan_hit_r;
      if (ctrl_r != CT_RESCAN) begin
        scan_r     <= '0;
        scan_min_r <= LAT_INF;
      end else begin
        if (!scan_r[HANDLE_W]) begin
          scan_r <= scan_r + 1'b1;
        end
        if (scan_room_valid_r && (scan_room_r < scan_min_r)) begin
          scan_min_r <= scan_room_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    scan_budget_r <= entry_rd_data.rsv.budget;
    scan_acc_r    <= entry_rd_data.rsv.acc_lat;
    scan_room_r   <= scan_budget_r - scan_acc_r;
  end

  always_comb begin
    entry_rd_en   = (ctrl_r == CT_READ) || ((ctrl_r == CT_RESCAN) && !scan_r[HANDLE_W]);
    entry_rd_addr = (ctrl_r == CT_RESCAN) ? scan_r[HANDLE_W-1:0] : cur_r.handle;
  end

  // --------------------------------------------------------------------------
  // Bounds of the port, stored after the decision
  // --------------------------------------------------------------------------
  // The write follows the decision by one cycle, in COMMIT or RESULT, so it
  // lands with the result push at the latest.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bound_wr_r <= '0;
      bound_r    <= '1;
    end else begin
      bound_wr_r <= '0;
      if ((ctrl_r == CT_DECIDE) && accepted_r && (decide_reason == REASON_OK)) begin
        bound_wr_r[cur_r.port] <= 1'b1;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (bound_wr_r[p]) begin
          for (int c = 0; c < NUM_CLASSES; c++) begin
            bound_r[p][c] <= bound_image(calc_force_r[c]);
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Bound calculator
  // --------------------------------------------------------------------------
  // The port's burst sums and the new burst pass two registers ahead of
  // the bound pipeline. Neither changes while it runs, and it reads them
  // first ten cycles after its start.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      calc_burst_sum[c] = (port_burst_r[c] > SUM_W'(BURST_LIMIT)) ?
          BURST_LIMIT : port_burst_r[c][BURST_W-1:0];
    end
    calc_new_burst = BURST_W'(product_r);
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
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (calc_start),
      .i_fast         (is_fast_port(cur_r.port)),
      .i_qmax_sdu     (port_qmax_r),
      .i_express      (port_express_r),
      .i_residue      (port_residue_r),
      .i_ungated_cycle(port_ungated_r),
      .i_burst_sum    (calc_burst_sum_r),
      .i_new_valid    (cur_r.kind == KIND_ADD),
      .i_new_class    (class_r),
      .i_new_burst    (calc_new_burst_r),
      .i_sum_oper     (sum_oper_r),
      .i_sum_admin    (sum_admin_r),
      .o_done         (calc_done),
      .o_bound_oper   (calc_oper),
      .o_bound_pend   (calc_pend)
  );

  // --------------------------------------------------------------------------
  // Links to the scheduler and stream table
  // --------------------------------------------------------------------------
  assign o_sum_req       = (ctrl_r == CT_READ) || (ctrl_r == CT_SUMMARY);
  assign o_sum_port      = cur_r.port;
  assign o_sum_bank      = (ctrl_r == CT_SUMMARY) ? BANK_ADMIN : BANK_OPER;
  assign o_flip          = commit_now && cur_r.flip;
  assign o_table_restore = (ctrl_r == CT_RESULT) && cur_r.flip && !accepted_r && table_ready;
  assign o_swap_ack      = (ctrl_r == CT_RESULT) && (cur_r.kind == KIND_SWAP);
  assign o_swap_ack_port = cur_r.port;
  assign o_swap_ok       = accepted_r;
  // The settings that a bound reads stay locked from the push of an add on
  // the port until its result, because the bound pipeline reads them late.
  assign locked          = reserved | add_pending;
  assign o_port_reserved = locked;
  assign o_irq_admit     = result_push;
  assign o_init_done     = (ctrl_r != CT_INIT);
  assign result_push     = (ctrl_r == CT_RESULT) && (ctrl_nxt == CT_IDLE);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_flip_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flip |-> !i_table_busy);
  a_calc_inputs_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) calc_busy_r && $past(
      calc_busy_r, 3
  ) |-> calc_burst_sum_r == calc_burst_sum && calc_new_burst_r == calc_new_burst &&
      port_burst_r == burst_sum[cur_r.port]);
  a_port_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctrl_r == CT_WEIGH |-> port_headroom_r == headroom[cur_r.port]);
  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_pop |-> ctrl_r == CT_IDLE);
  a_bound_limited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctrl_r == CT_WEIGH && !own_force_r.infinite |-> own_force_r.value <= BOUND_LIMIT);
`endif

endmodule
