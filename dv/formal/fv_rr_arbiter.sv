// ============================================================================
// fv_rr_arbiter.sv : round-robin arbiter grants, tiers and fairness
// ============================================================================
module fv_rr_arbiter #(
    parameter int unsigned N     = 4,
    parameter int unsigned IDX_W = $clog2(N)
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic [N-1:0] i_req,
    input logic [N-1:0] i_prio,
    input logic         i_accept
);

  logic             valid;
  logic [    N-1:0] grant;
  logic [IDX_W-1:0] index;

  rbt_rr_arbiter #(
      .N(N)
  ) u_dut (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (i_req),
      .i_prio  (i_prio),
      .i_accept(i_accept),
      .o_valid (valid),
      .o_grant (grant),
      .o_index (index)
  );

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  logic started = 1'b0;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!i_rst_n);
  end

  // --------------------------------------------------------------------------
  // Plain grants passed by a waiting plain request
  // --------------------------------------------------------------------------
  logic [N-1:0]          urgent;
  logic [N-1:0][IDX_W:0] passed_r;

  assign urgent = i_req & i_prio;

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < N; port++) begin
      if (!i_rst_n || !i_req[port] || i_prio[port] || (i_accept && grant[port])) begin
        passed_r[port] <= '0;
      end else if (i_accept && valid && (urgent == '0)) begin
        passed_r[port] <= passed_r[port] + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_comb begin
    if (started && i_rst_n) begin
      // one grant, only to a requester, and the index names it
      assert ((grant & (grant - 1'b1)) == '0);
      assert ((grant & ~i_req) == '0);
      assert (valid == (i_req != '0));
      assert (!valid || grant[index]);

      // the urgent tier goes first
      assert ((urgent == '0) || ((grant & urgent) != '0));

      for (int port = 0; port < N; port++) begin
        // a plain request is passed by fewer than N plain grants
        assert (passed_r[port] < (IDX_W + 1)'(N));

        // inductive strengthening: each plain grant that passes a port moves
        // the plain pointer at least one place nearer to it
        assert (32'(passed_r[port]) + 32'(IDX_W'(port - 32'(u_dut.next_plain_r))) < N);
      end
    end
  end

endmodule
