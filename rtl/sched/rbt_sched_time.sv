// ============================================================================
// rbt_sched_time.sv : sampled time and step detection
// ============================================================================
module rbt_sched_time
  import rbt_pkg::*;
  import rbt_gcl_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic [TIME_W-1:0] i_time_ns,
    input  logic [      31:0] i_step_thresh,
    output logic [TIME_W-1:0] o_time_ns,
    output logic              o_time_step,
    output logic [      31:0] o_step_count
);

  logic [TIME_W-1:0] time_r;
  logic [TIME_W-1:0] thresh_ext;
  logic [TIME_W-1:0] far_sum;
  logic [  TIME_W:0] far_carry;
  logic              back_hi_lt_r;
  logic              back_hi_eq_r;
  logic              back_lo_lt_r;
  logic              far_top_r;
  logic              far_lo_carry_r;
  logic              far_hi_carry0_r;
  logic              far_hi_carry1_r;
  logic [       1:0] warm_r;
  logic              step;
  logic [      31:0] count_r;

  // --------------------------------------------------------------------------
  // Forward step test
  // --------------------------------------------------------------------------
  // The new sample x is too far ahead when x - t - h - 1 >= 0, with t the
  // previous sample and h the threshold, that is when x + ~t + ~h + 1 reaches
  // 2^65. One carry-save row reduces the three terms to a sum and a carry
  // vector, whose top bit and the carry out of their 64-bit sum must both be
  // set. The carry out of the low half selects between the two high-half
  // carries in the next cycle.
  assign thresh_ext = {{HALF_W{1'b0}}, i_step_thresh};

  always_comb begin
    far_carry[0] = 1'b1;
    for (int i = 0; i < TIME_W; i++) begin
      far_sum[i] = i_time_ns[i] ^ ~time_r[i] ^ ~thresh_ext[i];
      far_carry[i+1] = (i_time_ns[i] & ~time_r[i]) | (i_time_ns[i] & ~thresh_ext[i])
                     | (~time_r[i] & ~thresh_ext[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    time_r          <= i_time_ns;
    far_top_r       <= far_carry[TIME_W];
    far_lo_carry_r  <= carry_out(far_sum[HALF_W-1:0], far_carry[HALF_W-1:0], 1'b0);
    far_hi_carry0_r <= carry_out(far_sum[TIME_W-1:HALF_W], far_carry[TIME_W-1:HALF_W], 1'b0);
    far_hi_carry1_r <= carry_out(far_sum[TIME_W-1:HALF_W], far_carry[TIME_W-1:HALF_W], 1'b1);
  end

  // --------------------------------------------------------------------------
  // Backward step test
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    back_hi_lt_r <= i_time_ns[TIME_W-1:HALF_W] < time_r[TIME_W-1:HALF_W];
    back_hi_eq_r <= i_time_ns[TIME_W-1:HALF_W] == time_r[TIME_W-1:HALF_W];
    back_lo_lt_r <= i_time_ns[HALF_W-1:0] < time_r[HALF_W-1:0];
  end

  // --------------------------------------------------------------------------
  // Step decision
  // --------------------------------------------------------------------------
  // The step is combined from registers in the cycle that holds the new
  // sample in o_time_ns, which is also the cycle in which the list engines
  // act on their own compare of that sample. The first compares after reset
  // meet stale registers and are ignored.
  assign step = (warm_r == 2'd3)
              && (back_hi_lt_r || (back_hi_eq_r && back_lo_lt_r)
                  || (far_top_r && (far_lo_carry_r ? far_hi_carry1_r : far_hi_carry0_r)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      warm_r  <= '0;
      count_r <= '0;
    end else begin
      if (warm_r != 2'd3) begin
        warm_r <= warm_r + 1'b1;
      end
      if (step) begin
        count_r <= count_r + 1'b1;
      end
    end
  end

  assign o_time_ns    = time_r;
  assign o_time_step  = step;
  assign o_step_count = count_r;

`ifndef SYNTHESIS
  a_step_warm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step |-> warm_r == 2'd3);
`endif

endmodule
