// ============================================================================
// rbt_admit.sv : hardware admission controller
// ============================================================================
module rbt_admit
  import rbt_pkg::*;
#(
    parameter bit PREEMPT_EN = 1'b1
) (
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,

    // admitted egress ports per handle, answered one cycle after the request
    input  logic                                                  i_sel_valid,
    input  logic      [HANDLE_W-1:0]                              i_sel_handle,
    output logic      [NUM_PORTS-1:0]                             o_sel_admitted,

    // stream table flip
    output logic                                                  o_flip,
    output logic                                                  o_flip_pending,
    input  logic                                                  i_table_busy,

    // scheduler
    output logic                                                  o_sum_req,
    output logic      [PORT_W-1:0]                                o_sum_port,
    output bank_e                                                 o_sum_bank,
    input  list_sum_t [NUM_CLASSES-1:0]                           i_sum,
    input  logic                                                  i_swap_req,
    input  logic      [PORT_W-1:0]                                i_swap_port,
    output logic                                                  o_swap_ack,
    output logic      [PORT_W-1:0]                                o_swap_ack_port,
    output logic                                                  o_swap_ok,
    output logic      [NUM_PORTS-1:0]                             o_port_reserved,
    input  logic      [NUM_PORTS-1:0][NUM_CLASSES-1:0]            i_express_map,
    input  logic      [NUM_PORTS-1:0][NUM_CLASSES-1:0][LEN_W-1:0] i_qmax_sdu,
    input  logic      [NUM_PORTS-1:0][NUM_CLASSES-1:0]            i_shaped_map,

    output logic                                                  o_init_done,
    input  cfg_req_t                                              i_cfg_req,
    output cfg_rsp_t                                              o_cfg_rsp,
    output logic                                                  o_irq_admit
);

  assign o_sel_admitted  = '0;
  assign o_flip          = 1'b0;
  assign o_flip_pending  = 1'b0;
  assign o_sum_req       = 1'b0;
  assign o_sum_port      = '0;
  assign o_sum_bank      = BANK_OPER;
  assign o_swap_ack      = 1'b0;
  assign o_swap_ack_port = '0;
  assign o_swap_ok       = 1'b0;
  assign o_port_reserved = '0;
  assign o_init_done     = 1'b1;
  assign o_cfg_rsp       = '0;
  assign o_irq_admit     = 1'b0;

endmodule
