// ============================================================================
// rbt_edit_counter.sv : 64-bit statistics counter with split carry
// ============================================================================
module rbt_edit_counter #(
    parameter int unsigned INC_W = 12
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [INC_W-1:0] i_inc,
    output logic [     31:0] o_lo,
    output logic [     31:0] o_hi,
    output logic             o_carry
);

  logic [31:0] low_r;
  logic [31:0] low_nxt;
  logic        carry_r;
  logic        carry_nxt;
  logic [31:0] high_r;

  // The high word takes the carry one cycle later, so o_carry marks a value
  // whose two halves do not yet agree.
  assign {carry_nxt, low_nxt} = {1'b0, low_r} + 33'(i_inc);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r   <= '0;
      carry_r <= 1'b0;
      high_r  <= '0;
    end else begin
      low_r   <= low_nxt;
      carry_r <= carry_nxt;
      high_r  <= high_r + 32'(carry_r);
    end
  end

  assign o_lo    = low_r;
  assign o_hi    = high_r;
  assign o_carry = carry_r;

endmodule
