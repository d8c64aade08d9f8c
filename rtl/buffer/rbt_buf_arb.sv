// ============================================================================
// rbt_buf_arb.sv : round-robin arbiter with two urgent tiers
// ============================================================================
module rbt_buf_arb #(
    parameter int unsigned N     = 8,
    parameter int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic [    N-1:0] i_urgent,  // served ahead of the rest
    input  logic [    N-1:0] i_first,   // served ahead of the urgent tier
    input  logic             i_accept,
    output logic             o_valid,
    output logic [    N-1:0] o_grant,
    output logic [IDX_W-1:0] o_index
);

  logic [IDX_W-1:0] next_r;
  logic [    N-1:0] from_next;
  logic [    N-1:0] grant_first;
  logic [    N-1:0] grant_urgent;
  logic [    N-1:0] grant_any;
  logic             any_first;
  logic             any_urgent;
  logic             found;
  logic [IDX_W-1:0] pick;

  // Bit k tells that some bit below k is set. The prefix OR doubles its
  // span at each step, so the depth grows with log2(N).
  function automatic logic [N-1:0] below_any(input logic [N-1:0] bits);
    logic [N-1:0] span;
    span = bits << 1;
    for (int shift = 1; shift < N; shift = shift * 2) begin
      span = span | (span << shift);
    end
    return span;
  endfunction

  // Lowest request at or after the pointer, else the lowest one, as a
  // one-hot vector. Both searches run side by side and the second is kept
  // only where the first finds nothing.
  function automatic logic [N-1:0] first_from(input logic [N-1:0] req, input logic [N-1:0] upper);
    logic [N-1:0] high;
    high = req & upper;
    return (high & ~below_any(high)) | ((high == '0) ? (req & ~below_any(req)) : '0);
  endfunction

  function automatic logic [IDX_W-1:0] index_of(input logic [N-1:0] onehot);
    logic [IDX_W-1:0] index;
    index = '0;
    for (int k = 0; k < N; k++) begin
      if (onehot[k]) begin
        index = index | IDX_W'(k);
      end
    end
    return index;
  endfunction

  always_comb begin
    for (int k = 0; k < N; k++) begin
      from_next[k] = (IDX_W'(k) >= next_r);
    end
  end

  // Every tier is served from the pointer on. A fixed order inside a tier
  // would let one urgent reader with credit take slot after slot while
  // another urgent reader runs dry.
  assign grant_first  = first_from(i_req & i_first, from_next);
  assign grant_urgent = first_from(i_req & i_urgent, from_next);
  assign grant_any    = first_from(i_req, from_next);

  // The tier is chosen from the requests, beside the searches.
  assign any_first  = ((i_req & i_first) != '0);
  assign any_urgent = ((i_req & i_urgent) != '0);

  always_comb begin
    o_grant = grant_first;
    if (!any_first) begin
      o_grant = o_grant | grant_urgent;
    end
    if (!any_first && !any_urgent) begin
      o_grant = o_grant | grant_any;
    end
  end

  assign found   = (i_req != '0);
  assign pick    = index_of(o_grant);
  assign o_valid = found;
  assign o_index = pick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_r <= '0;
    end else if (i_accept && found) begin
      next_r <= (32'(pick) == N - 1) ? '0 : pick + 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);
`endif

endmodule
