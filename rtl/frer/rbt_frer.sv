// ============================================================================
// rbt_frer.sv : sequence generation and recovery
// ============================================================================
module rbt_frer
  import rbt_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,

    // events after buffer admission, to the enqueue stage
    input  logic                i_evt_valid,
    input  evt_t                i_evt,
    output logic                o_evt_valid,
    output evt_t                o_evt,

    // recovery selection lookup for the cut-through decision, one cycle
    input  logic                i_sel_valid,
    input  logic [HANDLE_W-1:0] i_sel_handle,
    output logic                o_sel_recovery,

    output logic                o_init_done,
    input  cfg_req_t            i_cfg_req,
    output cfg_rsp_t            o_cfg_rsp,
    output logic                o_irq_frer
);

  assign o_evt_valid    = i_evt_valid;
  assign o_evt          = i_evt;
  assign o_sel_recovery = 1'b0;
  assign o_init_done    = 1'b1;
  assign o_cfg_rsp      = '0;
  assign o_irq_frer     = 1'b0;

endmodule
