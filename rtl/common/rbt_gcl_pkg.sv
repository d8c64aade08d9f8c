// ============================================================================
// rbt_gcl_pkg.sv : gate list engine time helpers
// ============================================================================
package rbt_gcl_pkg;
  import rbt_pkg::*;

  localparam int unsigned HALF_W = TIME_W / 2;

  // Carries come from prefix ANDs, which keeps the increment of the high half
  // shallow.
  function automatic logic [HALF_W-1:0] increment(input logic [HALF_W-1:0] value);
    logic [HALF_W-1:0] carry;
    carry[0] = 1'b1;
    for (int i = 1; i < HALF_W; i++) begin
      carry[i] = &(value | ~((HALF_W'(1) << i) - 1'b1));
    end
    return value ^ carry;
  endfunction

  function automatic logic [HALF_W-1:0] decrement(input logic [HALF_W-1:0] value);
    logic [HALF_W-1:0] borrow;
    borrow[0] = 1'b1;
    for (int i = 1; i < HALF_W; i++) begin
      borrow[i] = ~|(value & ((HALF_W'(1) << i) - 1'b1));
    end
    return value ^ borrow;
  endfunction

  // Carry out of a + b + cin from a prefix network of generate and propagate
  // terms, for a compare that starts late in its cycle. Synthesis had built
  // such sums as ripple chains.
  function automatic logic carry_out(input logic [HALF_W-1:0] a, input logic [HALF_W-1:0] b,
                                     input logic cin);
    logic [HALF_W-1:0] generate_bits;
    logic [HALF_W-1:0] propagate_bits;
    generate_bits  = a & b;
    propagate_bits = a | b;
    for (int span = 1; span < HALF_W; span *= 2) begin
      for (int i = HALF_W - 1; i >= span; i--) begin
        generate_bits[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-span]);
        propagate_bits[i] = propagate_bits[i] & propagate_bits[i-span];
      end
    end
    return generate_bits[HALF_W-1] | (propagate_bits[HALF_W-1] & cin);
  endfunction

endpackage
