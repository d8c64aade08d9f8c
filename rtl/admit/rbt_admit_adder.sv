// ============================================================================
// rbt_admit_adder.sv : wide adder split over two register stages
// ============================================================================
module rbt_admit_adder #(
    parameter int unsigned WIDTH = 40,
    parameter int unsigned LOW_W = WIDTH / 2
) (
    input  logic             i_clk,
    input  logic [WIDTH-1:0] i_a,
    input  logic [WIDTH-1:0] i_b,
    input  logic             i_carry,
    output logic [WIDTH-1:0] o_sum
);

  localparam int unsigned HIGH_W = WIDTH - LOW_W;

  logic [LOW_W:0] low_r;
  logic [HIGH_W-1:0] a_high_r;
  logic [HIGH_W-1:0] b_high_r;
  logic [WIDTH-1:0] sum_r;

  // low half and its carry
  always_ff @(posedge i_clk) begin
    low_r    <= {1'b0, i_a[LOW_W-1:0]} + {1'b0, i_b[LOW_W-1:0]} + (LOW_W + 1)'(i_carry);
    a_high_r <= i_a[WIDTH-1:LOW_W];
    b_high_r <= i_b[WIDTH-1:LOW_W];
  end

  // high half
  always_ff @(posedge i_clk) begin
    sum_r <= {a_high_r + b_high_r + HIGH_W'(low_r[LOW_W]), low_r[LOW_W-1:0]};
  end

  assign o_sum = sum_r;

endmodule
