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
  logic             found;
  logic [IDX_W-1:0] pick;

  // Lowest request at or after the pointer, else the lowest one, as a
  // one-hot vector. Masks and a carry chain keep the depth logarithmic.
  function automatic logic [N-1:0] first_from(input logic [N-1:0] req, input logic [N-1:0] upper);
    logic [N-1:0] high;
    logic [N-1:0] pool;
    high = req & upper;
    pool = (high != '0) ? high : req;
    return pool & (~pool + 1'b1);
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

  always_comb begin
    if (grant_first != '0) begin
      o_grant = grant_first;
    end else if (grant_urgent != '0) begin
      o_grant = grant_urgent;
    end else begin
      o_grant = grant_any;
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
