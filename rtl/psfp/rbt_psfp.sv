// ============================================================================
// rbt_psfp.sv : stream filters, stream gates and flow meters
// ============================================================================
module rbt_psfp
  import rbt_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,

    // sampled time and step from the scheduler time base
    input  logic [TIME_W-1:0] i_time_ns,
    input  logic              i_time_step,

    input  logic              i_evt_valid,
    input  evt_t              i_evt,
    output logic              o_evt_valid,
    output evt_t              o_evt,

    output logic              o_init_done,
    input  cfg_req_t          i_cfg_req,
    output cfg_rsp_t          o_cfg_rsp,
    output logic              o_irq_gate
);

  assign o_evt_valid = i_evt_valid;
  assign o_evt       = i_evt;
  assign o_init_done = 1'b1;
  assign o_cfg_rsp   = '0;
  assign o_irq_gate  = 1'b0;

endmodule
