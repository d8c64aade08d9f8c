// ============================================================================
// fv_slot_arb.sv : slot arbiter grants equal to the buffer arbiter
// ============================================================================
module fv_slot_arb #(
    parameter int unsigned    N          = 8,
    parameter logic  [N-1:0]  RST_URGENT = '0,
    parameter logic  [N-1:0]  RST_FIRST  = '0,
    parameter bit             SLOT_PHASE = 1'b0
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic [N-1:0] i_req,
    input logic [N-1:0] i_urgent_nxt,
    input logic [N-1:0] i_first_nxt
);
  localparam int unsigned IDX_W = $clog2(N);

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  // The tiers are registers loaded from free next values, and the slots
  // alternate with the load cycles, as the cell store drives them.
  logic         init_r = 1'b1;
  logic         phase_r;
  logic [N-1:0] urgent_r;
  logic [N-1:0] first_r;
  logic         slot;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r  <= 1'b0;
      urgent_r <= RST_URGENT;
      first_r  <= RST_FIRST;
    end else begin
      phase_r  <= !phase_r;
      urgent_r <= i_urgent_nxt;
      first_r  <= i_first_nxt;
    end
  end

  assign slot = (phase_r == SLOT_PHASE);

  // --------------------------------------------------------------------------
  // Both arbiters
  // --------------------------------------------------------------------------
  logic             ref_valid;
  logic [    N-1:0] ref_grant;
  logic [IDX_W-1:0] ref_index;
  logic             dut_valid;
  logic [    N-1:0] dut_grant;
  logic [IDX_W-1:0] dut_index;

  rbt_buf_arb #(
      .N(N)
  ) u_ref (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (i_req),
      .i_urgent(urgent_r),
      .i_first (first_r),
      .i_accept(slot),
      .o_valid (ref_valid),
      .o_grant (ref_grant),
      .o_index (ref_index)
  );

  rbt_buf_slot_arb #(
      .N(N)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req       (i_req),
      .i_urgent_nxt(i_rst_n ? i_urgent_nxt : RST_URGENT),
      .i_first_nxt (i_rst_n ? i_first_nxt : RST_FIRST),
      .i_load      (!slot),
      .i_accept    (slot),
      .o_valid     (dut_valid),
      .o_grant     (dut_grant),
      .o_index     (dut_index)
  );

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end else begin
      // same grant and index in every slot, same pointer in every cycle
      if (slot) begin
        assert (dut_grant == ref_grant);
        assert (dut_index == ref_index);
      end
      assert (dut_valid == ref_valid);
      assert (u_dut.next_r == u_ref.next_r);
    end
  end

endmodule
