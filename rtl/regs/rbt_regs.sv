// ============================================================================
// rbt_regs.sv : AXI4-Lite slave and register access bus
// ============================================================================
module rbt_regs
  import rbt_pkg::*;
#(
    parameter bit FRER_EN    = 1'b1,
    parameter bit PREEMPT_EN = 1'b1,
    parameter int unsigned NUM_IRQ = 5
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,

    // AXI4-Lite
    input  logic                           i_axil_awvalid,
    output logic                           o_axil_awready,
    input  logic [31:0]                    i_axil_awaddr,
    input  logic                           i_axil_wvalid,
    output logic                           o_axil_wready,
    input  logic [31:0]                    i_axil_wdata,
    input  logic [3:0]                     i_axil_wstrb,
    output logic                           o_axil_bvalid,
    input  logic                           i_axil_bready,
    output logic [1:0]                     o_axil_bresp,
    input  logic                           i_axil_arvalid,
    output logic                           o_axil_arready,
    input  logic [31:0]                    i_axil_araddr,
    output logic                           o_axil_rvalid,
    input  logic                           i_axil_rready,
    output logic [31:0]                    o_axil_rdata,
    output logic [1:0]                     o_axil_rresp,

    // unit windows 1..7, window 0 is served here
    output cfg_req_t [NUM_UNITS-1:0]       o_cfg_req,
    input  cfg_rsp_t [NUM_UNITS-1:0]       i_cfg_rsp,

    input  logic                           i_init_done,
    input  logic     [NUM_IRQ-1:0]         i_irq_event,
    output logic                           o_irq
);

  assign o_axil_awready = 1'b0;
  assign o_axil_wready  = 1'b0;
  assign o_axil_bvalid  = 1'b0;
  assign o_axil_bresp   = '0;
  assign o_axil_arready = 1'b0;
  assign o_axil_rvalid  = 1'b0;
  assign o_axil_rdata   = '0;
  assign o_axil_rresp   = '0;
  assign o_cfg_req      = '0;
  assign o_irq          = 1'b0;

endmodule
