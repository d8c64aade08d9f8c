// ============================================================================
// rbt_buf_slot_arb.sv : slot arbiter with the order set a cycle ahead
// ============================================================================
module rbt_buf_slot_arb #(
    parameter int unsigned N     = 8,
    parameter int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic [    N-1:0] i_urgent_nxt,  // urgent tier of the next cycle
    input  logic [    N-1:0] i_first_nxt,   // first tier of the next cycle
    input  logic             i_load,        // the next cycle is a slot
    input  logic             i_accept,
    output logic             o_valid,
    output logic [    N-1:0] o_grant,
    output logic [IDX_W-1:0] o_index
);

  // The order is the one of rbt_buf_arb: the first tier, the urgent tier and
  // then the rest, each from the pointer on and then from its lowest
  // requester. The tiers of every requester are registers of its own, so
  // their next values are known in the cycle before a slot, and so is the
  // pointer, which moves only in a slot. The order of every pair is then
  // registered, and in the slot a requester is granted when no requester
  // ahead of it requests.

  // --------------------------------------------------------------------------
  // Order
  // --------------------------------------------------------------------------
  logic [IDX_W-1:0]        next_r;
  logic [    N-1:0][N-1:0] ahead_nxt;  // [j][k]: j goes before k
  logic [    N-1:0][N-1:0] ahead_r;

  function automatic logic [1:0] rank_of(input logic first, input logic urgent);
    return first ? 2'd0 : (urgent ? 2'd1 : 2'd2);
  endfunction

  always_comb begin
    for (int j = 0; j < N; j++) begin
      for (int k = 0; k < N; k++) begin
        logic [1:0] rank_j;
        logic [1:0] rank_k;
        logic       wrap_j;
        logic       wrap_k;
        rank_j = rank_of(i_first_nxt[j], i_urgent_nxt[j]);
        rank_k = rank_of(i_first_nxt[k], i_urgent_nxt[k]);
        wrap_j = (IDX_W'(j) < next_r);
        wrap_k = (IDX_W'(k) < next_r);
        if (rank_j != rank_k) begin
          ahead_nxt[j][k] = (rank_j < rank_k);
        end else if (wrap_j != wrap_k) begin
          ahead_nxt[j][k] = !wrap_j;
        end else begin
          ahead_nxt[j][k] = (j < k);
        end
      end
    end
  end

  // Out of reset the order is that of the lowest index, as for a pointer
  // at 0 and every requester in the last tier.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int j = 0; j < N; j++) begin
        for (int k = 0; k < N; k++) begin
          ahead_r[j][k] <= (j < k);
        end
      end
    end else if (i_load) begin
      ahead_r <= ahead_nxt;
    end
  end

  // --------------------------------------------------------------------------
  // Grant
  // --------------------------------------------------------------------------
  logic             found;
  logic [IDX_W-1:0] pick;

  always_comb begin
    for (int k = 0; k < N; k++) begin
      logic blocked;
      blocked = 1'b0;
      for (int j = 0; j < N; j++) begin
        if (j != k) begin
          blocked = blocked | (i_req[j] & ahead_r[j][k]);
        end
      end
      o_grant[k] = i_req[k] && !blocked;
    end
  end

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

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);
  a_grant_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) found |-> (o_grant != '0));
`endif

endmodule
