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
  logic [IDX_W-1:0] next;
  logic [    N-1:0] urgent;
  logic [    N-1:0] pool;
  logic             tier_urgent;
  logic             found;
  logic [IDX_W-1:0] pick;
  logic [IDX_W-1:0] candidate;

  // Each tier keeps its own pointer, so that urgent grants never move a
  // waiting plain request back in its round.
  assign urgent      = i_req & i_prio;
  assign tier_urgent = urgent != '0;
  assign pool        = tier_urgent ? urgent : i_req;
  assign next        = tier_urgent ? next_urgent_r : next_plain_r;

  // First request at or after the pointer
  always_comb begin
    found = 1'b0;
    pick  = '0;
    for (int offset = 0; offset < N; offset++) begin
      candidate = IDX_W'(32'(next) + offset);
      if (!found && pool[candidate]) begin
        found = 1'b1;
        pick  = candidate;
      end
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
