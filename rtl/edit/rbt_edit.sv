// ============================================================================
// rbt_edit.sv : egress header rebuild and bus conversion
// ============================================================================
module rbt_edit
  import rbt_pkg::*;
#(
    parameter bit PREEMPT_EN = 1'b1
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,

    input  logic     [NUM_CHANNELS-1:0]          i_rd_valid,
    output logic     [NUM_CHANNELS-1:0]          o_rd_ready,
    input  rd_word_t [NUM_CHANNELS-1:0]          i_rd_word,

    // transmit clients, express then preemptable
    output logic     [NUM_PORTS-1:0]             o_txe_tvalid,
    input  logic     [NUM_PORTS-1:0]             i_txe_tready,
    output logic     [NUM_PORTS-1:0][AXIS_W-1:0] o_txe_tdata,
    output logic     [NUM_PORTS-1:0][KEEP_W-1:0] o_txe_tkeep,
    output logic     [NUM_PORTS-1:0]             o_txe_tlast,
    output logic     [NUM_PORTS-1:0]             o_txe_tuser,
    output logic     [NUM_PORTS-1:0]             o_txp_tvalid,
    input  logic     [NUM_PORTS-1:0]             i_txp_tready,
    output logic     [NUM_PORTS-1:0][AXIS_W-1:0] o_txp_tdata,
    output logic     [NUM_PORTS-1:0][KEEP_W-1:0] o_txp_tkeep,
    output logic     [NUM_PORTS-1:0]             o_txp_tlast,
    output logic     [NUM_PORTS-1:0]             o_txp_tuser,

    // last beat accepted, per channel
    output logic     [NUM_CHANNELS-1:0]          o_tx_done,

    output logic     [NUM_PORTS-1:0]             o_untag_en,
    output logic     [NUM_PORTS-1:0][VID_W-1:0]  o_untag_vid,

    output logic                                 o_init_done,
    input  cfg_req_t                             i_cfg_req,
    output cfg_rsp_t                             o_cfg_rsp
);

  assign o_rd_ready   = '1;
  assign o_txe_tvalid = '0;
  assign o_txe_tdata  = '0;
  assign o_txe_tkeep  = '0;
  assign o_txe_tlast  = '0;
  assign o_txe_tuser  = '0;
  assign o_txp_tvalid = '0;
  assign o_txp_tdata  = '0;
  assign o_txp_tkeep  = '0;
  assign o_txp_tlast  = '0;
  assign o_txp_tuser  = '0;
  assign o_tx_done    = '0;
  assign o_untag_en   = '0;
  assign o_untag_vid  = '0;
  assign o_init_done  = 1'b1;
  assign o_cfg_rsp    = '0;

endmodule
