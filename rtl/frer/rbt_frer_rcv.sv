// ============================================================================
// rbt_frer_rcv.sv : vector recovery with in-order release window
// ============================================================================
module rbt_frer_rcv
  import rbt_pkg::*;
  import rbt_frer_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // state read, two cycles ahead of the operation
    input logic                 i_rd_en,
    input logic [FRER_FN_W-1:0] i_rd_fn,

    // release view read, data one cycle later
    input  logic                 i_view_rd_en,
    input  logic [FRER_FN_W-1:0] i_view_rd_fn,
    output logic [   SLOT_W-1:0] o_view_slot,

    // window read of a release, given one cycle ahead of the read stage,
    // data one cycle after it. The enable comes in two equal copies, one
    // for the window and one for the park queue, to split its load.
    input  logic [           1:0] i_spec_pre_en,
    input  logic [WIN_ADDR_W-1:0] i_spec_pre_addr,
    input  logic                  i_spec_rd_en,
    input  logic [WIN_ADDR_W-1:0] i_spec_rd_addr,
    output logic [    CELL_W-1:0] o_spec_rd_data,

    // operation, answered in the same cycle but for read data
    input  logic                     i_op_valid,
    input  op_e                      i_op,
    input  logic     [FRER_FN_W-1:0] i_fn,
    input  logic                     i_rtag,
    input  logic     [    SEQ_W-1:0] i_seq,
    input  logic     [    SEQ_W-1:0] i_seq_copy,
    input  logic     [   CELL_W-1:0] i_frame,
    input  logic                     i_cfg_write,
    input  logic     [RCV_REG_W-1:0] i_cfg_reg,
    input  logic     [     US_W-1:0] i_cfg_wdata,
    input  logic     [  STAMP_W-1:0] i_now_us,
    output verdict_e                 o_verdict,
    output logic     [         31:0] o_cfg_rdata,
    output logic                     o_cfg_err,
    output logic                     o_irq,

    // Release slot of the operation, one cycle ahead of it. A release whose
    // slot is no longer the first held one changes nothing and is stale.
    input  logic [SLOT_W-1:0] i_next_slot,
    output logic              o_release,
    output logic              o_stale,

    // the operation one cycle later commits its writes
    input logic i_commit,

    // pending release work one cycle later
    output logic                 o_done_valid,
    output logic [FRER_FN_W-1:0] o_done_fn,
    output logic                 o_done_release,
    output logic                 o_work_left,

    // timer view of the written state
    output logic                   o_tmr_wr_en,
    output logic   [FRER_FN_W-1:0] o_tmr_wr_fn,
    output timer_t                 o_tmr_wr_data,

    // initialization sweep
    input logic                 i_clear,
    input logic [FRER_FN_W-1:0] i_clear_fn
);

  localparam int unsigned SEL_COPIES = 8;
  localparam int unsigned SLICE_W = (RCV_STATE_W + SEL_COPIES - 1) / SEL_COPIES;

  rcv_state_t                  ram_data;
  logic       [ FRER_FN_W-1:0] rd_fn_q_r;
  rcv_state_t                  base_r;
  rcv_state_t                  base_nxt;
  logic                        hit4;
  logic                        hit5;
  rcv_state_t                  nxt;
  logic                        release_now;
  rcv_inc_t                    inc;
  rcv_inc_t                    inc4_r;
  logic       [          31:0] cfg_rdata;
  logic       [          31:0] cfg_rdata4_r;
  logic       [ RCV_REG_W-1:0] cfg_reg4_r;
  rcv_count_t                  count;

  // write-back stage and two later copies for the bypass
  logic                        valid4_r;
  logic       [ FRER_FN_W-1:0] fn4_r;
  rcv_state_t                  st4_r;
  (* keep *)logic       [    SLOT_W-1:0] rel_slot_out_r;
  logic                        release4_r;
  logic                        commit4;
  logic                        win_we_r;
  logic       [WIN_ADDR_W-1:0] win_addr_r;
  logic       [    CELL_W-1:0] win_frame_r;
  logic                        valid5_r;
  logic       [ FRER_FN_W-1:0] fn5_r;
  rcv_state_t                  st5_r;

  // window
  logic                        win_wr_en;
  logic       [WIN_ADDR_W-1:0] win_wr_addr;
  logic                        win_rd_en;
  logic                        win_park;
  logic                        win_en;
  logic       [WIN_ADDR_W-1:0] win_addr;

  // --------------------------------------------------------------------------
  // State RAM
  // --------------------------------------------------------------------------
  rbt_ram_1r1w #(
      .DEPTH(NUM_FRER_FN),
      .WIDTH(RCV_STATE_W)
  ) u_state (
      .i_clk    (i_clk),
      .i_wr_en  (i_clear | commit4),
      .i_wr_addr(i_clear ? i_clear_fn : fn4_r),
      .i_wr_data(i_clear ? rcv_state_reset() : st4_r),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_fn),
      .o_rd_data(ram_data)
  );

  // --------------------------------------------------------------------------
  // Window of held frame identifiers
  // --------------------------------------------------------------------------
  // One port serves the park of the write-back stage and the early read of a
  // release. The window registers its inputs per macro row, so a read is
  // given from stage 2 and latched in stage 3. A park that meets a read given
  // in the same cycle waits in a small queue that writes in cycles without
  // one. Reads are given by operations four stages younger than the parks,
  // so at most four parks wait.
  localparam int unsigned PARK_DEPTH = 5;
  localparam int unsigned PARK_CNT_W = 3;

  logic [PARK_DEPTH-1:0][WIN_ADDR_W-1:0] park_addr_r;
  logic [PARK_DEPTH-1:0][    CELL_W-1:0] park_frame_r;
  logic [PARK_CNT_W-1:0]                 park_count_r;
  logic                                  park_head;
  logic                                  park_push;
  logic [PARK_CNT_W-1:0]                 park_count_nxt;
  logic                                  fwd_hit;
  logic [    CELL_W-1:0]                 fwd_frame;
  logic                                  fwd_hit_r;
  logic [    CELL_W-1:0]                 fwd_frame_r;
  logic [    CELL_W-1:0]                 win_rd_data;
  logic [WIN_ADDR_W-1:0]                 win_wr_addr_q;
  logic [    CELL_W-1:0]                 win_wr_frame_q;

  assign commit4  = valid4_r && i_commit;
  assign win_park = win_we_r && commit4;

  always_comb begin
    // write the oldest waiting park, or the new one, when no read needs the port
    park_head      = !i_spec_pre_en[1] && (park_count_r != '0);
    park_push      = win_park && (i_spec_pre_en[1] || (park_count_r != '0));
    win_en         = i_spec_pre_en[0] || (park_count_r != '0) || win_park;
    win_wr_addr_q  = (park_count_r != '0) ? park_addr_r[0] : win_addr_r;
    win_wr_frame_q = (park_count_r != '0) ? park_frame_r[0] : win_frame_r;
    win_addr       = i_spec_pre_en[0] ? i_spec_pre_addr : win_wr_addr_q;
    park_count_nxt = park_count_r + PARK_CNT_W'(park_push) - PARK_CNT_W'(park_head);

    // A read latches in stage 3. The RAM then holds every write given two or
    // more cycles before, and none was given in the cycle before, so the
    // waiting parks and the park of this cycle are exactly the writes it
    // misses. It takes the youngest waiting frame of its slot.
    fwd_hit        = 1'b0;
    fwd_frame      = '0;
    for (int k = 0; k < PARK_DEPTH; k++) begin
      if ((PARK_CNT_W'(k) < park_count_r) && (park_addr_r[k] == i_spec_rd_addr)) begin
        fwd_hit   = 1'b1;
        fwd_frame = park_frame_r[k];
      end
    end
    if (win_park && (win_addr_r == i_spec_rd_addr)) begin
      fwd_hit   = 1'b1;
      fwd_frame = win_frame_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_count_r <= '0;
      fwd_hit_r    <= 1'b0;
    end else begin
      park_count_r <= park_count_nxt;
      fwd_hit_r    <= i_spec_rd_en && fwd_hit;
    end
    fwd_frame_r <= fwd_frame;
    // shift out the head, then append at the new tail
    for (int k = 0; k < PARK_DEPTH; k++) begin
      if (park_head && (k < PARK_DEPTH - 1)) begin
        park_addr_r[k]  <= park_addr_r[k+1];
        park_frame_r[k] <= park_frame_r[k+1];
      end
      if (park_push && (PARK_CNT_W'(k) == park_count_r - PARK_CNT_W'(park_head))) begin
        park_addr_r[k]  <= win_addr_r;
        park_frame_r[k] <= win_frame_r;
      end
    end
  end

  rbt_ram_1p #(
      .DEPTH(NUM_WIN),
      .WIDTH(CELL_W),
      .STAGE(1'b1)
  ) u_window (
      .i_clk  (i_clk),
      .i_en   (win_en),
      .i_we   (!i_spec_pre_en[0]),
      .i_addr (win_addr),
      .i_wdata(win_wr_frame_q),
      .o_rdata(win_rd_data)
  );

  assign o_spec_rd_data = fwd_hit_r ? fwd_frame_r : win_rd_data;

  // --------------------------------------------------------------------------
  // Release view: the slot that the next release of each function reads
  // --------------------------------------------------------------------------
  rbt_ram_1r1w #(
      .DEPTH(NUM_FRER_FN),
      .WIDTH(SLOT_W)
  ) u_view (
      .i_clk    (i_clk),
      .i_wr_en  (commit4),
      .i_wr_addr(fn4_r),
      .i_wr_data(next_slot(st4_r.held, rel_slot_out_r)),
      .i_rd_en  (i_view_rd_en),
      .i_rd_addr(i_view_rd_fn),
      .o_rd_data(o_view_slot)
  );

  // --------------------------------------------------------------------------
  // Bypass
  // --------------------------------------------------------------------------
  // The RAM word cannot show the writes of the three operations ahead: one
  // is written now, one was written on the edge that registered the word and
  // one on the edge of the read itself. The two older ones and the RAM word
  // are merged into base_r one cycle early.
  assign hit4 = commit4 && (fn4_r == rd_fn_q_r);
  assign hit5 = valid5_r && (fn5_r == rd_fn_q_r);

  always_comb begin
    if (hit4) begin
      base_nxt = st4_r;
    end else if (hit5) begin
      base_nxt = st5_r;
    end else begin
      base_nxt = ram_data;
    end
  end

  // The newest write is known only when the meter result of its frame
  // arrives, in the cycle of the operation. A release never enters right
  // behind an operation of its function, so it always takes the merged word. The operation is therefore
  // worked on both candidate states, and the commit picks the result at
  // the end of the cycle. The pick drives every result bit, so its match is
  // kept in several copies.
  (* keep *) logic [SEL_COPIES:0] match4_r;
  (* keep *) logic [REL_COPIES-1:0][SLOT_W-1:0] rel_slot_base_r;
  (* keep *) logic [REL_COPIES-1:0][SLOT_W-1:0] rel_slot4_r;
  (* keep *) logic [REL_COPIES-1:0][SLOT_W-1:0] slot_base_r;
  (* keep *) logic [REL_COPIES-1:0][SLOT_W-1:0] slot_fwd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_fn_q_r       <= '0;
      match4_r        <= '0;
      base_r          <= '0;
      rel_slot_base_r <= '0;
      slot_base_r     <= '0;
      slot_fwd_r      <= '0;
    end else begin
      rd_fn_q_r       <= i_rd_fn;
      match4_r        <= {(SEL_COPIES + 1) {i_op_valid && (i_fn == rd_fn_q_r)}};
      base_r          <= base_nxt;
      rel_slot_base_r <= {REL_COPIES{base_nxt.rel[SLOT_W-1:0]}};
      slot_base_r     <= {REL_COPIES{i_next_slot}};
      slot_fwd_r      <= {REL_COPIES{i_next_slot}};
    end
  end

  // --------------------------------------------------------------------------
  // Operation on both candidates
  // --------------------------------------------------------------------------
  typedef struct packed {
    verdict_e              verdict;
    logic [31:0]           cfg_rdata;
    logic                  cfg_err;
    logic                  irq;
    logic                  release_now;
    rcv_inc_t              inc;
    logic                  win_wr_en;
    logic [WIN_ADDR_W-1:0] win_wr_addr;
    logic                  win_rd_en;
    logic                  stale;
  } step_out_t;

  rcv_state_t nxt_base;
  rcv_state_t nxt_fwd;
  step_out_t  out_base;
  step_out_t  out_fwd;
  step_out_t  out_pick;

  rbt_frer_step u_step_base (
      .i_op_valid   (i_op_valid),
      .i_op         (i_op),
      .i_fn         (i_fn),
      .i_rtag       (i_rtag),
      .i_seq        (i_seq),
      .i_cfg_write  (i_cfg_write),
      .i_cfg_reg    (i_cfg_reg),
      .i_cfg_wdata  (i_cfg_wdata),
      .i_now_us     (i_now_us),
      .i_state      (base_r),
      .i_rel_slot   (rel_slot_base_r),
      .i_slot       (slot_base_r),
      .o_state      (nxt_base),
      .o_verdict    (out_base.verdict),
      .o_cfg_rdata  (out_base.cfg_rdata),
      .o_cfg_err    (out_base.cfg_err),
      .o_irq        (out_base.irq),
      .o_release    (out_base.release_now),
      .o_inc        (out_base.inc),
      .o_stale      (out_base.stale),
      .o_win_wr_en  (out_base.win_wr_en),
      .o_win_wr_addr(out_base.win_wr_addr),
      .o_win_rd_en  (out_base.win_rd_en)
  );

  rbt_frer_step #(
      .RELEASE_EN(1'b0)
  ) u_step_fwd (
      .i_op_valid   (i_op_valid),
      .i_op         (i_op),
      .i_fn         (i_fn),
      .i_rtag       (i_rtag),
      .i_seq        (i_seq_copy),
      .i_cfg_write  (i_cfg_write),
      .i_cfg_reg    (i_cfg_reg),
      .i_cfg_wdata  (i_cfg_wdata),
      .i_now_us     (i_now_us),
      .i_state      (st4_r),
      .i_rel_slot   (rel_slot4_r),
      .i_slot       (slot_fwd_r),
      .o_state      (nxt_fwd),
      .o_verdict    (out_fwd.verdict),
      .o_cfg_rdata  (out_fwd.cfg_rdata),
      .o_cfg_err    (out_fwd.cfg_err),
      .o_irq        (out_fwd.irq),
      .o_release    (out_fwd.release_now),
      .o_inc        (out_fwd.inc),
      .o_stale      (out_fwd.stale),
      .o_win_wr_en  (out_fwd.win_wr_en),
      .o_win_wr_addr(out_fwd.win_wr_addr),
      .o_win_rd_en  (out_fwd.win_rd_en)
  );

  // pick by the commit of the operation ahead
  logic [RCV_STATE_W-1:0] nxt_bits;
  logic [RCV_STATE_W-1:0] nxt_base_bits;
  logic [RCV_STATE_W-1:0] nxt_fwd_bits;

  assign nxt_base_bits = nxt_base;
  assign nxt_fwd_bits  = nxt_fwd;

  for (genvar b = 0; b < RCV_STATE_W; b++) begin : g_pick
    assign nxt_bits[b] = (match4_r[b/SLICE_W] && i_commit) ? nxt_fwd_bits[b] : nxt_base_bits[b];
  end

  assign nxt         = rcv_state_t'(nxt_bits);
  assign out_pick    = (match4_r[SEL_COPIES] && i_commit) ? out_fwd : out_base;
  assign o_verdict   = out_pick.verdict;
  assign cfg_rdata   = out_pick.cfg_rdata;
  assign o_cfg_err   = out_pick.cfg_err;
  assign o_irq       = out_pick.irq;
  assign release_now = out_pick.release_now;
  assign inc         = out_pick.inc;
  assign win_wr_en   = out_pick.win_wr_en;
  assign win_wr_addr = out_pick.win_wr_addr;
  assign win_rd_en   = out_pick.win_rd_en;

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  rbt_frer_count u_count (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rd_en    (i_op_valid),
      .i_rd_fn    (i_fn),
      .i_upd_valid(commit4),
      .i_upd_fn   (fn4_r),
      .i_inc      (inc4_r),
      .o_value    (count),
      .i_clear    (i_clear),
      .i_clear_fn (i_clear_fn)
  );

  // register reads answer one cycle after the operation
  always_comb begin
    unique case (cfg_reg4_r)
      RCV_PASSED: o_cfg_rdata = count.passed;
      RCV_DISC:   o_cfg_rdata = count.discarded;
      RCV_OOO:    o_cfg_rdata = count.out_of_ord;
      RCV_ROGUE:  o_cfg_rdata = count.rogue;
      RCV_LOST:   o_cfg_rdata = count.lost;
      RCV_TAGLES: o_cfg_rdata = count.tagless;
      RCV_RESETS: o_cfg_rdata = count.resets;
      default:    o_cfg_rdata = cfg_rdata4_r;
    endcase
  end

  // --------------------------------------------------------------------------
  // Write-back stages
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid4_r       <= 1'b0;
      fn4_r          <= '0;
      st4_r          <= '0;
      rel_slot4_r    <= '0;
      rel_slot_out_r <= '0;
      release4_r     <= 1'b0;
      win_we_r       <= 1'b0;
      win_addr_r     <= '0;
      win_frame_r    <= '0;
      valid5_r       <= 1'b0;
      fn5_r          <= '0;
      st5_r          <= '0;
      inc4_r         <= '0;
      cfg_rdata4_r   <= '0;
      cfg_reg4_r     <= '0;
    end else begin
      valid4_r       <= i_op_valid;
      fn4_r          <= i_fn;
      st4_r          <= nxt;
      rel_slot4_r    <= {REL_COPIES{nxt.rel[SLOT_W-1:0]}};
      rel_slot_out_r <= nxt.rel[SLOT_W-1:0];
      release4_r     <= i_op_valid && (i_op == OP_RELEASE);
      win_we_r       <= win_wr_en;
      win_addr_r     <= win_wr_addr;
      win_frame_r    <= i_frame;
      valid5_r       <= commit4;
      fn5_r          <= fn4_r;
      st5_r          <= st4_r;
      inc4_r         <= inc;
      cfg_rdata4_r   <= cfg_rdata;
      cfg_reg4_r     <= i_cfg_reg;
    end
  end

  assign o_release = i_op_valid && release_now;
  assign o_stale = out_pick.stale;
  assign o_done_valid = commit4;
  assign o_done_fn = fn4_r;
  assign o_done_release = release4_r;
  assign o_work_left = !st4_r.take_any && (st4_r.held[rel_slot_out_r] || st4_r.flushing);

  assign o_tmr_wr_en = i_clear | commit4;
  assign o_tmr_wr_fn = i_clear ? i_clear_fn : fn4_r;
  assign o_tmr_wr_data.reset_armed = !i_clear && !st4_r.take_any && !st4_r.reset_pending;
  assign o_tmr_wr_data.last_us = st4_r.last_us;
  assign o_tmr_wr_data.reset_to = st4_r.reset_to;
  assign o_tmr_wr_data.hold_armed = !i_clear && (st4_r.held_count != '0) && !st4_r.flushing &&
                                    !st4_r.reset_pending;
  assign o_tmr_wr_data.hold_us = st4_r.hold_us;
  assign o_tmr_wr_data.hold_to = st4_r.hold_to;

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Invariants
  // --------------------------------------------------------------------------
  a_window_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(win_wr_en && win_rd_en));
  a_park_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) park_count_r < PARK_CNT_W'(PARK_DEPTH));
  a_release_not_forwarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_op_valid && (i_op == OP_RELEASE) |-> !match4_r[SEL_COPIES]);
  a_read_given_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_spec_pre_en[0] |=> i_spec_rd_en);
  a_pre_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_spec_pre_en[0] == i_spec_pre_en[1]);
  // An event never moves the release point past a flush target, so only a
  // release operation ends a flush.
  logic [SEQ_W-1:0] flush_gap;
  assign flush_gap = st4_r.flush_to - st4_r.rel;
  a_flush_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid4_r && st4_r.flushing && !st4_r.reset_pending |->
      (flush_gap != '0) && !flush_gap[SEQ_W-1]);
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_clear && valid4_r));
  a_held_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid4_r |-> (32'(st4_r.held_count) < NUM_SLOTS));
  a_held_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid4_r && (st4_r.held_count == '0) |-> (st4_r.held == '0));
  a_reset_flushes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid4_r && st4_r.reset_pending |-> st4_r.flushing);
  a_take_any_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid4_r && st4_r.take_any |-> (st4_r.held_count == '0) && !st4_r.flushing);
  a_idle_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid4_r && !st4_r.take_any && (st4_r.held_count == '0) && !st4_r.flushing
      |-> (st4_r.rel == st4_r.recov + 1'b1));
`endif

endmodule
