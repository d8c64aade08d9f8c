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
  logic [    N-1:0] tier_first;
  logic [    N-1:0] tier_urgent;
  logic             found;
  logic             found_first;
  logic             found_urgent;
  logic             found_any;
  logic [IDX_W-1:0] pick;
  logic [IDX_W-1:0] pick_first;
  logic [IDX_W-1:0] pick_urgent;
  logic [IDX_W-1:0] pick_any;
  logic [  IDX_W:0] sum;
  logic [IDX_W-1:0] candidate;

  assign tier_first  = i_req & i_first;
  assign tier_urgent = i_req & i_urgent;

  // Every tier is served from the pointer on. A fixed order inside a tier
  // would let one urgent reader with credit take slot after slot while
  // another urgent reader runs dry.
  always_comb begin
    found_first  = 1'b0;
    found_urgent = 1'b0;
    found_any    = 1'b0;
    pick_first   = '0;
    pick_urgent  = '0;
    pick_any     = '0;
    sum          = '0;
    candidate    = '0;
    for (int offset = N - 1; offset >= 0; offset--) begin
      sum       = (IDX_W + 1)'(next_r) + (IDX_W + 1)'(offset);
      candidate = (32'(sum) >= N) ? IDX_W'(32'(sum) - N) : IDX_W'(sum);
      if (tier_first[candidate]) begin
        found_first = 1'b1;
        pick_first  = candidate;
      end
      if (tier_urgent[candidate]) begin
        found_urgent = 1'b1;
        pick_urgent  = candidate;
      end
      if (i_req[candidate]) begin
        found_any = 1'b1;
        pick_any  = candidate;
      end
    end

    found = found_first || found_urgent || found_any;
    if (found_first) begin
      pick = pick_first;
    end else if (found_urgent) begin
      pick = pick_urgent;
    end else begin
      pick = pick_any;
    end
  end

  assign o_valid = found;
  assign o_index = pick;

  always_comb begin
    o_grant = '0;
    if (found) begin
      o_grant[pick] = 1'b1;
    end
  end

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
