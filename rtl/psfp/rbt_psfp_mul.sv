// ============================================================================
// rbt_psfp_mul.sv : pipelined saturating refill multiplier
// ============================================================================
module rbt_psfp_mul
  import rbt_psfp_pkg::*;
(
    input  logic                 i_clk,
    // elapsed cycles one cycle ahead of the rate
    input  logic [ELAPSED_W-1:0] i_elapsed,
    input  logic [   RATE_W-1:0] i_rate,
    output logic [ REFILL_W-1:0] o_product
);

  localparam int unsigned DIGIT_W = 8;
  localparam int unsigned NUM_DIGITS = ELAPSED_W / DIGIT_W;
  localparam int unsigned HALF_W = RATE_W / 2;
  localparam int unsigned PART_W = DIGIT_W + HALF_W;
  localparam int unsigned FULL_W = ELAPSED_W + RATE_W;
  localparam int unsigned SUM_W = REFILL_W + 5;

  // --------------------------------------------------------------------------
  // Partial products
  // --------------------------------------------------------------------------
  // Bytes of the elapsed time times halves of the rate keep this stage well
  // inside the clock, and the sum below takes their eight rows at once.
  // The elapsed count is registered once for each half of the rate, so that
  // no register bit drives more than one row of partial product gates.
  (* keep *) logic [1:0][ELAPSED_W-1:0] elapsed_r;
  logic [NUM_DIGITS-1:0][1:0][PART_W-1:0] part_r;

  always_ff @(posedge i_clk) begin
    elapsed_r <= {2{i_elapsed}};
    for (int d = 0; d < NUM_DIGITS; d++) begin
      for (int h = 0; h < 2; h++) begin
        part_r[d][h] <= elapsed_r[h][d*DIGIT_W+:DIGIT_W] * i_rate[h*HALF_W+:HALF_W];
      end
    end
  end

  // --------------------------------------------------------------------------
  // One carry-save sum of the partial products
  // --------------------------------------------------------------------------
  // Bits from REFILL_W up only saturate, so each row adds its lower bits and
  // flags its upper ones.
  logic [SUM_W-1:0] sum;
  logic             big;

  always_comb begin
    sum = '0;
    big = 1'b0;
    for (int d = 0; d < NUM_DIGITS; d++) begin
      for (int h = 0; h < 2; h++) begin
        logic [FULL_W-1:0] row;
        row = FULL_W'(part_r[d][h]) << (d * DIGIT_W + h * HALF_W);
        sum = sum + SUM_W'(row[REFILL_W-1:0]);
        big = big || (|row[FULL_W-1:REFILL_W]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (big || (|sum[SUM_W-1:REFILL_W])) begin
      o_product <= '1;
    end else begin
      o_product <= sum[REFILL_W-1:0];
    end
  end

endmodule
