// ============================================================================
// rbt_sched_cbs.sv : credit-based shaper for one class
// ============================================================================
module rbt_sched_cbs
  import rbt_pkg::*;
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
    output logic             o_credit_ok
);

  localparam int unsigned CREDIT_W = 34;
  localparam logic [OCC_W-1:0] CYCLE_UNITS = OCC_W'(125);

  logic signed [CREDIT_W-1:0] credit_r;
  logic signed [CREDIT_W-1:0] credit_nxt;
  logic signed [CREDIT_W-1:0] hi;
  logic signed [CREDIT_W-1:0] lo;
  logic signed [CREDIT_W-1:0] up;
  logic signed [CREDIT_W-1:0] down;
  logic        [   OCC_W-1:0] send_r;
  logic        [   OCC_W-1:0] send_nxt;
  logic        [   OCC_W-1:0] wait_r;
  logic        [   OCC_W-1:0] wait_nxt;
  logic                       sending;

  // --------------------------------------------------------------------------
  // Credit
  // --------------------------------------------------------------------------
  // A dequeued frame waits for the wire that the frames before it hold, then
  // counts as transmitting for its own wire time. The class takes no further
  // frame until then, so the credit sees one frame at a time.
  always_comb begin
    hi = CREDIT_W'(signed'(i_hi_credit));
    lo = CREDIT_W'(signed'(i_lo_credit));
    up = credit_r + CREDIT_W'(i_idle_slope);
    down = credit_r - CREDIT_W'(i_send_slope);

    sending = (wait_r == '0) && (send_r != '0);
    send_nxt = send_r;
    wait_nxt = wait_r;
    if (i_deq) begin
      wait_nxt = i_deq_wait;
      send_nxt = i_deq_units;
    end else if (wait_r > CYCLE_UNITS) begin
      wait_nxt = wait_r - CYCLE_UNITS;
    end else if (wait_r != '0) begin
      wait_nxt = '0;
    end else if (send_r > CYCLE_UNITS) begin
      send_nxt = send_r - CYCLE_UNITS;
    end else begin
      send_nxt = '0;
    end

    credit_nxt = credit_r;
    if (!i_enable) begin
      credit_nxt = '0;
    end else if (!i_gate_open) begin
      credit_nxt = credit_r;
    end else if (sending) begin
      credit_nxt = (down < lo) ? lo : down;
    end else if (i_waiting || wait_r != '0) begin
      credit_nxt = (up > hi) ? hi : up;
    end else if (credit_r > 0) begin
      credit_nxt = '0;
    end else if (credit_r < 0) begin
      credit_nxt = (up > 0) ? '0 : up;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
      send_r   <= '0;
      wait_r   <= '0;
    end else begin
      credit_r <= credit_nxt;
      send_r   <= send_nxt;
      wait_r   <= wait_nxt;
    end
  end

  assign o_credit_ok = !i_enable || (credit_r >= 0 && send_r == '0 && !i_deq);

`ifndef SYNTHESIS
  a_one_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enable && i_deq |-> send_r == '0);
`endif

endmodule
