// ============================================================================
// rbt_gcl_edges.sv : gate list edge compare against the time
// ============================================================================
module rbt_gcl_edges
  import rbt_pkg::*;
  import rbt_gcl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // time compared with the edges, and the raw time sampled at this edge
    input logic [TIME_W-1:0] i_time_ns,
    input logic [TIME_W-1:0] i_time_raw,

    // entry end
    input  logic              i_entry_valid,
    input  logic              i_entry_keep,
    input  logic [TIME_W-1:0] i_entry_edge,
    output logic              o_entry_hit,
    output logic              o_entry_compared,

    // cycle end or change
    input  logic              i_cycle_valid,
    input  logic              i_cycle_keep,
    input  logic [TIME_W-1:0] i_cycle_edge,
    output logic              o_cycle_hit,
    output logic              o_cycle_compared,

    // pending change
    input  logic              i_change_valid,
    input  logic              i_change_keep,
    input  logic [TIME_W-1:0] i_change,
    output logic              o_change_hit,
    output logic              o_change_raw_hit,

    // end of a restart
    input  logic              i_aim_valid,
    input  logic              i_aim_keep,
    input  logic [TIME_W-1:0] i_aim,
    output logic              o_aim_hit
);

  logic entry_compared_r;
  logic entry_hi_gt_r;
  logic entry_hi_eq_r;
  logic entry_lo_ge_r;
  logic cycle_compared_r;
  logic cycle_hi_gt_r;
  logic cycle_hi_eq_r;
  logic cycle_lo_ge_r;
  logic change_compared_r;
  logic change_hi_gt_r;
  logic change_hi_eq_r;
  logic change_lo_ge_r;
  logic raw_hi_gt_r;
  logic raw_hi_eq_r;
  logic raw_lo_ge_r;
  logic aim_compared_r;
  logic aim_hi_gt_r;
  logic aim_hi_eq_r;
  logic aim_lo_ge_r;

  // --------------------------------------------------------------------------
  // Stage one, halves against the raw time
  // --------------------------------------------------------------------------
  // A compare is kept only while its edge stays valid and unchanged into the
  // next cycle, because an event retires the edge it was made against.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_compared_r  <= 1'b0;
      cycle_compared_r  <= 1'b0;
      entry_hi_gt_r     <= 1'b0;
      entry_hi_eq_r     <= 1'b0;
      entry_lo_ge_r     <= 1'b0;
      cycle_hi_gt_r     <= 1'b0;
      cycle_hi_eq_r     <= 1'b0;
      cycle_lo_ge_r     <= 1'b0;
      change_compared_r <= 1'b0;
      change_hi_gt_r    <= 1'b0;
      change_hi_eq_r    <= 1'b0;
      change_lo_ge_r    <= 1'b0;
      raw_hi_gt_r       <= 1'b0;
      raw_hi_eq_r       <= 1'b0;
      raw_lo_ge_r       <= 1'b0;
      aim_compared_r    <= 1'b0;
      aim_hi_gt_r       <= 1'b0;
      aim_hi_eq_r       <= 1'b0;
      aim_lo_ge_r       <= 1'b0;
    end else begin
      entry_compared_r  <= i_entry_valid && i_entry_keep;
      cycle_compared_r  <= i_cycle_valid && i_cycle_keep;
      entry_hi_gt_r     <= i_time_ns[TIME_W-1:HALF_W] > i_entry_edge[TIME_W-1:HALF_W];
      entry_hi_eq_r     <= i_time_ns[TIME_W-1:HALF_W] == i_entry_edge[TIME_W-1:HALF_W];
      entry_lo_ge_r     <= i_time_ns[HALF_W-1:0] >= i_entry_edge[HALF_W-1:0];
      cycle_hi_gt_r     <= i_time_ns[TIME_W-1:HALF_W] > i_cycle_edge[TIME_W-1:HALF_W];
      cycle_hi_eq_r     <= i_time_ns[TIME_W-1:HALF_W] == i_cycle_edge[TIME_W-1:HALF_W];
      cycle_lo_ge_r     <= i_time_ns[HALF_W-1:0] >= i_cycle_edge[HALF_W-1:0];
      change_compared_r <= i_change_valid && i_change_keep;
      change_hi_gt_r    <= i_time_ns[TIME_W-1:HALF_W] > i_change[TIME_W-1:HALF_W];
      change_hi_eq_r    <= i_time_ns[TIME_W-1:HALF_W] == i_change[TIME_W-1:HALF_W];
      change_lo_ge_r    <= i_time_ns[HALF_W-1:0] >= i_change[HALF_W-1:0];
      raw_hi_gt_r       <= i_time_raw[TIME_W-1:HALF_W] > i_change[TIME_W-1:HALF_W];
      raw_hi_eq_r       <= i_time_raw[TIME_W-1:HALF_W] == i_change[TIME_W-1:HALF_W];
      raw_lo_ge_r       <= i_time_raw[HALF_W-1:0] >= i_change[HALF_W-1:0];
      aim_compared_r    <= i_aim_valid && i_aim_keep;
      aim_hi_gt_r       <= i_time_ns[TIME_W-1:HALF_W] > i_aim[TIME_W-1:HALF_W];
      aim_hi_eq_r       <= i_time_ns[TIME_W-1:HALF_W] == i_aim[TIME_W-1:HALF_W];
      aim_lo_ge_r       <= i_time_ns[HALF_W-1:0] >= i_aim[HALF_W-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Stage two, halves combined
  // --------------------------------------------------------------------------
  assign o_entry_hit = entry_compared_r && i_entry_valid
                     && (entry_hi_gt_r || (entry_hi_eq_r && entry_lo_ge_r));
  assign o_entry_compared = entry_compared_r && i_entry_valid;
  assign o_cycle_hit = cycle_compared_r && i_cycle_valid
                     && (cycle_hi_gt_r || (cycle_hi_eq_r && cycle_lo_ge_r));
  assign o_cycle_compared = cycle_compared_r && i_cycle_valid;
  assign o_change_hit = change_compared_r && i_change_valid
                      && (change_hi_gt_r || (change_hi_eq_r && change_lo_ge_r));
  assign o_change_raw_hit = change_compared_r && i_change_valid
                          && (raw_hi_gt_r || (raw_hi_eq_r && raw_lo_ge_r));
  assign o_aim_hit = aim_compared_r && i_aim_valid && (aim_hi_gt_r || (aim_hi_eq_r && aim_lo_ge_r));

endmodule
