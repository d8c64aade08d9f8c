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
  logic [  HALF_W:0] limit_lo_r;
  logic [HALF_W-1:0] hi_inc_r;
  logic [HALF_W-1:0] limit_hi;
  logic              back_hi_lt_r;
  logic              back_hi_eq_r;
  logic              back_lo_lt_r;
  logic              far_hi_gt_r;
  logic              far_hi_eq_r;
  logic              far_lo_gt_r;
  logic [       1:0] warm_r;
  logic              step;
  logic [      31:0] count_r;

  // --------------------------------------------------------------------------
  // Limit of the next sample
  // --------------------------------------------------------------------------
  // The limit is the previous sample plus the threshold, prepared one cycle
  // ahead so that the new sample only meets compares.
  always_ff @(posedge i_clk) begin
    time_r     <= i_time_ns;
    limit_lo_r <= add_late(i_time_ns[HALF_W-1:0], i_step_thresh);
    hi_inc_r   <= increment(i_time_ns[TIME_W-1:HALF_W]);
  end

  assign limit_hi = limit_lo_r[HALF_W] ? hi_inc_r : time_r[TIME_W-1:HALF_W];

  // --------------------------------------------------------------------------
  // Compare halves
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    back_hi_lt_r <= i_time_ns[TIME_W-1:HALF_W] < time_r[TIME_W-1:HALF_W];
    back_hi_eq_r <= i_time_ns[TIME_W-1:HALF_W] == time_r[TIME_W-1:HALF_W];
    back_lo_lt_r <= i_time_ns[HALF_W-1:0] < time_r[HALF_W-1:0];
    far_hi_gt_r  <= i_time_ns[TIME_W-1:HALF_W] > limit_hi;
    far_hi_eq_r  <= i_time_ns[TIME_W-1:HALF_W] == limit_hi;
    far_lo_gt_r  <= i_time_ns[HALF_W-1:0] > limit_lo_r[HALF_W-1:0];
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
                  || far_hi_gt_r || (far_hi_eq_r && far_lo_gt_r));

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
