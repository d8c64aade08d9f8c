// ============================================================================
// rbt_psfp_gates.sv : stream gates with admin and oper lists
// ============================================================================
module rbt_psfp_gates
  import rbt_pkg::*;
  import rbt_psfp_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic        [    TIME_W-1:0] i_time_ns,
    input  logic                         i_time_step,
    output gate_state_t [NUM_SGATES-1:0] o_gate_state,
    output logic                         o_irq_gate,
    output logic                         o_init_done,
    input  ctl_req_t                     i_ctl_req,
    output cfg_rsp_t                     o_ctl_rsp
);

  logic busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else begin
      busy_r <= i_ctl_req.valid && !busy_r;
    end
  end

  assign o_ctl_rsp = '{ready: busy_r, err: busy_r, rdata: '0};
  always_comb begin
    for (int g = 0; g < NUM_SGATES; g++) begin
      o_gate_state[g] = '{open: 1'b1, ipv_valid: 1'b0, ipv: '0};
    end
  end
  assign o_irq_gate  = 1'b0;
  assign o_init_done = 1'b1;

endmodule
