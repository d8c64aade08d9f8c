// ============================================================================
// rbt_evt_join.sv : event pipeline stages 4 to 6 without FRER
// ============================================================================
module rbt_evt_join
  import rbt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // admitted event (stage 4) and metered event (stage 6), of which only
    // the drop code, DEI, kind and port are read
    input logic i_evt_valid,
    input evt_t i_evt,
    // verilator lint_off UNUSEDSIGNAL
    input logic i_metered_valid,
    input evt_t i_metered,
    // verilator lint_on UNUSEDSIGNAL

    // event to the enqueue stage (stage 6)
    output logic o_evt_valid,
    output evt_t o_evt
);

  logic v5_r;
  logic v6_r;
  evt_t e5_r;
  evt_t e6_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v5_r <= 1'b0;
      v6_r <= 1'b0;
    end else begin
      v5_r <= i_evt_valid;
      v6_r <= v5_r;
    end
    e5_r <= i_evt;
    e6_r <= e5_r;
  end

  // The meter decides the END drop code and DEI behind its own register.
  always_comb begin
    o_evt = e6_r;
    o_evt.dei = i_metered.dei;
    if ((e6_r.kind == EVT_END) && (e6_r.drop == DROP_NONE) && (i_metered.drop == DROP_RED)) begin
      o_evt.drop = DROP_RED;
    end
  end

  assign o_evt_valid = v6_r;

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  a_metered_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_metered_valid == v6_r);
  a_same_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      v6_r |-> (i_metered.port == e6_r.port) && (i_metered.kind == e6_r.kind));
`endif

endmodule
