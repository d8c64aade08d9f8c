// ============================================================================
// rbt_gcl_cycle.sv : gate list cycle end and change placement
// ============================================================================
module rbt_gcl_cycle
  import rbt_pkg::*;
  import rbt_gcl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // sequencing from the list control
    input logic i_start,
    input logic i_hold,
    input logic i_place,
    input logic i_abort,

    // cycle start, oper parameters and change time
    input logic [    TIME_W-1:0] i_cycle_start,
    input logic [    HALF_W-1:0] i_cycle_start_hi_inc,
    input logic [INTERVAL_W-1:0] i_oper_cycle,
    input logic [INTERVAL_W-1:0] i_oper_ext,
    input logic                  i_pending,
    input logic [    TIME_W-1:0] i_change_time,
    input logic [    TIME_W-1:0] i_change_min,

    // result: the next cycle edge, and a cycle extended up to the change
    output logic              o_load,
    output logic [TIME_W-1:0] o_edge,
    output logic              o_edge_swap,
    output logic              o_flush,
    output logic              o_extend,
    output logic [HALF_W-1:0] o_extend_len,
    output logic              o_refuse,

    // the change lies inside the cycle at i_cycle_start and extends the one before
    output logic o_prior_extended
);

  typedef enum logic [2:0] {
    CE_IDLE,
    CE_ADD_LO,
    CE_ADD_HI,
    CE_SUB_LO,
    CE_SUB_HI,
    CE_DECIDE
  } ce_e;

  ce_e                 ce_r;
  ce_e                 ce_nxt;
  logic [INTERVAL_W:0] reach_r;
  logic [    HALF_W:0] add_r;
  logic [    HALF_W:0] sub_r;
  logic [    HALF_W:0] dhi_r;
  logic                in_cycle_r;
  logic                in_reach_r;
  logic                in_ext_r;
  logic                in_next_r;
  logic                at_end_r;
  logic                at_start_r;
  logic                start_hi_lt_r;
  logic                start_hi_eq_r;
  logic                start_lo_lt_r;
  logic                norm_hi_lt_r;
  logic                norm_hi_eq_r;
  logic                norm_lo_lt_r;
  logic                start_early;
  logic                norm_early;
  logic [  TIME_W-1:0] norm_r;
  logic [  TIME_W-1:0] norm_nxt;
  logic [  HALF_W-1:0] delta_r;
  logic [  HALF_W-1:0] delta_nxt;

  // --------------------------------------------------------------------------
  // Free-running arithmetic
  // --------------------------------------------------------------------------
  // Sums are carry selects over blocks, and the high half of the distance to
  // the change is formed one cycle behind its low half, ready for CE_DECIDE.
  always_ff @(posedge i_clk) begin
    add_r <= (HALF_W + 1)'(fast_sum(SUM_W'(i_cycle_start[HALF_W-1:0]), SUM_W'(i_oper_cycle), 1'b0));
    sub_r <= (HALF_W + 1)'(fast_diff(
        SUM_W'(i_change_time[HALF_W-1:0]), SUM_W'(i_cycle_start[HALF_W-1:0])
    ));
    dhi_r <= (HALF_W + 1)'(fast_sum(
        SUM_W'(i_change_time[TIME_W-1:HALF_W]),
        SUM_W'(~{1'b0, i_cycle_start[TIME_W-1:HALF_W]}),
        !sub_r[HALF_W]
    ));
    in_cycle_r <= !fast_less(SUM_W'(i_oper_cycle), SUM_W'(sub_r[HALF_W-1:0]));
    in_reach_r <= fast_less(SUM_W'(sub_r[HALF_W-1:0]), SUM_W'(reach_r));
    in_ext_r <= fast_less(SUM_W'(sub_r[HALF_W-1:0]), SUM_W'(i_oper_ext));
    in_next_r <= fast_less(SUM_W'(sub_r[HALF_W-1:0]), SUM_W'({i_oper_cycle, 1'b0}));
    at_end_r <= (sub_r[HALF_W-1:0] == i_oper_cycle);
    at_start_r <= (sub_r[HALF_W-1:0] == '0);
  end

  // Cycle start and nominal end against the earliest change time, compared in
  // halves and combined in CE_DECIDE
  always_ff @(posedge i_clk) begin
    start_hi_lt_r <= i_cycle_start[TIME_W-1:HALF_W] < i_change_min[TIME_W-1:HALF_W];
    start_hi_eq_r <= i_cycle_start[TIME_W-1:HALF_W] == i_change_min[TIME_W-1:HALF_W];
    start_lo_lt_r <= i_cycle_start[HALF_W-1:0] < i_change_min[HALF_W-1:0];
    norm_hi_lt_r  <= norm_r[TIME_W-1:HALF_W] < i_change_min[TIME_W-1:HALF_W];
    norm_hi_eq_r  <= norm_r[TIME_W-1:HALF_W] == i_change_min[TIME_W-1:HALF_W];
    norm_lo_lt_r  <= norm_r[HALF_W-1:0] < i_change_min[HALF_W-1:0];
  end

  assign start_early = start_hi_lt_r || (start_hi_eq_r && start_lo_lt_r);
  assign norm_early = norm_hi_lt_r || (norm_hi_eq_r && norm_lo_lt_r);

  // Valid three cycles after the cycle start is loaded
  assign o_prior_extended = !dhi_r[HALF_W] && dhi_r[HALF_W-1:0] == '0 && in_cycle_r && in_ext_r
                          && !at_end_r && !at_start_r && !start_early;

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------
  // An event of the list control holds the sequencer for its cycle.
  always_comb begin
    ce_nxt       = ce_r;
    norm_nxt     = norm_r;
    delta_nxt    = delta_r;
    o_load       = 1'b0;
    o_edge       = norm_r;
    o_edge_swap  = 1'b0;
    o_flush      = 1'b0;
    o_extend     = 1'b0;
    o_extend_len = delta_r;
    o_refuse     = 1'b0;

    if (i_start) begin
      ce_nxt = CE_ADD_LO;
    end else if (!i_hold) begin
      case (ce_r)
        CE_ADD_LO: begin
          ce_nxt = CE_ADD_HI;
        end
        CE_ADD_HI: begin
          norm_nxt = {
            add_r[HALF_W] ? i_cycle_start_hi_inc : i_cycle_start[TIME_W-1:HALF_W], add_r[HALF_W-1:0]
          };
          if (i_pending) begin
            ce_nxt = CE_SUB_LO;
          end else begin
            o_load = 1'b1;
            o_edge = norm_nxt;
            ce_nxt = CE_IDLE;
          end
        end
        CE_SUB_LO: begin
          ce_nxt = CE_SUB_HI;
        end
        CE_SUB_HI: begin
          delta_nxt = sub_r[HALF_W-1:0];
          ce_nxt = CE_DECIDE;
        end
        CE_DECIDE: begin
          // The change cuts this cycle short, or extends it when the next
          // cycle would start less than the extension before the change.
          // An extended cycle runs on through the entries past its nominal
          // end, so an entry that reaches that end is set up again against
          // the new length. Only the next cycle start is extended, so with an extension longer
          // than the cycle a change more than a cycle ahead waits for a later
          // start. An extension of a cycle whose nominal end lies before the earliest
          // change time is refused, and so is a change that needed the cycle
          // before this one extended. The cycle then ends as if no change
          // were pending. Its edge is loaded again unchanged, so the compare
          // already in flight is kept, and only a move to the change time
          // flushes it.
          o_load = 1'b1;
          if (!dhi_r[HALF_W] && dhi_r[HALF_W-1:0] == '0
              && ((in_cycle_r && in_ext_r && !at_end_r && !at_start_r && start_early)
                  || (!in_cycle_r && in_reach_r && in_next_r && norm_early))) begin
            o_refuse = 1'b1;
          end else if (dhi_r[HALF_W] || (dhi_r[HALF_W-1:0] == '0
                                          && (in_cycle_r || (in_reach_r && in_next_r)))) begin
            o_edge      = i_change_time;
            o_edge_swap = 1'b1;
            o_flush     = 1'b1;
            o_extend    = !dhi_r[HALF_W] && !in_cycle_r;
          end
          ce_nxt = CE_IDLE;
        end
        default: ;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ce_r    <= CE_IDLE;
      reach_r <= '0;
    end else begin
      reach_r <= (INTERVAL_W + 1)'(fast_sum(SUM_W'(i_oper_cycle), SUM_W'(i_oper_ext), 1'b0));
      if (i_abort) begin
        ce_r <= CE_IDLE;
      end else if (i_place && ce_nxt == CE_IDLE) begin
        ce_r <= CE_SUB_LO;
      end else begin
        ce_r <= ce_nxt;
      end
    end
  end

  // Datapath registers need no reset: every use is qualified by reset state.
  always_ff @(posedge i_clk) begin
    norm_r  <= norm_nxt;
    delta_r <= delta_nxt;
  end

endmodule
