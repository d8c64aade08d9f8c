// ============================================================================
// rbt_divider.sv : sequential restoring divider, one bit per cycle
// ============================================================================
module rbt_divider #(
    parameter int unsigned DIVIDEND_W = 64,
    parameter int unsigned DIVISOR_W  = 32,
    parameter int unsigned COUNT_W    = $clog2(DIVIDEND_W + 1)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_start,
    input  logic [DIVIDEND_W-1:0] i_dividend,
    input  logic [ DIVISOR_W-1:0] i_divisor,
    output logic                  o_busy,
    output logic                  o_done,
    output logic [DIVIDEND_W-1:0] o_quotient,
    output logic [ DIVISOR_W-1:0] o_remainder
);

  localparam int unsigned LOW_W = DIVISOR_W / 2;
  localparam int unsigned HIGH_W = DIVISOR_W + 1 - LOW_W;

  logic                  busy_r;
  logic                  busy_nxt;
  logic                  done_r;
  logic                  done_nxt;
  logic [   COUNT_W-1:0] count_r;
  logic [   COUNT_W-1:0] count_nxt;
  logic [DIVIDEND_W-1:0] quot_r;
  logic [DIVIDEND_W-1:0] quot_nxt;
  logic [ DIVISOR_W-1:0] rem_r;
  logic [ DIVISOR_W-1:0] rem_nxt;
  logic [ DIVISOR_W-1:0] divisor_r;
  logic [ DIVISOR_W-1:0] divisor_nxt;
  logic [   DIVISOR_W:0] shifted;
  logic [   DIVISOR_W:0] trial;
  logic [       LOW_W:0] trial_lo;
  logic [    HIGH_W-1:0] trial_hi_borrow;
  logic [    HIGH_W-1:0] trial_hi_clear;

  // --------------------------------------------------------------------------
  // One quotient bit per cycle
  // --------------------------------------------------------------------------
  // A start while busy abandons the division under way. The quotient
  // register shifts the dividend out at the top while quotient bits enter at
  // the bottom, so one register holds both.
  //
  // The trial difference is a carry select over two halves, so the loop
  // through the remainder holds half a subtraction and a choice. Synthesis
  // had built the whole subtraction as one ripple chain.
  always_comb begin
    shifted         = {rem_r, quot_r[DIVIDEND_W-1]};
    trial_lo        = {1'b0, shifted[LOW_W-1:0]} - {1'b0, divisor_r[LOW_W-1:0]};
    trial_hi_clear  = shifted[DIVISOR_W:LOW_W] - HIGH_W'(divisor_r[DIVISOR_W-1:LOW_W]);
    trial_hi_borrow = shifted[DIVISOR_W:LOW_W] - HIGH_W'(divisor_r[DIVISOR_W-1:LOW_W]) - 1'b1;
    trial           = {trial_lo[LOW_W] ? trial_hi_borrow : trial_hi_clear, trial_lo[LOW_W-1:0]};
    busy_nxt        = busy_r;
    done_nxt        = 1'b0;
    count_nxt       = count_r;
    quot_nxt        = quot_r;
    rem_nxt         = rem_r;
    divisor_nxt     = divisor_r;

    if (i_start) begin
      busy_nxt    = 1'b1;
      count_nxt   = COUNT_W'(DIVIDEND_W);
      quot_nxt    = i_dividend;
      rem_nxt     = '0;
      divisor_nxt = i_divisor;
    end else if (busy_r) begin
      if (trial[DIVISOR_W]) begin
        rem_nxt  = shifted[DIVISOR_W-1:0];
        quot_nxt = {quot_r[DIVIDEND_W-2:0], 1'b0};
      end else begin
        rem_nxt  = trial[DIVISOR_W-1:0];
        quot_nxt = {quot_r[DIVIDEND_W-2:0], 1'b1};
      end
      count_nxt = count_r - 1'b1;
      if (count_r == COUNT_W'(1)) begin
        busy_nxt = 1'b0;
        done_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      done_r  <= 1'b0;
      count_r <= '0;
    end else begin
      busy_r  <= busy_nxt;
      done_r  <= done_nxt;
      count_r <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    quot_r    <= quot_nxt;
    rem_r     <= rem_nxt;
    divisor_r <= divisor_nxt;
  end

  assign o_busy      = busy_r;
  assign o_done      = done_r;
  assign o_quotient  = quot_r;
  assign o_remainder = rem_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_busy_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(busy_r && done_r));
  a_rem_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                  done_r && divisor_r != '0 |-> rem_r < divisor_r);
`endif

endmodule
