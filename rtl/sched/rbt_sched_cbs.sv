// ============================================================================
// rbt_sched_cbs.sv : credit-based shaper for one class
// ============================================================================
module rbt_sched_cbs
  import rbt_pkg::*;
  import rbt_gcl_pkg::*;
#(
    parameter int unsigned OCC_W = 24
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_enable,
    input  logic [     31:0] i_idle_slope,
    input  logic [     31:0] i_send_slope,
    input  logic [     31:0] i_hi_credit,
    input  logic [     31:0] i_lo_credit,
    input  logic             i_gate_open,
    input  logic             i_waiting,
    input  logic             i_deq,
    input  logic [OCC_W-1:0] i_deq_wait,
    input  logic [OCC_W-1:0] i_deq_units,
    output logic             o_credit_ok,

    // channel of the class: any dequeue, cut-through head, true wire time
    input logic             i_chan_deq,
    input logic             i_deq_cut,
    input logic             i_true_valid,
    input logic [OCC_W-1:0] i_true_units
);

  localparam int unsigned CREDIT_W = 34;
  localparam logic [OCC_W-1:0] CYCLE_UNITS = OCC_W'(125);

  logic signed [CREDIT_W-1:0] credit_r;
  logic signed [CREDIT_W-1:0] credit_nxt;
  logic        [        31:0] idle_in_r;
  logic        [        31:0] send_in_r;
  logic        [        31:0] hi_in_r;
  logic        [        31:0] lo_in_r;
  logic signed [CREDIT_W-1:0] idle_r;
  logic signed [CREDIT_W-1:0] send_slope_r;
  logic signed [CREDIT_W-1:0] hi_r;
  logic signed [CREDIT_W-1:0] lo_r;
  logic signed [CREDIT_W-1:0] up_limit_r;
  logic signed [CREDIT_W-1:0] down_limit_r;
  logic signed [CREDIT_W-1:0] zero_limit_r;
  logic signed [CREDIT_W-1:0] up;
  logic signed [CREDIT_W-1:0] down;
  logic                       above_up;
  logic                       below_down;
  logic                       above_zero;
  logic        [   OCC_W-1:0] send_r;
  logic        [   OCC_W-1:0] send_nxt;
  logic        [   OCC_W-1:0] wait_r;
  logic        [   OCC_W-1:0] wait_nxt;
  logic                       sending_r;
  logic                       waiting_r;
  logic                       wait_done_nxt;
  logic        [   OCC_W-1:0] wait_less;
  logic        [   OCC_W-1:0] send_less;
  logic        [   OCC_W-1:0] send_fix;
  logic        [   OCC_W-1:0] send_fix_step;
  logic                       over_fix;
  logic                       over_fix_step;
  logic                       send_left_nxt;
  logic                       cut_open_r;
  logic        [   OCC_W-1:0] charge_r;
  logic        [   OCC_W-1:0] charge_step_r;
  logic                       fix_r;
  logic        [   OCC_W-1:0] fix_units_r;
  logic        [   OCC_W-1:0] fix_step_r;

  // --------------------------------------------------------------------------
  // Slopes and clamp limits
  // --------------------------------------------------------------------------
  // The settings are registered once and then again with the limits that the
  // clamps compare the credit against, so each clamp decides beside its sum
  // rather than after it, and slopes and limits change in the same cycle. A
  // setting takes effect two cycles after it is written.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_in_r    <= '0;
      send_in_r    <= '0;
      hi_in_r      <= '0;
      lo_in_r      <= '0;
      idle_r       <= '0;
      send_slope_r <= '0;
      hi_r         <= '0;
      lo_r         <= '0;
      up_limit_r   <= '0;
      down_limit_r <= '0;
      zero_limit_r <= '0;
    end else begin
      idle_in_r    <= i_idle_slope;
      send_in_r    <= i_send_slope;
      hi_in_r      <= i_hi_credit;
      lo_in_r      <= i_lo_credit;
      idle_r       <= CREDIT_W'(idle_in_r);
      send_slope_r <= CREDIT_W'(send_in_r);
      hi_r         <= CREDIT_W'(signed'(hi_in_r));
      lo_r         <= CREDIT_W'(signed'(lo_in_r));
      up_limit_r   <= CREDIT_W'(fast_diff(SUM_W'(signed'(hi_in_r)), SUM_W'(idle_in_r)));
      down_limit_r <= CREDIT_W'(fast_sum(SUM_W'(signed'(lo_in_r)), SUM_W'(send_in_r), 1'b0));
      zero_limit_r <= CREDIT_W'(fast_diff('0, SUM_W'(idle_in_r)));
    end
  end

  // --------------------------------------------------------------------------
  // Cut-through correction
  // --------------------------------------------------------------------------
  // A cut-through frame is charged at its class limit. Once its true wire
  // time is known, the difference comes off the send time that is left, with
  // one cycle more when the class is already sending. A correction that comes
  // after the true end has passed ends the send time at once and leaves the
  // credit lower than the frame warranted, which errs toward holding the class
  // back. Any later dequeue on the channel owns the next true wire time.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_open_r    <= 1'b0;
      charge_r      <= '0;
      charge_step_r <= '0;
      fix_r         <= 1'b0;
      fix_units_r   <= '0;
      fix_step_r    <= '0;
    end else begin
      fix_r <= 1'b0;
      if (i_chan_deq) begin
        cut_open_r    <= i_deq && i_deq_cut;
        charge_r      <= i_deq_units;
        charge_step_r <= i_deq_units + CYCLE_UNITS;
      end else if (i_true_valid) begin
        cut_open_r  <= 1'b0;
        fix_r       <= cut_open_r && (i_true_units < charge_r);
        fix_units_r <= charge_r - i_true_units;
        fix_step_r  <= charge_step_r - i_true_units;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Credit
  // --------------------------------------------------------------------------
  // A dequeued frame waits for the wire that the frames before it hold, then
  // counts as transmitting for its own wire time. The class takes no further
  // frame until then, so the credit sees one frame at a time.
  // Signed compares are made unsigned by flipping the sign bits.
  localparam logic [CREDIT_W-1:0] SIGN = {1'b1, {(CREDIT_W - 1) {1'b0}}};

  function automatic logic credit_less(input logic [CREDIT_W-1:0] a, input logic [CREDIT_W-1:0] b);
    return fast_less(SUM_W'(a ^ SIGN), SUM_W'(b ^ SIGN));
  endfunction

  assign up            = CREDIT_W'(fast_sum(SUM_W'(credit_r), SUM_W'(idle_r), 1'b0));
  assign down          = CREDIT_W'(fast_diff(SUM_W'(credit_r), SUM_W'(send_slope_r)));
  assign above_up      = credit_less(up_limit_r, credit_r);
  assign below_down    = credit_less(credit_r, down_limit_r);
  assign above_zero    = credit_less(zero_limit_r, credit_r);

  // send time and wait left after one cycle, a correction or both
  assign wait_less     = OCC_W'(fast_diff(SUM_W'(wait_r), SUM_W'(CYCLE_UNITS)));
  assign send_less     = OCC_W'(fast_diff(SUM_W'(send_r), SUM_W'(CYCLE_UNITS)));
  assign send_fix      = OCC_W'(fast_diff(SUM_W'(send_r), SUM_W'(fix_units_r)));
  assign send_fix_step = OCC_W'(fast_diff(SUM_W'(send_r), SUM_W'(fix_step_r)));
  assign over_fix      = fast_less(SUM_W'(fix_units_r), SUM_W'(send_r));
  assign over_fix_step = fast_less(SUM_W'(fix_step_r), SUM_W'(send_r));

  always_comb begin
    send_nxt = send_r;
    wait_nxt = wait_r;
    if (i_deq) begin
      wait_nxt = i_deq_wait;
      send_nxt = i_deq_units;
    end else if (wait_r != '0) begin
      wait_nxt = (wait_r > CYCLE_UNITS) ? wait_less : '0;
      if (fix_r) begin
        send_nxt = over_fix ? send_fix : '0;
      end
    end else if (fix_r) begin
      send_nxt = over_fix_step ? send_fix_step : '0;
    end else if (send_r > CYCLE_UNITS) begin
      send_nxt = send_less;
    end else begin
      send_nxt = '0;
    end

    // phase flags of the next cycle, from compares beside the subtractions
    if (i_deq) begin
      wait_done_nxt = (i_deq_wait == '0);
      send_left_nxt = (i_deq_units != '0);
    end else if (wait_r != '0) begin
      wait_done_nxt = (wait_r <= CYCLE_UNITS);
      send_left_nxt = fix_r ? over_fix : (send_r != '0);
    end else begin
      wait_done_nxt = 1'b1;
      send_left_nxt = fix_r ? over_fix_step : (send_r > CYCLE_UNITS);
    end

    credit_nxt = credit_r;
    if (!i_enable) begin
      credit_nxt = '0;
    end else if (!i_gate_open) begin
      credit_nxt = credit_r;
    end else if (sending_r) begin
      credit_nxt = below_down ? lo_r : down;
    end else if (i_waiting || waiting_r) begin
      credit_nxt = above_up ? hi_r : up;
    end else if (credit_r > 0) begin
      credit_nxt = '0;
    end else if (credit_r < 0) begin
      credit_nxt = above_zero ? '0 : up;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r  <= '0;
      send_r    <= '0;
      wait_r    <= '0;
      sending_r <= 1'b0;
      waiting_r <= 1'b0;
    end else begin
      credit_r  <= credit_nxt;
      send_r    <= send_nxt;
      wait_r    <= wait_nxt;
      sending_r <= wait_done_nxt && send_left_nxt;
      waiting_r <= !wait_done_nxt;
    end
  end

  assign o_credit_ok = !i_enable || (credit_r >= 0 && send_r == '0 && !i_deq);

`ifndef SYNTHESIS
  a_phase_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sending_r == ((wait_r == '0) && (send_r != '0)) && waiting_r == (wait_r != '0));
  a_clamps_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      above_up == (up > hi_r) && below_down == (down < lo_r) && above_zero == (up > 0));
  a_one_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enable && i_deq |-> send_r == '0);
  a_own_deq_on_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_deq |-> i_chan_deq);
  a_fix_after_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fix_r |-> !cut_open_r && $past(
      cut_open_r
  ));
`endif

endmodule
