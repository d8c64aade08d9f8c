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
  // Middle sum
  // --------------------------------------------------------------------------
  logic [32:0] mid_r;
  logic [31:0] low_r;
  logic [HIGH_W-1:0] high_r;
  logic        big_r;

  always_ff @(posedge i_clk) begin
    mid_r  <= {1'b0, pp_lh_r} + {1'b0, pp_hl_r};
    low_r  <= pp_ll_r;
    high_r <= pp_hh_r[HIGH_W-1:0];
    big_r  <= |pp_hh_r[31:HIGH_W];
  end

  // --------------------------------------------------------------------------
  // Final sum with carry select
  // --------------------------------------------------------------------------
  logic [32:0] sum_low;
  logic [17:0] sum_high0;
  logic [17:0] sum_high1;
  logic [17:0] sum_high;

  always_comb begin
    sum_low   = {1'b0, low_r} + {1'b0, mid_r[15:0], 16'h0};
    sum_high0 = {1'b0, mid_r[32:16]} + 18'(high_r);
    sum_high1 = {1'b0, mid_r[32:16]} + 18'(high_r) + 18'd1;
    sum_high  = sum_low[32] ? sum_high1 : sum_high0;
  end

  always_ff @(posedge i_clk) begin
    if (big_r || (|sum_high[17:HIGH_W])) begin
      o_product <= '1;
    end else begin
      o_product <= {sum_high[HIGH_W-1:0], sum_low[31:0]};
    end
  end

endmodule
