// ============================================================================
// rbt_rr_arbiter.sv : round-robin arbiter with a priority tier
// ============================================================================
// N must be a power of two, because the pointer wraps by truncation.
module rbt_rr_arbiter #(
    parameter int unsigned N     = 8,
    parameter int unsigned IDX_W = $clog2(N)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic [    N-1:0] i_prio,    // served ahead of plain requests
    input  logic             i_accept,  // the grant is taken this cycle
    output logic             o_valid,
    output logic [    N-1:0] o_grant,
    output logic [IDX_W-1:0] o_index
);

  logic [IDX_W-1:0] next_urgent_r;
  logic [IDX_W-1:0] next_plain_r;
  logic [    N-1:0] urgent;
  logic             tier_urgent;
  logic [    N-1:0] grant_urgent;
  logic [    N-1:0] grant_plain;
  logic             found;
  logic [IDX_W-1:0] pick;

  // First request at or after the start, as a one-hot vector
  function automatic logic [N-1:0] first_from(input logic [N-1:0] request,
                                              input logic [IDX_W-1:0] start);
    logic [N-1:0] upper;
    logic [N-1:0] upper_first;
    logic [N-1:0] any_first;
    logic         upper_seen;
    logic         any_seen;
    upper_seen = 1'b0;
    any_seen   = 1'b0;
    for (int i = 0; i < N; i++) begin
      upper[i]       = request[i] && (i >= int'(start));
      upper_first[i] = upper[i] && !upper_seen;
      any_first[i]   = request[i] && !any_seen;
      upper_seen     = upper_seen || upper[i];
      any_seen       = any_seen || request[i];
    end
    return upper_seen ? upper_first : any_first;
  endfunction

  // Each tier keeps its own pointer, so that urgent grants never move a
  // waiting plain request back in its round. Both tiers are searched at once
  // and the tier is chosen on the one-hot result, which keeps the priority
  // inputs off the front of the search.
  assign urgent       = i_req & i_prio;
  assign tier_urgent  = urgent != '0;
  assign grant_urgent = first_from(urgent, next_urgent_r);
  assign grant_plain  = first_from(i_req, next_plain_r);
  assign o_grant      = tier_urgent ? grant_urgent : grant_plain;

  // Index of the grant
  always_comb begin
    pick = '0;
    for (int i = 0; i < N; i++) begin
      pick = pick | ({IDX_W{o_grant[i]}} & IDX_W'(i));
    end
  end

  assign found   = i_req != '0;
  assign o_valid = found;
  assign o_index = pick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_urgent_r <= '0;
      next_plain_r  <= '0;
    end else if (i_accept && found) begin
      if (tier_urgent) begin
        next_urgent_r <= pick + 1'b1;
      end else begin
        next_plain_r <= pick + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);
  a_valid_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid == (i_req != '0)) && (!o_valid || o_grant[o_index]));
  // plain grants to other ports while a plain request waits
  logic [N-1:0][IDX_W:0] passed_r;

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < N; port++) begin
      if (!i_rst_n || !i_req[port] || i_prio[port] || (i_accept && o_grant[port])) begin
        passed_r[port] <= '0;
      end else if (i_accept && found && !tier_urgent) begin
        passed_r[port] <= passed_r[port] + 1'b1;
      end
    end
  end

  for (genvar port = 0; port < N; port++) begin : g_fair
    a_plain_round :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) passed_r[port] < (IDX_W + 1)'(N));
  end

  a_prio_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (urgent != '0) |-> ((o_grant & urgent) != '0));
`endif

endmodule
