// ============================================================================
// rbt_sched.sv : gate lists, shapers and transmission selection
// ============================================================================
module rbt_sched
  import rbt_pkg::*;
#(
    parameter bit PREEMPT_EN = 1'b1
) (
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,

    // time base
    input  logic      [TIME_W-1:0]                                i_time_ns,
    output logic      [TIME_W-1:0]                                o_time_ns,
    output logic                                                  o_time_step,

    // queues and readers
    input  head_t     [NUM_QUEUES-1:0]                            i_head,
    output logic      [NUM_CHANNELS-1:0]                          o_deq_valid,
    output logic      [NUM_CHANNELS-1:0][CLASS_W-1:0]             o_deq_class,
    input  logic      [NUM_CHANNELS-1:0]                          i_rd_busy,
    input  logic      [NUM_CHANNELS-1:0]                          i_tx_done,
    output logic      [NUM_CHANNELS-1:0]                          o_chan_idle,

    // port configuration shared with other units
    output logic      [NUM_PORTS-1:0][NUM_CLASSES-1:0]            o_express_map,
    output logic      [NUM_PORTS-1:0][NUM_CLASSES-1:0][LEN_W-1:0] o_qmax_sdu,
    output logic      [NUM_PORTS-1:0][NUM_CLASSES-1:0]            o_shaped_map,
    input  logic      [NUM_PORTS-1:0]                             i_untag_en,
    input  logic      [NUM_PORTS-1:0][VID_W-1:0]                  i_untag_vid,

    // MAC merge and monitors
    output logic      [NUM_PORTS-1:0]                             o_mm_hold,
    output logic      [NUM_PORTS-1:0][NUM_CLASSES-1:0]            o_gate_state,

    // admission: list summaries, swap approval, shaper lock
    input  logic                                                  i_sum_req,
    input  logic      [PORT_W-1:0]                                i_sum_port,
    input  bank_e                                                 i_sum_bank,
    output list_sum_t [NUM_CLASSES-1:0]                           o_sum,
    output logic                                                  o_swap_req,
    output logic      [PORT_W-1:0]                                o_swap_port,
    input  logic                                                  i_swap_ack,
    input  logic      [PORT_W-1:0]                                i_swap_ack_port,
    input  logic                                                  i_swap_ok,
    input  logic      [NUM_PORTS-1:0]                             i_port_reserved,

    output logic                                                  o_init_done,
    input  cfg_req_t                                              i_cfg_req,
    output cfg_rsp_t                                              o_cfg_rsp,
    output logic                                                  o_irq_swap
);

  assign o_time_ns     = i_time_ns;
  assign o_time_step   = 1'b0;
  assign o_deq_valid   = '0;
  assign o_deq_class   = '0;
  assign o_chan_idle   = '1;
  assign o_express_map = '0;
  assign o_qmax_sdu    = '0;
  assign o_shaped_map  = '0;
  assign o_mm_hold     = '0;
  assign o_gate_state  = '1;
  assign o_sum         = '0;
  assign o_swap_req    = 1'b0;
  assign o_swap_port   = '0;
  assign o_init_done   = 1'b1;
  assign o_cfg_rsp     = '0;
  assign o_irq_swap    = 1'b0;

endmodule
