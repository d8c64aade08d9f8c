// ============================================================================
// rbt_frer.sv : sequence generation and recovery
// ============================================================================
module rbt_frer
  import rbt_pkg::*;
  import rbt_frer_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // events after buffer admission, to the enqueue stage
    input  logic i_evt_valid,
    input  evt_t i_evt,
    output logic o_evt_valid,
    output evt_t o_evt,

    // recovery selection lookup for the cut-through decision, one cycle
    input  logic                i_sel_valid,
    input  logic [HANDLE_W-1:0] i_sel_handle,
    output logic                o_sel_recovery,

    output logic     o_init_done,
    input  cfg_req_t i_cfg_req,
    output cfg_rsp_t o_cfg_rsp,
    output logic     o_irq_frer
);

  // --------------------------------------------------------------------------
  // Stage registers
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                 valid;
    op_e                  op;
    evt_t                 evt;
    logic [FRER_FN_W-1:0] fn;
    cfg_target_e          cfg_target;
    logic                 cfg_write;
    logic [RCV_REG_W-1:0] cfg_reg;
    logic [31:0]          cfg_wdata;
  } stage_t;

  typedef struct packed {
    logic                 rcv_act;
    logic                 gen_act;
    logic [FRER_FN_W-1:0] gen_fn;
    logic [31:0]          rdata;
    logic                 err;
  } work_t;

  // The last stage reads only part of the operation record.
  // verilator lint_off UNUSEDSIGNAL
  stage_t                                   s1_r;
  stage_t                                   s2_r;
  work_t                                    w2_r;
  stage_t                                   s3_r;
  stage_t                                   s4_r;
  work_t                                    w3_r;
  work_t                                    w4_r;
  // verilator lint_on UNUSEDSIGNAL
  work_t                                    w2_nxt;
  work_t                                    w4_nxt;
  stage_t                                   s0;
  stage_t                                   s2_nxt;
  verdict_e                                 verdict4_r;
  logic                                     gen_take4_r;
  logic                                     out_valid_r;
  evt_t                                     out_evt_r;
  logic                                     ev5_valid_r;
  evt_t                                     ev5_r;
  evt_t                                     out_evt;
  logic                                     out_valid;
  evt_t                                     last_evt;
  logic                                     last_valid;
  cfg_rsp_t                                 rsp_r;
  logic                                     cfg_busy_r;
  logic                                     irq_r;

  // initialization
  logic        [    SWEEP_W-1:0]            sweep_r;
  logic                                     init_done_r;
  logic                                     clear_fn;

  // entry
  logic                                     cfg_ready_to_go;
  cfg_target_e                              cfg_target;
  logic                                     inject_cfg;
  logic                                     inject_timer;
  logic                                     inject_release;

  // units
  sel_t                                     sel_data;
  sel_t                                     sel_wr_data;
  logic                                     sel_rd_en;
  logic        [   HANDLE_W-1:0]            sel_rd_handle;
  logic                                     sel_wr_en;
  logic        [   HANDLE_W-1:0]            sel_wr_handle;
  logic                                     rcv_rd_en;
  logic        [  FRER_FN_W-1:0]            rcv_rd_fn;
  logic                                     rcv_op_valid;
  verdict_e                                 verdict;
  logic        [           31:0]            rcv_rdata;
  logic                                     rcv_err;
  logic                                     rcv_irq;
  logic                                     rel_valid;
  logic        [     CELL_W-1:0]            rel_frame;
  logic                                     done_valid;
  logic        [  FRER_FN_W-1:0]            done_fn;
  logic                                     done_release;
  logic                                     work_left;
  logic                                     tmr_wr_en;
  logic        [  FRER_FN_W-1:0]            tmr_wr_fn;
  timer_t                                   tmr_wr_data;
  logic                                     tmr_req_valid;
  logic        [  FRER_FN_W-1:0]            tmr_req_fn;
  logic        [    STAMP_W-1:0]            now_us;
  logic        [      SEQ_W-1:0]            gen_value;
  logic                                     gen_upd_valid;

  // release queue
  logic        [NUM_FRER_FN-1:0]            pending_r;
  logic                                     rq_push;
  logic                                     rq_full;
  logic                                     rq_empty;
  logic        [  FRER_FN_W-1:0]            rq_head;

  // cut-through numbers, kept per ingress port for the end event
  logic        [  NUM_PORTS-1:0]            cut_seq_valid_r;
  logic        [  NUM_PORTS-1:0][SEQ_W-1:0] cut_seq_r;

  // --------------------------------------------------------------------------
  // Initialization sweep
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r     <= '0;
      init_done_r <= 1'b0;
    end else if (!init_done_r) begin
      sweep_r <= sweep_r + 1'b1;
      if (32'(sweep_r) == SWEEP_LAST) begin
        init_done_r <= 1'b1;
      end
    end
  end

  assign clear_fn    = !init_done_r && (32'(sweep_r) < NUM_FRER_FN);
  assign o_init_done = init_done_r;

  // --------------------------------------------------------------------------
  // Register decode
  // --------------------------------------------------------------------------
  always_comb begin
    if (i_cfg_req.addr < GEN_BASE) begin
      cfg_target = CFG_SEL;
    end else if (i_cfg_req.addr < GEN_END) begin
      cfg_target = CFG_GEN;
    end else if ((i_cfg_req.addr >= RCV_BASE) && (i_cfg_req.addr < RCV_END)) begin
      cfg_target = CFG_RCV;
    end else begin
      cfg_target = CFG_NONE;
    end
  end

  // --------------------------------------------------------------------------
  // Entry: an event has the slot, otherwise one operation takes it
  // --------------------------------------------------------------------------
  always_comb begin
    // The request is still valid in the cycle of the answer.
    cfg_ready_to_go = i_cfg_req.valid && !cfg_busy_r && !rsp_r.ready && init_done_r;
    inject_cfg = !i_evt_valid && cfg_ready_to_go;
    inject_timer = !i_evt_valid && !cfg_ready_to_go && init_done_r && tmr_req_valid;
    inject_release = !i_evt_valid && !cfg_ready_to_go && init_done_r && !tmr_req_valid && !rq_empty;

    s0 = '0;
    s0.evt = i_evt;
    s0.cfg_target = cfg_target;
    s0.cfg_write = i_cfg_req.write;
    s0.cfg_reg = i_cfg_req.addr[RCV_REG_W+1:2];
    s0.cfg_wdata = i_cfg_req.wdata;
    if (i_evt_valid) begin
      s0.valid = 1'b1;
      s0.op    = OP_EVENT;
    end else if (inject_cfg) begin
      s0.valid = 1'b1;
      s0.op = OP_CFG;
      s0.fn    = (cfg_target == CFG_GEN) ? i_cfg_req.addr[FRER_FN_W+1:2] :
                                           i_cfg_req.addr[FRER_FN_W+5:6];
    end else if (inject_timer) begin
      s0.valid = 1'b1;
      s0.op    = OP_TIMER;
      s0.fn    = tmr_req_fn;
    end else if (inject_release) begin
      s0.valid = 1'b1;
      s0.op    = OP_RELEASE;
      s0.fn    = rq_head;
    end

    sel_rd_en     = i_evt_valid || (inject_cfg && (cfg_target == CFG_SEL));
    sel_rd_handle = i_evt_valid ? i_evt.handle : i_cfg_req.addr[HANDLE_W+1:2];
    sel_wr_en     = !init_done_r || (inject_cfg && (cfg_target == CFG_SEL) && i_cfg_req.write);
    sel_wr_handle = !init_done_r ? sweep_r : i_cfg_req.addr[HANDLE_W+1:2];
    sel_wr_data   = '0;
    if (init_done_r) begin
      sel_wr_data.gen_fn   = i_cfg_req.wdata[7:0];
      sel_wr_data.gen_used = i_cfg_req.wdata[8];
      sel_wr_data.rcv_fn   = i_cfg_req.wdata[23:16];
      sel_wr_data.rcv_used = i_cfg_req.wdata[24];
    end
  end

  rbt_frer_sel u_sel (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rd_en       (sel_rd_en),
      .i_rd_handle   (sel_rd_handle),
      .o_rd_data     (sel_data),
      .i_wr_en       (sel_wr_en),
      .i_wr_handle   (sel_wr_handle),
      .i_wr_data     (sel_wr_data),
      .i_sel_valid   (i_sel_valid),
      .i_sel_handle  (i_sel_handle),
      .o_sel_recovery(o_sel_recovery)
  );

  // --------------------------------------------------------------------------
  // Stage 1: selection known, recovery state read
  // --------------------------------------------------------------------------
  always_comb begin
    w2_nxt = '0;
    if (s1_r.op == OP_EVENT) begin
      w2_nxt.rcv_act = s1_r.evt.hit && sel_data.rcv_used && (s1_r.evt.kind == EVT_END) &&
                       (s1_r.evt.drop == DROP_NONE) && !s1_r.evt.cut;
      w2_nxt.gen_act = s1_r.evt.hit && sel_data.gen_used &&
                       (((s1_r.evt.kind == EVT_END) && (s1_r.evt.drop == DROP_NONE) &&
                         !s1_r.evt.cut) ||
                        ((s1_r.evt.kind == EVT_START) && s1_r.evt.cut));
      w2_nxt.gen_fn = sel_data.gen_fn;
    end else if (s1_r.op == OP_CFG) begin
      w2_nxt.gen_fn = s1_r.fn;
      w2_nxt.err = (s1_r.cfg_target == CFG_NONE);
      w2_nxt.rdata = {
        7'd0, sel_data.rcv_used, sel_data.rcv_fn, 7'd0, sel_data.gen_used, sel_data.gen_fn
      };
    end
    rcv_rd_en = s1_r.valid && (((s1_r.op == OP_EVENT) && w2_nxt.rcv_act) ||
                               (s1_r.op == OP_RELEASE) || (s1_r.op == OP_TIMER) ||
                               ((s1_r.op == OP_CFG) && (s1_r.cfg_target == CFG_RCV)));
    rcv_rd_fn = (s1_r.op == OP_EVENT) ? sel_data.rcv_fn : s1_r.fn;
    s2_nxt = s1_r;
    s2_nxt.fn = rcv_rd_fn;
  end

  // --------------------------------------------------------------------------
  // Stage 3: recovery
  // --------------------------------------------------------------------------
  always_comb begin
    rcv_op_valid = s3_r.valid && (((s3_r.op == OP_EVENT) && w3_r.rcv_act) ||
                                  (s3_r.op == OP_RELEASE) || (s3_r.op == OP_TIMER) ||
                                  ((s3_r.op == OP_CFG) && (s3_r.cfg_target == CFG_RCV)));
    w4_nxt = w3_r;
    if (s3_r.op == OP_CFG) begin
      if (s3_r.cfg_target == CFG_RCV) begin
        w4_nxt.err = rcv_err;
      end else if (s3_r.cfg_target == CFG_SEL) begin
        w4_nxt.err = w3_r.err;
      end
    end
  end

  rbt_frer_rcv u_rcv (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rd_en       (rcv_rd_en),
      .i_rd_fn       (rcv_rd_fn),
      .i_op_valid    (rcv_op_valid),
      .i_op          (s3_r.op),
      .i_fn          (s3_r.fn),
      .i_rtag        (s3_r.evt.rtag),
      .i_seq         (s3_r.evt.seq_in),
      .i_frame       (s3_r.evt.frame),
      .i_cfg_write   (s3_r.cfg_write),
      .i_cfg_reg     (s3_r.cfg_reg),
      .i_cfg_wdata   (s3_r.cfg_wdata[US_W-1:0]),
      .i_now_us      (now_us),
      .o_verdict     (verdict),
      .o_cfg_rdata   (rcv_rdata),
      .o_cfg_err     (rcv_err),
      .o_irq         (rcv_irq),
      .o_rel_valid   (rel_valid),
      .o_rel_frame   (rel_frame),
      .o_done_valid  (done_valid),
      .o_done_fn     (done_fn),
      .o_done_release(done_release),
      .o_work_left   (work_left),
      .o_tmr_wr_en   (tmr_wr_en),
      .o_tmr_wr_fn   (tmr_wr_fn),
      .o_tmr_wr_data (tmr_wr_data),
      .i_clear       (clear_fn),
      .i_clear_fn    (sweep_r[FRER_FN_W-1:0])
  );

  // --------------------------------------------------------------------------
  // Stage 4: generation, release and output
  // --------------------------------------------------------------------------
  assign gen_upd_valid = s4_r.valid &&
      (((s4_r.op == OP_EVENT) && gen_take4_r) ||
       ((s4_r.op == OP_CFG) && (s4_r.cfg_target == CFG_GEN) && s4_r.cfg_write));

  rbt_frer_gen u_gen (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en     (s3_r.valid && (w3_r.gen_act || ((s3_r.op == OP_CFG) &&
                                                    (s3_r.cfg_target == CFG_GEN)))),
      .i_rd_fn(w3_r.gen_fn),
      .i_upd_valid(gen_upd_valid),
      .i_upd_fn(w4_r.gen_fn),
      .i_take(s4_r.op == OP_EVENT),
      .i_load(s4_r.op == OP_CFG),
      .i_load_value(s4_r.cfg_wdata[SEQ_W-1:0]),
      .o_value(gen_value),
      .i_clear(clear_fn),
      .i_clear_fn(sweep_r[FRER_FN_W-1:0])
  );

  always_comb begin
    out_evt   = s4_r.evt;
    out_valid = 1'b0;
    if (s4_r.valid && (s4_r.op == OP_EVENT)) begin
      out_valid = 1'b1;
      if (s4_r.evt.cut) begin
        if (s4_r.evt.kind == EVT_START) begin
          out_evt.seq_valid = gen_take4_r || s4_r.evt.rtag;
          out_evt.seq       = gen_take4_r ? gen_value : s4_r.evt.seq_in;
        end else if (s4_r.evt.kind == EVT_END) begin
          out_evt.seq_valid = cut_seq_valid_r[s4_r.evt.port];
          out_evt.seq       = cut_seq_r[s4_r.evt.port];
        end
      end else if ((s4_r.evt.kind == EVT_END) && (s4_r.evt.drop == DROP_NONE)) begin
        if (verdict4_r == VERDICT_DISCARD) begin
          out_evt.drop      = DROP_FRER;
          out_evt.seq_valid = 1'b0;
          out_evt.seq       = '0;
        end else begin
          out_evt.held = (verdict4_r == VERDICT_HOLD);
          if (gen_take4_r) begin
            out_evt.seq_valid = 1'b1;
            out_evt.seq       = gen_value;
          end else if (w4_r.rcv_act) begin
            out_evt.seq_valid = 1'b0;
            out_evt.seq       = '0;
          end else begin
            out_evt.seq_valid = s4_r.evt.rtag;
            out_evt.seq       = s4_r.evt.seq_in;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 5: a released frame takes a slot that no event holds
  // --------------------------------------------------------------------------
  always_comb begin
    last_valid = ev5_valid_r;
    last_evt   = ev5_r;
    if (!ev5_valid_r && rel_valid) begin
      last_valid     = 1'b1;
      last_evt       = '0;
      last_evt.kind  = EVT_RELEASE;
      last_evt.frame = rel_frame;
    end
  end

  // --------------------------------------------------------------------------
  // Release queue: each function waits in it at most once
  // --------------------------------------------------------------------------
  assign rq_push = done_valid && work_left && (done_release || !pending_r[done_fn]);

  // The fill count is not needed, because a function enters at most once.
  // verilator lint_off PINCONNECTEMPTY
  rbt_fifo #(
      .DEPTH(NUM_FRER_FN),
      .WIDTH(FRER_FN_W)
  ) u_release_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rq_push),
      .i_data (done_fn),
      .o_full (rq_full),
      .i_pop  (inject_release),
      .o_data (rq_head),
      .o_empty(rq_empty),
      .o_count()
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else if (done_valid) begin
      if (work_left) begin
        pending_r[done_fn] <= 1'b1;
      end else if (done_release) begin
        pending_r[done_fn] <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Timeouts
  // --------------------------------------------------------------------------
  rbt_frer_timer u_timer (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_now_us   (now_us),
      .i_wr_en    (tmr_wr_en),
      .i_wr_fn    (tmr_wr_fn),
      .i_wr_data  (tmr_wr_data),
      .o_req_valid(tmr_req_valid),
      .o_req_fn   (tmr_req_fn),
      .i_req_take (inject_timer),
      .i_run      (init_done_r)
  );

  // --------------------------------------------------------------------------
  // Pipeline registers
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_r            <= '0;
      s2_r            <= '0;
      w2_r            <= '0;
      s3_r            <= '0;
      s4_r            <= '0;
      w3_r            <= '0;
      w4_r            <= '0;
      verdict4_r      <= VERDICT_NONE;
      gen_take4_r     <= 1'b0;
      out_valid_r     <= 1'b0;
      out_evt_r       <= '0;
      ev5_valid_r     <= 1'b0;
      ev5_r           <= '0;
      rsp_r           <= '0;
      cfg_busy_r      <= 1'b0;
      irq_r           <= 1'b0;
      cut_seq_valid_r <= '0;
      cut_seq_r       <= '0;
    end else begin
      s1_r        <= s0;
      s2_r        <= s2_nxt;
      w2_r        <= w2_nxt;
      s3_r        <= s2_r;
      s4_r        <= s3_r;
      w3_r        <= w2_r;
      w4_r        <= w4_nxt;
      verdict4_r  <= verdict;
      gen_take4_r <= w3_r.gen_act && (verdict != VERDICT_DISCARD);
      ev5_valid_r <= out_valid;
      ev5_r       <= out_evt;
      out_valid_r <= last_valid;
      out_evt_r   <= last_evt;
      irq_r       <= rcv_irq;

      if (s4_r.valid && (s4_r.op == OP_EVENT) && s4_r.evt.cut && (s4_r.evt.kind == EVT_START)) begin
        cut_seq_valid_r[s4_r.evt.port] <= out_evt.seq_valid;
        cut_seq_r[s4_r.evt.port]       <= out_evt.seq;
      end

      // register answer
      rsp_r <= '0;
      if (inject_cfg) begin
        cfg_busy_r <= 1'b1;
      end
      if (s4_r.valid && (s4_r.op == OP_CFG)) begin
        rsp_r.ready <= 1'b1;
        rsp_r.err   <= w4_r.err;
        unique case (s4_r.cfg_target)
          CFG_GEN: rsp_r.rdata <= {16'd0, gen_value};
          CFG_RCV: rsp_r.rdata <= rcv_rdata;
          default: rsp_r.rdata <= w4_r.rdata;
        endcase
        cfg_busy_r <= 1'b0;
      end
    end
  end

  assign o_evt_valid = out_valid_r;
  assign o_evt       = out_evt_r;
  assign o_cfg_rsp   = rsp_r;
  assign o_irq_frer  = irq_r;

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  a_no_event_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> !i_evt_valid);
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rq_push |-> !rq_full);
  a_release_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ev5_valid_r |-> !rel_valid);
  a_release_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rel_valid |-> $past(
      s4_r.valid && (s4_r.op == OP_RELEASE)
  ));
  a_no_release_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_evt_valid |-> (i_evt.kind != EVT_RELEASE));
  a_cfg_one_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_r.ready |=> !rsp_r.ready);
  a_cfg_answer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_r.ready |-> i_cfg_req.valid);
  a_cut_no_recovery :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_r.valid && (s3_r.op == OP_EVENT) && s3_r.evt.cut |-> !w3_r.rcv_act);
`endif

endmodule
