// ============================================================================
// rbt_gcl_pkg.sv : gate list engine time helpers
// ============================================================================
package rbt_gcl_pkg;
  import rbt_pkg::*;

  localparam int unsigned HALF_W = TIME_W / 2;

  // The operation of an entry is the top OP_W bits of its payload. Hold (1)
  // and release (2) move the MAC hold, and the other values leave it.
  localparam int unsigned OP_W = 2;

  // Kinds of the edge records that the engine passes to its display queue
  localparam int unsigned KIND_W = 3;
  localparam logic [KIND_W-1:0] KIND_ENTRY = 3'd0;
  localparam logic [KIND_W-1:0] KIND_CYCLE = 3'd1;
  localparam logic [KIND_W-1:0] KIND_SWAP = 3'd2;
  localparam logic [KIND_W-1:0] KIND_OPEN = 3'd3;
  localparam logic [KIND_W-1:0] KIND_FOUND = 3'd4;

  function automatic logic moves_hold(input logic [OP_W-1:0] operation);
    return (operation == OP_W'(1)) || (operation == OP_W'(2));
  endfunction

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

  // Sum of a + b + cin over SUM_W bits, with the carry out on top, as a
  // carry select over blocks of BLOCK_W bits. Each block is summed for both
  // carries in, and only the choice of block results waits for the carries.
  // Narrower operands are zero-extended and the unused blocks fall away in
  // synthesis, which had built whole sums in these loops as ripple chains.
  localparam int unsigned SUM_W = TIME_W;
  localparam int unsigned BLOCK_W = 16;
  localparam int unsigned BLOCKS = SUM_W / BLOCK_W;

  function automatic logic [SUM_W:0] fast_sum(input logic [SUM_W-1:0] a, input logic [SUM_W-1:0] b,
                                              input logic cin);
    logic [BLOCK_W:0] with_zero;
    logic [BLOCK_W:0] with_one;
    logic             carry;
    logic [  SUM_W:0] result;
    carry = cin;
    for (int k = 0; k < BLOCKS; k++) begin
      with_zero = {1'b0, a[k*BLOCK_W+:BLOCK_W]} + {1'b0, b[k*BLOCK_W+:BLOCK_W]};
      with_one = {1'b0, a[k*BLOCK_W+:BLOCK_W]} + {1'b0, b[k*BLOCK_W+:BLOCK_W]} + 1'b1;
      result[k*BLOCK_W+:BLOCK_W] = carry ? with_one[BLOCK_W-1:0] : with_zero[BLOCK_W-1:0];
      carry = carry ? with_one[BLOCK_W] : with_zero[BLOCK_W];
    end
    result[SUM_W] = carry;
    return result;
  endfunction

  // a - b, and a < b as the borrow, for unsigned operands of up to SUM_W bits
  function automatic logic [SUM_W-1:0] fast_diff(input logic [SUM_W-1:0] a,
                                                 input logic [SUM_W-1:0] b);
    return SUM_W'(fast_sum(a, ~b, 1'b1));
  endfunction

  function automatic logic fast_less(input logic [SUM_W-1:0] a, input logic [SUM_W-1:0] b);
    logic [SUM_W:0] sum;
    sum = fast_sum(a, ~b, 1'b1);
    return !sum[SUM_W];
  endfunction

endpackage
