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

endpackage
