// ============================================================================
// rbt_sched_time.sv : sampled time and step detection
// ============================================================================
module rbt_sched_time
  import rbt_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic [TIME_W-1:0] i_time_ns,
    input  logic [      31:0] i_step_thresh,
    output logic [TIME_W-1:0] o_time_ns,
    output logic              o_time_step,
    output logic [      31:0] o_step_count
);

  localparam int unsigned HALF_W = TIME_W / 2;

  logic [TIME_W-1:0] time_r;
  logic [TIME_W-1:0] prev_r;
  logic [  HALF_W:0] diff_lo_r;
  logic [HALF_W-1:0] cur_hi_r;
  logic [HALF_W-1:0] prev_hi_r;
  logic [  HALF_W:0] diff_hi;
  logic              back_r;
  logic              far_r;
  logic [HALF_W-1:0] diff_lo_d_r;
  logic [       2:0] warm_r;
  logic              step_r;
  logic              step_nxt;
  logic [      31:0] count_r;

  // --------------------------------------------------------------------------
  // Sample and difference, split over two stages
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    time_r      <= i_time_ns;
    prev_r      <= time_r;
    diff_lo_r   <= {1'b0, time_r[HALF_W-1:0]} - {1'b0, prev_r[HALF_W-1:0]};
    cur_hi_r    <= time_r[TIME_W-1:HALF_W];
    prev_hi_r   <= prev_r[TIME_W-1:HALF_W];
    back_r      <= diff_hi[HALF_W];
    far_r       <= diff_hi[HALF_W-1:0] != '0;
    diff_lo_d_r <= diff_lo_r[HALF_W-1:0];
  end

  assign diff_hi  = {1'b0, cur_hi_r} - {1'b0, prev_hi_r} - (HALF_W + 1)'(diff_lo_r[HALF_W]);

  // --------------------------------------------------------------------------
  // Step decision
  // --------------------------------------------------------------------------
  // The first samples after reset compare against stale registers, so the
  // decision waits until the pipeline holds real samples.
  assign step_nxt = (warm_r == 3'd7) && (back_r || far_r || diff_lo_d_r > i_step_thresh);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      warm_r  <= '0;
      step_r  <= 1'b0;
      count_r <= '0;
    end else begin
      if (warm_r != 3'd7) begin
        warm_r <= warm_r + 1'b1;
      end
      step_r <= step_nxt;
      if (step_nxt) begin
        count_r <= count_r + 1'b1;
      end
    end
  end

  assign o_time_ns    = time_r;
  assign o_time_step  = step_r;
  assign o_step_count = count_r;

`ifndef SYNTHESIS
  a_step_warm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r |-> warm_r == 3'd7);
`endif

endmodule
