// ============================================================================
// rbt_frer.sv : sequence generation and recovery
// ============================================================================
module rbt_frer
  import rbt_pkg::*;
  import rbt_frer_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // event register of the entry arbiter (stage 0)
    input logic i_entry_valid,
    input evt_t i_entry,

    // the same event after buffer admission (stage 4)
    input logic i_evt_valid,
    input evt_t i_evt,

    // the same event after the meter (stage 6), of which only the drop code,
    // DEI and kind are read
    // verilator lint_off UNUSEDSIGNAL
    input logic i_metered_valid,
    input evt_t i_metered,
    // verilator lint_on UNUSEDSIGNAL

    // event to the enqueue stage (stage 6)
    output logic o_evt_valid,
    output evt_t o_evt,

    // descriptor read of a release, one stage ahead of its event
    output logic              o_rel_rd_valid,
    output logic [CELL_W-1:0] o_rel_rd_frame,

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
    logic                  valid;
    op_e                   op;
    evt_t                  evt;
    logic [FRER_FN_W-1:0]  fn;
    cfg_target_e           cfg_target;
    logic                  cfg_write;
    logic [RCV_REG_W-1:0]  cfg_reg;
    logic [31:0]           cfg_wdata;
    logic [WIN_ADDR_W-1:0] spec_addr;
  } stage_t;

  typedef struct packed {
    logic                 rcv_used;
    logic                 rcv_act;
    logic                 gen_used;
    logic                 gen_act;
    logic [FRER_FN_W-1:0] gen_fn;
    logic [31:0]          rdata;
    logic                 err;
  } work_t;

  // fields of the output event that a red END changes
  typedef struct packed {
    drop_e            drop;
    logic             seq_valid;
    logic [SEQ_W-1:0] seq;
    logic             held;
  } meter_part_t;

  // The later stages read only part of the operation record.
  // verilator lint_off UNUSEDSIGNAL
  stage_t                                   s1_r;
  stage_t                                   s2_r;
  stage_t                                   s3_r;
  stage_t                                   s4_r;
  stage_t                                   s5_r;
  stage_t                                   s6_r;
  work_t                                    w2_r;
  work_t                                    w3_r;
  work_t                                    w4_r;
  work_t                                    w5_r;
  work_t                                    w6_r;
  // verilator lint_on UNUSEDSIGNAL
  work_t                                    w2_nxt;
  work_t                                    w5_nxt;
  work_t                                    w6_nxt;
  stage_t                                   s0;
  stage_t                                   s2_nxt;
  stage_t                                   s5_nxt;
  verdict_e                                 verdict6_r;
  logic                                     take6_r;
  logic        [      SEQ_W-1:0]            gen6_r;
  logic                                     rel6_r;
  logic                                     abort6_r;
  logic        [     CELL_W-1:0]            spec_frame5_r;
  logic        [     CELL_W-1:0]            rel_frame6_r;
  logic                                     commit6;
  logic                                     red6;
  logic                                     red_able6_r;
  (* keep *)logic        [            1:0]            pre_rd_r;
  logic                                     metered_red;
  evt_t                                     pass_evt;
  (* keep *)meter_part_t                              pass_part;
  (* keep *)meter_part_t                              red_part;
  evt_t                                     out_evt;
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
  logic        [  FRER_FN_W-1:0]            s1_fn;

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
  logic                                     release_now;
  logic                                     release_stale;
  // A second copy of the number of stage 5 serves the second update copy.
  (* keep *)logic        [      SEQ_W-1:0]            seq5_copy_r;
  logic        [     SLOT_W-1:0]            view_slot;
  logic        [     CELL_W-1:0]            spec_data;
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
  logic        [  FRER_FN_W-1:0]            rq_push_fn;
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
    inject_cfg = !i_entry_valid && cfg_ready_to_go;
    inject_timer = !i_entry_valid && !cfg_ready_to_go && init_done_r && tmr_req_valid;
    // Releases enter at most every second cycle, so that their descriptor
    // reads leave a slot in between for the reader lookups.
    // A release also waits for the cycle after an operation of its own
    // function, so that stage 5 never forwards a state to a release.
    s1_fn = (s1_r.op == OP_EVENT) ? sel_data.rcv_fn : s1_r.fn;
    inject_release = !i_entry_valid && !cfg_ready_to_go && init_done_r && !tmr_req_valid &&
                     !rq_empty && !(s1_r.valid && (s1_r.op == OP_RELEASE)) &&
                     !(s1_r.valid && (s1_fn == rq_head));

    s0 = '0;
    s0.evt = i_entry;
    s0.cfg_target = cfg_target;
    s0.cfg_write = i_cfg_req.write;
    s0.cfg_reg = i_cfg_req.addr[RCV_REG_W+1:2];
    s0.cfg_wdata = i_cfg_req.wdata;
    if (i_entry_valid) begin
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

    sel_rd_en     = i_entry_valid || (inject_cfg && (cfg_target == CFG_SEL));
    sel_rd_handle = i_entry_valid ? i_entry.handle : i_cfg_req.addr[HANDLE_W+1:2];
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
  // Stage 1: selection known, release slot from the view
  // --------------------------------------------------------------------------
  always_comb begin
    w2_nxt = '0;
    if (s1_r.op == OP_EVENT) begin
      w2_nxt.rcv_used = s1_r.evt.hit && sel_data.rcv_used && (s1_r.evt.kind == EVT_END);
      w2_nxt.gen_used = s1_r.evt.hit && sel_data.gen_used;
      w2_nxt.gen_fn   = sel_data.gen_fn;
    end else if (s1_r.op == OP_CFG) begin
      w2_nxt.gen_fn = s1_r.fn;
      w2_nxt.err = (s1_r.cfg_target == CFG_NONE);
      w2_nxt.rdata = {
        7'd0, sel_data.rcv_used, sel_data.rcv_fn, 7'd0, sel_data.gen_used, sel_data.gen_fn
      };
    end
    s2_nxt = s1_r;
    if (s1_r.op == OP_EVENT) begin
      s2_nxt.fn = sel_data.rcv_fn;
    end
    s2_nxt.spec_addr = {s1_r.fn, view_slot};
  end

  // --------------------------------------------------------------------------
  // Stage 3: recovery state read, window read of a release
  // --------------------------------------------------------------------------
  assign rcv_rd_en = s3_r.valid && (((s3_r.op == OP_EVENT) && w3_r.rcv_used) ||
                                    (s3_r.op == OP_RELEASE) || (s3_r.op == OP_TIMER) ||
                                    ((s3_r.op == OP_CFG) && (s3_r.cfg_target == CFG_RCV)));
  assign rcv_rd_fn = s3_r.fn;

  // --------------------------------------------------------------------------
  // Stage 4: admitted event joins, generation counter read
  // --------------------------------------------------------------------------
  always_comb begin
    s5_nxt = s4_r;
    w5_nxt = w4_r;
    if (s4_r.op == OP_EVENT) begin
      s5_nxt.evt = i_evt;
      w5_nxt.rcv_act = w4_r.rcv_used && (i_evt.drop == DROP_NONE) && !i_evt.cut;
      w5_nxt.gen_act = w4_r.gen_used &&
                       (((i_evt.kind == EVT_END) && (i_evt.drop == DROP_NONE) && !i_evt.cut) ||
                        ((i_evt.kind == EVT_START) && i_evt.cut && (i_evt.drop == DROP_NONE)));
    end
  end

  // --------------------------------------------------------------------------
  // Stage 5: recovery
  // --------------------------------------------------------------------------
  assign rcv_op_valid = s5_r.valid && (((s5_r.op == OP_EVENT) && w5_r.rcv_act) ||
                                       (s5_r.op == OP_RELEASE) || (s5_r.op == OP_TIMER) ||
                                       ((s5_r.op == OP_CFG) && (s5_r.cfg_target == CFG_RCV)));

  always_comb begin
    w6_nxt = w5_r;
    if (s5_r.op == OP_CFG) begin
      if (s5_r.cfg_target == CFG_RCV) begin
        w6_nxt.err = rcv_err;
      end else if (s5_r.cfg_target == CFG_SEL) begin
        w6_nxt.err = w5_r.err;
      end
    end
  end

  rbt_frer_rcv u_rcv (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rd_en        (rcv_rd_en),
      .i_rd_fn        (rcv_rd_fn),
      .i_view_rd_en   (s0.valid && (s0.op == OP_RELEASE)),
      .i_view_rd_fn   (s0.fn),
      .o_view_slot    (view_slot),
      .i_spec_pre_en  (pre_rd_r),
      .i_spec_pre_addr(s2_r.spec_addr),
      .i_spec_rd_en   (s3_r.valid && (s3_r.op == OP_RELEASE)),
      .i_spec_rd_addr (s3_r.spec_addr),
      .o_spec_rd_data (spec_data),
      .i_op_valid     (rcv_op_valid),
      .i_op           (s5_r.op),
      .i_fn           (s5_r.fn),
      .i_rtag         (s5_r.evt.rtag),
      .i_seq          (s5_r.evt.seq_in),
      .i_seq_copy     (seq5_copy_r),
      .i_frame        (s5_r.evt.frame),
      .i_cfg_write    (s5_r.cfg_write),
      .i_cfg_reg      (s5_r.cfg_reg),
      .i_cfg_wdata    (s5_r.cfg_wdata[US_W-1:0]),
      .i_now_us       (now_us),
      .o_verdict      (verdict),
      .o_cfg_rdata    (rcv_rdata),
      .o_cfg_err      (rcv_err),
      .o_irq          (rcv_irq),
      .i_next_slot    (s4_r.spec_addr[SLOT_W-1:0]),
      .o_release      (release_now),
      .o_stale        (release_stale),
      .i_commit       (commit6),
      .o_done_valid   (done_valid),
      .o_done_fn      (done_fn),
      .o_done_release (done_release),
      .o_work_left    (work_left),
      .o_tmr_wr_en    (tmr_wr_en),
      .o_tmr_wr_fn    (tmr_wr_fn),
      .o_tmr_wr_data  (tmr_wr_data),
      .i_clear        (clear_fn),
      .i_clear_fn     (sweep_r[FRER_FN_W-1:0])
  );

  // --------------------------------------------------------------------------
  // Stage 6: commit, generation update and join
  // --------------------------------------------------------------------------
  // An END turned red by the meter, and a release whose slot moved, change
  // nothing. The meter result and the verdict meet only behind registers.
  // The terms of the stage 6 event are registered in stage 5, so the commit
  // that gates every recovery write is a few gates from the join register.
  assign metered_red = i_metered_valid && (i_metered.kind == EVT_END) &&
                       (i_metered.drop == DROP_RED);
  assign red6 = red_able6_r && metered_red;
  assign commit6 = !red6 && !abort6_r;

  assign gen_upd_valid = s6_r.valid &&
      (((s6_r.op == OP_EVENT) && take6_r && commit6) ||
       ((s6_r.op == OP_CFG) && (s6_r.cfg_target == CFG_GEN) && s6_r.cfg_write));

  rbt_frer_gen u_gen (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(s4_r.valid && ((s4_r.op == OP_EVENT) || ((s4_r.op == OP_CFG) &&
                                                        (s4_r.cfg_target == CFG_GEN)))),
      .i_rd_fn(w4_r.gen_fn),
      .i_cur_fn(w5_r.gen_fn),
      .o_value(gen_value),
      .i_upd_valid(gen_upd_valid),
      .i_upd_fn(w6_r.gen_fn),
      .i_upd_value(gen6_r),
      .i_take(s6_r.op == OP_EVENT),
      .i_load(s6_r.op == OP_CFG),
      .i_load_value(s6_r.cfg_wdata[SEQ_W-1:0]),
      .i_clear(clear_fn),
      .i_clear_fn(sweep_r[FRER_FN_W-1:0])
  );

  // The meter result arrives late in the cycle and has most of its path
  // outside this unit. The event is therefore built ahead for a passed and a
  // red meter result, and the meter result picks one at the output.
  always_comb begin
    pass_evt = s6_r.evt;
    if (s6_r.valid && (s6_r.op == OP_EVENT)) begin
      if (s6_r.evt.cut) begin
        if (s6_r.evt.kind == EVT_START) begin
          pass_evt.seq_valid = take6_r || s6_r.evt.rtag;
          pass_evt.seq       = take6_r ? gen6_r : s6_r.evt.seq_in;
        end else if (s6_r.evt.kind == EVT_END) begin
          pass_evt.seq_valid = cut_seq_valid_r[s6_r.evt.port];
          pass_evt.seq       = cut_seq_r[s6_r.evt.port];
        end
      end else if ((s6_r.evt.kind == EVT_END) && (s6_r.evt.drop == DROP_NONE)) begin
        if (verdict6_r == VERDICT_DISCARD) begin
          pass_evt.drop      = DROP_FRER;
          pass_evt.seq_valid = 1'b0;
          pass_evt.seq       = '0;
        end else begin
          pass_evt.held = (verdict6_r == VERDICT_HOLD);
          if (take6_r) begin
            pass_evt.seq_valid = 1'b1;
            pass_evt.seq       = gen6_r;
          end else if (w6_r.rcv_act) begin
            pass_evt.seq_valid = 1'b0;
            pass_evt.seq       = '0;
          end else begin
            pass_evt.seq_valid = s6_r.evt.rtag;
            pass_evt.seq       = s6_r.evt.seq_in;
          end
        end
      end
    end else if (rel6_r) begin
      pass_evt       = '0;
      pass_evt.kind  = EVT_RELEASE;
      pass_evt.frame = rel_frame6_r;
    end

    // The output fields that the meter can change are kept apart, so that
    // synthesis leaves the meter result on the last choice and merges it
    // into none of the logic before.
    pass_part.drop      = pass_evt.drop;
    pass_part.seq_valid = pass_evt.seq_valid;
    pass_part.seq       = pass_evt.seq;
    pass_part.held      = pass_evt.held;

    // red END
    red_part            = pass_part;
    if (red_able6_r && s6_r.valid && (s6_r.op == OP_EVENT) && (s6_r.evt.kind == EVT_END)) begin
      if (s6_r.evt.cut) begin
        red_part.drop = DROP_RED;
      end else if (s6_r.evt.drop == DROP_NONE) begin
        red_part.drop      = DROP_RED;
        red_part.seq_valid = s6_r.evt.seq_valid;
        red_part.seq       = s6_r.evt.seq;
        red_part.held      = s6_r.evt.held;
      end
    end

    out_evt = pass_evt;
    if (metered_red) begin
      out_evt.drop      = red_part.drop;
      out_evt.seq_valid = red_part.seq_valid;
      out_evt.seq       = red_part.seq;
      out_evt.held      = red_part.held;
    end
    if (s6_r.valid && (s6_r.op == OP_EVENT)) begin
      out_evt.dei = i_metered.dei;
    end
  end

  assign o_evt_valid = (s6_r.valid && (s6_r.op == OP_EVENT)) || rel6_r;

  // Every release reads the descriptor of its frame from stage 5, and one
  // whose slot moved drops the word.
  assign o_rel_rd_valid = s5_r.valid && (s5_r.op == OP_RELEASE);
  assign o_rel_rd_frame = spec_frame5_r;
  assign o_evt = out_evt;

  // --------------------------------------------------------------------------
  // Release queue: each function waits in it at most once
  // --------------------------------------------------------------------------
  // A release whose slot moved goes back into the queue, and its pending bit
  // stays set.
  assign rq_push = (done_valid && work_left && (done_release || !pending_r[done_fn])) || abort6_r;
  assign rq_push_fn = abort6_r ? s6_r.fn : done_fn;

  // The fill count is not needed, because a function enters at most once.
  // verilator lint_off PINCONNECTEMPTY
  rbt_fifo #(
      .DEPTH(NUM_FRER_FN),
      .WIDTH(FRER_FN_W)
  ) u_release_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rq_push),
      .i_data (rq_push_fn),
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
      s3_r            <= '0;
      s4_r            <= '0;
      s5_r            <= '0;
      s6_r            <= '0;
      w2_r            <= '0;
      w3_r            <= '0;
      w4_r            <= '0;
      w5_r            <= '0;
      w6_r            <= '0;
      verdict6_r      <= VERDICT_NONE;
      red_able6_r     <= 1'b0;
      pre_rd_r        <= '0;
      take6_r         <= 1'b0;
      gen6_r          <= '0;
      rel6_r          <= 1'b0;
      abort6_r        <= 1'b0;
      spec_frame5_r   <= '0;
      seq5_copy_r     <= '0;
      rel_frame6_r    <= '0;
      rsp_r           <= '0;
      cfg_busy_r      <= 1'b0;
      irq_r           <= 1'b0;
      cut_seq_valid_r <= '0;
      cut_seq_r       <= '0;
    end else begin
      s1_r          <= s0;
      s2_r          <= s2_nxt;
      s3_r          <= s2_r;
      s4_r          <= s3_r;
      s5_r          <= s5_nxt;
      s6_r          <= s5_r;
      w2_r          <= w2_nxt;
      w3_r          <= w2_r;
      w4_r          <= w3_r;
      w5_r          <= w5_nxt;
      w6_r          <= w6_nxt;
      verdict6_r    <= verdict;
      red_able6_r   <= s5_r.valid && (s5_r.op == OP_EVENT) && (s5_r.evt.drop == DROP_NONE);
      // a release in stage 2 in the next cycle
      pre_rd_r      <= {2{s2_nxt.valid && (s2_nxt.op == OP_RELEASE)}};
      take6_r       <= w5_r.gen_act && (verdict != VERDICT_DISCARD);
      gen6_r        <= gen_value;
      spec_frame5_r <= spec_data;
      seq5_copy_r   <= s5_nxt.evt.seq_in;
      rel6_r        <= release_now;
      abort6_r      <= release_stale;
      rel_frame6_r  <= spec_frame5_r;
      irq_r         <= rcv_irq;

      if (o_evt_valid && (pass_evt.kind == EVT_START) && s6_r.evt.cut) begin
        cut_seq_valid_r[s6_r.evt.port] <= pass_evt.seq_valid;
        cut_seq_r[s6_r.evt.port]       <= pass_evt.seq;
      end

      // register answer
      rsp_r <= '0;
      if (inject_cfg) begin
        cfg_busy_r <= 1'b1;
      end
      if (s6_r.valid && (s6_r.op == OP_CFG)) begin
        rsp_r.ready <= 1'b1;
        rsp_r.err   <= w6_r.err;
        unique case (s6_r.cfg_target)
          CFG_GEN: rsp_r.rdata <= {16'd0, gen6_r};
          CFG_RCV: rsp_r.rdata <= rcv_rdata;
          default: rsp_r.rdata <= w6_r.rdata;
        endcase
        cfg_busy_r <= 1'b0;
      end
    end
  end

  assign o_cfg_rsp  = rsp_r;
  assign o_irq_frer = irq_r;

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  a_no_event_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> !i_entry_valid);
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rq_push |-> !rq_full);
  a_release_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rel6_r |-> !(s6_r.valid && (s6_r.op == OP_EVENT)));
  a_release_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rel_rd_valid |=> !o_rel_rd_valid);
  a_release_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_now |-> s5_r.valid && (s5_r.op == OP_RELEASE));
  a_no_release_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_entry_valid |-> (i_entry.kind != EVT_RELEASE));
  a_admitted_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_evt_valid == (s4_r.valid && (s4_r.op == OP_EVENT)));
  a_admitted_same :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_evt_valid |-> (i_evt.port == s4_r.evt.port) && (i_evt.kind == s4_r.evt.kind));
  a_metered_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_metered_valid == (s6_r.valid && (s6_r.op == OP_EVENT)));
  a_cfg_one_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_r.ready |=> !rsp_r.ready);
  a_cfg_answer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_r.ready |-> i_cfg_req.valid);
  a_cut_no_recovery :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s5_r.valid && (s5_r.op == OP_EVENT) && s5_r.evt.cut |-> !w5_r.rcv_act);
`endif

endmodule
