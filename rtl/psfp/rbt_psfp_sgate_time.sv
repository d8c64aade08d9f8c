// ============================================================================
// rbt_psfp_sgate_time.sv : stream gate edge times and divider
// ============================================================================
module rbt_psfp_sgate_time
  import rbt_pkg::*;
  import rbt_psfp_pkg::*;
  import rbt_psfp_sgate_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [TIME_W-1:0] i_time_ns,

    // sequencer state and the gate under way
    input seq_e      i_seq,
    input seq_e      i_seq_nxt,
    input job_e      i_job,
    input sg_edge_e  i_kind,
    input sg_slot_t  i_slot,
    input logic      i_pending,
    input logic      i_promote,
    input logic      i_need,
    input sg_mode_e  i_mode,
    input sg_admin_t i_job_admin,

    // table data
    input  sg_ctx_t   i_ctx,
    output sg_ctx_t   o_ctx,
    input  sg_entry_t i_entry,

    // results
    output logic                     o_entry_first,
    output logic                     o_cycle_swap,
    output logic        [TIME_W-1:0] o_edge,
    output gate_state_t              o_walk_state,
    output logic                     o_walk_stop,
    output logic                     o_change_now,
    output logic                     o_div_done,
    output logic                     o_pos_zero
);

  localparam int unsigned HALF_W = SQ_HALF_W;
  localparam int unsigned OFF_W = SQ_OFF_W;

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------
  sg_ctx_t                      ctx_r;
  sg_ctx_t                      ctx_nxt;
  logic        [     OFF_W-1:0] fin_r;
  logic        [     OFF_W-1:0] fin_nxt;
  logic        [    TIME_W-1:0] start_r;
  logic        [    TIME_W-1:0] start_nxt;
  logic        [    TIME_W-1:0] cend_r;
  logic        [    TIME_W-1:0] cend_nxt;
  logic                         cswap_r;
  logic                         cswap_nxt;
  logic        [     OFF_W-1:0] sum_r;
  logic        [     OFF_W-1:0] sum_nxt;
  logic        [     OFF_W-1:0] acc_r;
  logic        [     OFF_W-1:0] acc_nxt;
  logic        [     OFF_W-1:0] reach_r;
  logic        [     OFF_W-1:0] reach_nxt;
  logic        [      HALF_W:0] lo_r;
  logic        [      HALF_W:0] lo_nxt;
  logic        [      HALF_W:0] alt_r;
  logic        [      HALF_W:0] alt_nxt;
  logic        [      HALF_W:0] ch_lo_r;
  logic        [      HALF_W:0] ch_lo_nxt;
  logic        [    TIME_W-1:0] change_r;
  logic        [    TIME_W-1:0] change_nxt;
  logic        [    TIME_W-1:0] snap_r;
  logic        [    TIME_W-1:0] snap_nxt;
  logic        [    TIME_W-1:0] diff_r;
  logic        [    TIME_W-1:0] diff_nxt;
  logic                         neg_r;
  logic                         neg_nxt;
  logic        [     OFF_W-1:0] pos_r;
  logic        [     OFF_W-1:0] pos_nxt;
  logic        [    TIME_W-1:0] prev_start_r;
  logic        [    TIME_W-1:0] prev_start_nxt;
  logic        [      HALF_W:0] prev_lo_r;
  logic        [      HALF_W:0] prev_lo_nxt;
  logic                         in_ext_r;
  logic                         in_ext_nxt;
  logic                         has_next_r;
  logic                         has_next_nxt;
  logic        [    TIME_W-1:0] edge_at_r;
  logic        [    TIME_W-1:0] edge_at_nxt;
  gate_state_t                  walk_state_r;
  gate_state_t                  walk_state_nxt;

  // sequencer state, one flag per state
  logic        [  SQ_COUNT-1:0] at_r;

  // divider
  logic                         div_start;
  logic        [    TIME_W-1:0] div_dividend;
  logic        [INTERVAL_W-1:0] div_divisor;
  logic                         div_done;
  logic        [INTERVAL_W-1:0] div_remainder;
  logic                         div_busy;
  // Only the remainder is used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [    TIME_W-1:0] div_quotient;
  /* verilator lint_on UNUSEDSIGNAL */

  rbt_divider #(
      .DIVIDEND_W(TIME_W),
      .DIVISOR_W (INTERVAL_W)
  ) u_divider (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (div_start),
      .i_dividend (div_dividend),
      .i_divisor  (div_divisor),
      .o_busy     (div_busy),
      .o_done     (div_done),
      .o_quotient (div_quotient),
      .o_remainder(div_remainder)
  );

  // --------------------------------------------------------------------------
  // Edge arithmetic by sequencer state
  // --------------------------------------------------------------------------
  // The state is kept again as one flag per state, registered from the next
  // state of the sequencer, so that no state decode lies before the adders.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      at_r <= SQ_COUNT'(1) << SQ_SWEEP;
    end else begin
      at_r <= SQ_COUNT'(1) << i_seq_nxt;
    end
  end

  always_comb begin
    // The carry out of a high half is not used.
    /* verilator lint_off UNUSEDSIGNAL */
    logic    [HALF_W:0] hi_diff;
    /* verilator lint_on UNUSEDSIGNAL */
    logic    [HALF_W:0] ext_hi;
    sg_ctx_t            loaded;

    ctx_nxt        = ctx_r;
    fin_nxt        = fin_r;
    start_nxt      = start_r;
    cend_nxt       = cend_r;
    cswap_nxt      = cswap_r;
    sum_nxt        = sum_r;
    acc_nxt        = acc_r;
    reach_nxt      = reach_r;
    lo_nxt         = lo_r;
    alt_nxt        = alt_r;
    ch_lo_nxt      = ch_lo_r;
    change_nxt     = change_r;
    snap_nxt       = snap_r;
    diff_nxt       = diff_r;
    neg_nxt        = neg_r;
    pos_nxt        = pos_r;
    prev_start_nxt = prev_start_r;
    prev_lo_nxt    = prev_lo_r;
    in_ext_nxt     = in_ext_r;
    has_next_nxt   = has_next_r;
    edge_at_nxt    = edge_at_r;
    walk_state_nxt = walk_state_r;

    o_ctx          = ctx_r;
    o_edge         = cend_r;
    div_start      = 1'b0;
    div_dividend   = diff_r;
    div_divisor    = ctx_r.oper.cycle;

    loaded         = i_ctx;
    hi_diff        = '0;
    ext_hi         = '0;

    case (1'b1)
      at_r[SQ_SWEEP]: begin
        o_ctx = '0;
      end

      // ---- context loaded ---------------------------------------------------
      at_r[SQ_CTX]: begin
        if (i_promote && i_job == JOB_RESTART) begin
          loaded.oper = loaded.pend;
        end
        ctx_nxt = loaded;
      end

      // cycle end from the cycle start, and the change against it
      at_r[SQ_CE_LO]: begin
        neg_nxt   = !time_ge(ctx_r.change, start_r);
        lo_nxt    = add_cs(start_r[HALF_W-1:0], ctx_r.oper.cycle, 1'b0);
        reach_nxt = add_cs(ctx_r.oper.cycle, ctx_r.oper.ext, 1'b0);
        ch_lo_nxt = sub_cs(ctx_r.change[HALF_W-1:0], start_r[HALF_W-1:0], 1'b0);
      end
      at_r[SQ_CE_HI]: begin
        cend_nxt = {start_r[TIME_W-1:HALF_W] + HALF_W'(lo_r[HALF_W]), lo_r[HALF_W-1:0]};
        cswap_nxt = 1'b0;
        hi_diff = sub_cs(ctx_r.change[TIME_W-1:HALF_W], start_r[TIME_W-1:HALF_W], ch_lo_r[HALF_W]);
        diff_nxt = {hi_diff[HALF_W-1:0], ch_lo_r[HALF_W-1:0]};
      end
      at_r[SQ_CH_DECIDE]: begin
        // The change cuts this cycle short, or extends it when the next
        // cycle would start less than the extension before the change. A
        // change at the cycle end swaps there without starting a new cycle.
        if (neg_r || (diff_r[TIME_W-1:HALF_W] == '0
                      && (diff_r[HALF_W-1:0] <= ctx_r.oper.cycle
                          || {1'b0, diff_r[HALF_W-1:0]} < reach_r))) begin
          cend_nxt  = ctx_r.change;
          cswap_nxt = 1'b1;
        end
      end

      // entry end as an absolute time
      at_r[SQ_EE_LO]: begin
        has_next_nxt = ({1'b0, i_slot} + 1'b1 < ctx_r.oper.len)
                     && (cswap_r || fin_r < OFF_W'(ctx_r.oper.cycle));
        lo_nxt = {1'b0, start_r[HALF_W-1:0]} + {1'b0, fin_r[HALF_W-1:0]};
      end
      at_r[SQ_EE_HI]: begin
        edge_at_nxt = {
          start_r[TIME_W-1:HALF_W] + HALF_W'(fin_r[OFF_W-1:HALF_W]) + HALF_W'(lo_r[HALF_W]),
          lo_r[HALF_W-1:0]
        };
      end

      // the earlier of the entry end and the cycle end
      at_r[SQ_PICK]: begin
        if (!o_entry_first) begin
          edge_at_nxt = cend_r;
        end
      end
      at_r[SQ_PAY]: begin
        o_edge           = edge_at_r;
        o_ctx.start      = start_r;
        o_ctx.fin        = fin_r;
        o_ctx.cycle_end  = cend_r;
        o_ctx.cycle_swap = cswap_r;
      end

      // ---- restart: position in the cycle from the time --------------------
      // The sign of the distance is compared whole a cycle ahead, to keep it
      // out of the select of the high half.
      at_r[SQ_RS_LO]: begin
        snap_nxt = i_time_ns;
        neg_nxt  = !time_ge(i_time_ns, ctx_r.oper.base);
        lo_nxt   = sub_cs(i_time_ns[HALF_W-1:0], ctx_r.oper.base[HALF_W-1:0], 1'b0);
        alt_nxt  = sub_cs(ctx_r.oper.base[HALF_W-1:0], i_time_ns[HALF_W-1:0], 1'b0);
      end
      at_r[SQ_RS_HI]: begin
        hi_diff  = sub_cs(snap_r[TIME_W-1:HALF_W], ctx_r.oper.base[TIME_W-1:HALF_W], lo_r[HALF_W]);
        diff_nxt = {hi_diff[HALF_W-1:0], lo_r[HALF_W-1:0]};
        if (neg_r) begin
          hi_diff =
              sub_cs(ctx_r.oper.base[TIME_W-1:HALF_W], snap_r[TIME_W-1:HALF_W], alt_r[HALF_W]);
          diff_nxt = {hi_diff[HALF_W-1:0], alt_r[HALF_W-1:0]};
        end
      end
      at_r[SQ_RS_DIV]: begin
        if (!div_busy && !div_done) begin
          div_start = 1'b1;
        end
      end
      at_r[SQ_RS_POS]: begin
        ext_hi  = sub_cs(ctx_r.oper.cycle, div_remainder, 1'b0);
        pos_nxt = OFF_W'((neg_r && div_remainder != '0) ? ext_hi[HALF_W-1:0] : div_remainder);
      end
      at_r[SQ_RS_CS_LO]: begin
        lo_nxt = sub_cs(snap_r[HALF_W-1:0], pos_r[HALF_W-1:0], 1'b0);
      end
      at_r[SQ_RS_CS_HI]: begin
        hi_diff   = sub_cs(snap_r[TIME_W-1:HALF_W], '0, lo_r[HALF_W]);
        start_nxt = {hi_diff[HALF_W-1:0], lo_r[HALF_W-1:0]};
        acc_nxt   = '0;
      end

      // A time that lies less than the extension before a pending change
      // belongs to the previous cycle, which runs on to the change.
      at_r[SQ_RS_EX_LO]: begin
        ch_lo_nxt   = sub_cs(ctx_r.change[HALF_W-1:0], start_r[HALF_W-1:0], 1'b0);
        prev_lo_nxt = sub_cs(start_r[HALF_W-1:0], ctx_r.oper.cycle, 1'b0);
      end
      at_r[SQ_RS_EX_HI]: begin
        ext_hi = sub_cs(ctx_r.change[TIME_W-1:HALF_W], start_r[TIME_W-1:HALF_W], ch_lo_r[HALF_W]);
        in_ext_nxt = (ext_hi == '0) && (ch_lo_r[HALF_W-1:0] != '0)
                   && (ch_lo_r[HALF_W-1:0] < ctx_r.oper.ext);
        hi_diff = sub_cs(start_r[TIME_W-1:HALF_W], '0, prev_lo_r[HALF_W]);
        prev_start_nxt = {hi_diff[HALF_W-1:0], prev_lo_r[HALF_W-1:0]};
      end
      at_r[SQ_RS_EX_SET]: begin
        if (i_pending && in_ext_r) begin
          start_nxt = prev_start_r;
          ext_hi    = add_cs(pos_r[HALF_W-1:0], ctx_r.oper.cycle, 1'b0);
          pos_nxt   = {pos_r[HALF_W] ^ ext_hi[HALF_W], ext_hi[HALF_W-1:0]};
        end
      end
      at_r[SQ_WALK_ADD]: begin
        ext_hi         = add_cs(acc_r[HALF_W-1:0], HALF_W'(i_entry.gap), 1'b0);
        sum_nxt        = {acc_r[HALF_W] ^ ext_hi[HALF_W], ext_hi[HALF_W-1:0]};
        walk_state_nxt = i_entry.state;
      end
      at_r[SQ_WALK_CMP]: begin
        if (o_walk_stop) begin
          fin_nxt = sum_r;
        end else begin
          acc_nxt = sum_r;
        end
      end

      // ---- change time: base if ahead, else the next cycle boundary --------
      // The change time comes from the admin parameters alone, so that the
      // context is read only once it is known.
      at_r[SQ_CM_LO]: begin
        snap_nxt = i_time_ns;
        neg_nxt  = !time_ge(i_time_ns, i_job_admin.base);
        lo_nxt   = sub_cs(i_time_ns[HALF_W-1:0], i_job_admin.base[HALF_W-1:0], 1'b0);
      end
      at_r[SQ_CM_HI]: begin
        hi_diff  = sub_cs(snap_r[TIME_W-1:HALF_W], i_job_admin.base[TIME_W-1:HALF_W], lo_r[HALF_W]);
        diff_nxt = {hi_diff[HALF_W-1:0], lo_r[HALF_W-1:0]};
      end
      at_r[SQ_CM_DIV]: begin
        div_divisor = i_job_admin.cycle;
        if (o_change_now) begin
          change_nxt = i_job_admin.base;
        end else if (!div_busy && !div_done) begin
          div_start = 1'b1;
        end
      end
      at_r[SQ_CM_BACK_LO]: begin
        lo_nxt  = sub_cs(snap_r[HALF_W-1:0], div_remainder, 1'b0);
        pos_nxt = OFF_W'(div_remainder);
      end
      at_r[SQ_CM_BACK_HI]: begin
        hi_diff    = sub_cs(snap_r[TIME_W-1:HALF_W], '0, lo_r[HALF_W]);
        change_nxt = {hi_diff[HALF_W-1:0], lo_r[HALF_W-1:0]};
        lo_nxt     = add_cs(lo_r[HALF_W-1:0], i_job_admin.cycle, 1'b0);
      end
      at_r[SQ_CM_FWD]: begin
        hi_diff    = add_cs(change_r[TIME_W-1:HALF_W], '0, lo_r[HALF_W]);
        change_nxt = {hi_diff[HALF_W-1:0], lo_r[HALF_W-1:0]};
      end
      at_r[SQ_CM_LOAD]: begin
        if (i_promote) begin
          loaded.oper = loaded.pend;
        end
        loaded.pend   = i_job_admin;
        loaded.change = change_r;
        ctx_nxt       = loaded;
      end
      at_r[SQ_CM_PLACE]: begin
        // An idle list swaps at the change. A running list places the change
        // against its current cycle from the stored cycle start.
        if (i_mode == SG_IDLE) begin
          o_ctx.cycle_end  = ctx_r.change;
          o_ctx.cycle_swap = 1'b1;
          ctx_nxt          = o_ctx;
          cend_nxt         = ctx_r.change;
          cswap_nxt        = 1'b1;
          start_nxt        = ctx_r.start;
          fin_nxt          = ctx_r.fin;
          has_next_nxt     = 1'b0;
        end else if ((i_mode == SG_RUN || i_mode == SG_ALIGN) && !i_need) begin
          start_nxt = ctx_r.start;
          fin_nxt   = ctx_r.fin;
        end
      end

      default: ;
    endcase
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    ctx_r        <= ctx_nxt;
    fin_r        <= fin_nxt;
    start_r      <= start_nxt;
    cend_r       <= cend_nxt;
    cswap_r      <= cswap_nxt;
    sum_r        <= sum_nxt;
    acc_r        <= acc_nxt;
    reach_r      <= reach_nxt;
    lo_r         <= lo_nxt;
    alt_r        <= alt_nxt;
    ch_lo_r      <= ch_lo_nxt;
    change_r     <= change_nxt;
    snap_r       <= snap_nxt;
    diff_r       <= diff_nxt;
    neg_r        <= neg_nxt;
    pos_r        <= pos_nxt;
    prev_start_r <= prev_start_nxt;
    prev_lo_r    <= prev_lo_nxt;
    in_ext_r     <= in_ext_nxt;
    has_next_r   <= has_next_nxt;
    edge_at_r    <= edge_at_nxt;
    walk_state_r <= walk_state_nxt;
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign o_entry_first = has_next_r && (edge_at_r[TIME_W-1:HALF_W] < cend_r[TIME_W-1:HALF_W]
                                        || (edge_at_r[TIME_W-1:HALF_W] == cend_r[TIME_W-1:HALF_W]
                                            && edge_at_r[HALF_W-1:0] < cend_r[HALF_W-1:0]));
  assign o_walk_stop = sum_r > pos_r || ({1'b0, i_slot} + 1'b1 >= ctx_r.oper.len);
  assign o_change_now = neg_r || diff_r == '0;
  assign o_cycle_swap = cswap_r;
  assign o_walk_state = walk_state_r;
  assign o_div_done = div_done;
  assign o_pos_zero = (pos_r == '0);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_state_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) at_r == SQ_COUNT'(1) << i_seq);
  a_div_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_start |-> !div_busy);
  a_entry_before_cycle_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_seq == SQ_PAY && i_kind == SG_EDGE_ENTRY |-> edge_at_r < cend_r);
  a_walk_in_reach :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_seq == SQ_WALK_RD |-> pos_r < OFF_W'(ctx_r.oper.cycle) + OFF_W'(ctx_r.oper.ext));
`endif

endmodule
