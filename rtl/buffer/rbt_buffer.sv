// ============================================================================
// rbt_buffer.sv : shared cell buffer, queues and egress readers
// ============================================================================
module rbt_buffer
  import rbt_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,

    // receive words per port
    input  logic     [NUM_PORTS-1:0]                 i_wr_valid,
    output logic     [NUM_PORTS-1:0]                 o_wr_ready,
    input  wr_word_t [NUM_PORTS-1:0]                 i_wr_word,

    // admission stage
    input  logic                                     i_adm_evt_valid,
    input  evt_t                                     i_adm_evt,
    output logic                                     o_adm_evt_valid,
    output evt_t                                     o_adm_evt,

    // per-handle lookups answered one cycle after the request
    output logic                                     o_sel_valid,
    output logic     [HANDLE_W-1:0]                  o_sel_handle,
    input  logic                                     i_sel_recovery,
    input  logic     [NUM_PORTS-1:0]                 i_sel_admitted,

    // enqueue stage
    input  logic                                     i_enq_evt_valid,
    input  evt_t                                     i_enq_evt,

    // scheduler
    input  logic     [NUM_PORTS-1:0][NUM_CLASSES-1:0] i_express_map,
    input  logic     [NUM_CHANNELS-1:0]              i_chan_idle,
    input  logic     [NUM_PORTS-1:0][NUM_CLASSES-1:0][LEN_W-1:0] i_qmax_sdu,
    output head_t    [NUM_QUEUES-1:0]                o_head,
    input  logic     [NUM_CHANNELS-1:0]              i_deq_valid,
    input  logic     [NUM_CHANNELS-1:0][CLASS_W-1:0] i_deq_class,
    output logic     [NUM_CHANNELS-1:0]              o_rd_busy,

    // readers to the editor
    output logic     [NUM_CHANNELS-1:0]              o_rd_valid,
    input  logic     [NUM_CHANNELS-1:0]              i_rd_ready,
    output rd_word_t [NUM_CHANNELS-1:0]              o_rd_word,

    output logic                                     o_init_done,
    input  cfg_req_t                                 i_cfg_req,
    output cfg_rsp_t                                 o_cfg_rsp
);

  assign o_wr_ready      = '1;
  assign o_adm_evt_valid = i_adm_evt_valid;
  assign o_adm_evt       = i_adm_evt;
  assign o_sel_valid     = 1'b0;
  assign o_sel_handle    = '0;
  assign o_head          = '0;
  assign o_rd_busy       = '0;
  assign o_rd_valid      = '0;
  assign o_rd_word       = '0;
  assign o_init_done     = 1'b1;
  assign o_cfg_rsp       = '0;

endmodule
