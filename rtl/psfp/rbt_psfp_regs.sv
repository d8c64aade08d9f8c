// ============================================================================
// rbt_psfp_regs.sv : register window decode for filtering and policing
// ============================================================================
module rbt_psfp_regs
  import rbt_pkg::*;
  import rbt_psfp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    input  cfg_req_t i_cfg_req,
    output cfg_rsp_t o_cfg_rsp,

    output ctl_req_t o_filter_req,
    input  cfg_rsp_t i_filter_rsp,
    output ctl_req_t o_meter_req,
    input  cfg_rsp_t i_meter_rsp,
    output ctl_req_t o_gate_req,
    input  cfg_rsp_t i_gate_rsp
);

  // --------------------------------------------------------------------------
  // Window map
  // --------------------------------------------------------------------------
  // filters at 0x0000 + 0x20 f, meters at 0x8000 + 0x20 m,
  // stream gates at 0xC000 + 0x100 g
  // word aligned, so the two low address bits are not decoded
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [CFG_ADDR_W-1:0] addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      to_filter;
  logic                      to_meter;
  logic                      to_gate;
  logic                      unmapped;
  logic                      err_r;
  ctl_req_t                  base;

  assign addr      = i_cfg_req.addr;
  assign to_filter = (addr[15] == 1'b0);
  assign to_meter  = (addr[15:13] == 3'b100);
  assign to_gate   = (addr[15:14] == 2'b11);
  assign unmapped  = !to_filter && !to_meter && !to_gate;

  always_comb begin
    base               = '0;
    base.write         = i_cfg_req.write;
    base.wdata         = i_cfg_req.wdata;

    o_filter_req       = base;
    o_filter_req.valid = i_cfg_req.valid && i_init_done && to_filter;
    o_filter_req.index = addr[14:5];
    o_filter_req.sel   = SEL_W'(addr[4:2]);

    o_meter_req        = base;
    o_meter_req.valid  = i_cfg_req.valid && i_init_done && to_meter;
    o_meter_req.index  = INDEX_W'(addr[12:5]);
    o_meter_req.sel    = SEL_W'(addr[4:2]);

    o_gate_req         = base;
    o_gate_req.valid   = i_cfg_req.valid && i_init_done && to_gate;
    o_gate_req.index   = INDEX_W'(addr[13:8]);
    o_gate_req.sel     = addr[7:2];
  end

  // --------------------------------------------------------------------------
  // Unmapped offsets
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= 1'b0;
    end else begin
      err_r <= i_cfg_req.valid && i_init_done && unmapped && !err_r;
    end
  end

  always_comb begin
    o_cfg_rsp = '0;
    if (err_r) begin
      o_cfg_rsp = '{ready: 1'b1, err: 1'b1, rdata: '0};
    end else begin
      o_cfg_rsp.ready = i_filter_rsp.ready || i_meter_rsp.ready || i_gate_rsp.ready;
      o_cfg_rsp.err   = i_filter_rsp.err || i_meter_rsp.err || i_gate_rsp.err;
      o_cfg_rsp.rdata = i_filter_rsp.rdata | i_meter_rsp.rdata | i_gate_rsp.rdata;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_one_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {err_r, i_filter_rsp.ready, i_meter_rsp.ready, i_gate_rsp.ready}
  ));
  a_answer_held_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg_rsp.ready |-> i_cfg_req.valid);
  a_no_answer_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |-> !o_cfg_rsp.ready);
`endif

endmodule
