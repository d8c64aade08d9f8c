// ============================================================================
// rbt_ingress.sv : port parsers and stream identification
// ============================================================================
module rbt_ingress
  import rbt_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,

    // receive clients
    input  logic     [NUM_PORTS-1:0]              i_rx_tvalid,
    output logic     [NUM_PORTS-1:0]              o_rx_tready,
    input  logic     [NUM_PORTS-1:0][AXIS_W-1:0]  i_rx_tdata,
    input  logic     [NUM_PORTS-1:0][KEEP_W-1:0]  i_rx_tkeep,
    input  logic     [NUM_PORTS-1:0]              i_rx_tlast,
    input  logic     [NUM_PORTS-1:0]              i_rx_tuser,

    // every unit finished its initialization sweep
    input  logic                                  i_init_done,
    output logic                                  o_init_done,

    // words into the buffer write FIFOs
    output logic     [NUM_PORTS-1:0]              o_wr_valid,
    input  logic     [NUM_PORTS-1:0]              i_wr_ready,
    output wr_word_t [NUM_PORTS-1:0]              o_wr_word,

    // frame events into the pipeline
    output logic                                  o_evt_valid,
    output evt_t                                  o_evt,

    // express classes per egress port, for event priority
    input  logic     [NUM_PORTS-1:0][NUM_CLASSES-1:0] i_express_map,

    // stream table flip from admission
    input  logic                                  i_flip,
    input  logic                                  i_flip_pending,
    output logic                                  o_table_busy,

    // register access
    input  cfg_req_t                              i_cfg_req,
    output cfg_rsp_t                              o_cfg_rsp,
    output logic                                  o_irq_table
);

  assign o_rx_tready = '0;
  assign o_init_done = 1'b1;
  assign o_wr_valid  = '0;
  assign o_wr_word   = '0;
  assign o_evt_valid = 1'b0;
  assign o_evt       = '0;
  assign o_table_busy = 1'b0;
  assign o_cfg_rsp   = '0;
  assign o_irq_table = 1'b0;

endmodule
