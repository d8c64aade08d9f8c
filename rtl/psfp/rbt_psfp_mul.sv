// ============================================================================
// rbt_psfp_mul.sv : pipelined saturating refill multiplier
// ============================================================================
module rbt_psfp_mul
  import rbt_psfp_pkg::*;
(
    input  logic                 i_clk,
    input  logic [ELAPSED_W-1:0] i_elapsed,
    input  logic [   RATE_W-1:0] i_rate,
    output logic [ REFILL_W-1:0] o_product
);

  localparam int unsigned HALF_W = 16;
  localparam int unsigned HIGH_W = REFILL_W - 32;  // product bits above 31
  localparam int unsigned SUM_W = REFILL_W + 5;

  // --------------------------------------------------------------------------
  // Partial products
  // --------------------------------------------------------------------------
  logic [31:0] pp_ll_r;
  logic [31:0] pp_lh_r;
  logic [31:0] pp_hl_r;
  logic [31:0] pp_hh_r;

  always_ff @(posedge i_clk) begin
    pp_ll_r <= i_elapsed[HALF_W-1:0] * i_rate[HALF_W-1:0];
    pp_lh_r <= i_elapsed[HALF_W-1:0] * i_rate[31:HALF_W];
    pp_hl_r <= i_elapsed[31:HALF_W] * i_rate[HALF_W-1:0];
    pp_hh_r <= i_elapsed[31:HALF_W] * i_rate[31:HALF_W];
  end

  // --------------------------------------------------------------------------
  // One carry-save sum of the four partial products
  // --------------------------------------------------------------------------
  logic [SUM_W-1:0] sum;
  logic             big;

  always_comb begin
    sum = SUM_W'(pp_ll_r) + (SUM_W'(pp_lh_r) << HALF_W) + (SUM_W'(pp_hl_r) << HALF_W)
        + (SUM_W'(pp_hh_r[HIGH_W-1:0]) << 32);
    big = |pp_hh_r[31:HIGH_W];
  end

  always_ff @(posedge i_clk) begin
    if (big || (|sum[SUM_W-1:REFILL_W])) begin
      o_product <= '1;
    end else begin
      o_product <= sum[REFILL_W-1:0];
    end
  end

endmodule
