// ============================================================================
// rbt_psfp.sv : stream filters, stream gates and flow meters
// ============================================================================
module rbt_psfp
  import rbt_pkg::*;
  import rbt_psfp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // time as sampled, and as registered with its step flag by the
    // scheduler time base one cycle later
    input logic [TIME_W-1:0] i_time_raw,
    input logic [TIME_W-1:0] i_time_ns,
    input logic              i_time_step,

    // event register of the entry arbiter, filtered event of stage 1,
    // metered event of stage 6
    input  logic i_evt_valid,
    input  evt_t i_evt,
    output logic o_mid_valid,
    output evt_t o_mid_evt,
    output logic o_evt_valid,
    output evt_t o_evt,

    output logic     o_init_done,
    input  cfg_req_t i_cfg_req,
    output cfg_rsp_t o_cfg_rsp,
    output logic     o_irq_gate
);

  ctl_req_t                     filter_req;
  cfg_rsp_t                     filter_rsp;
  ctl_req_t                     meter_req;
  cfg_rsp_t                     meter_rsp;
  ctl_req_t                     gate_req;
  cfg_rsp_t                     gate_rsp;
  logic                         filter_init_done;
  logic                         meter_init_done;
  logic                         gate_init_done;
  gate_state_t [NUM_SGATES-1:0] gate_state;

  logic                         meter_req_valid;
  logic        [   METER_W-1:0] meter_req_index;
  logic                         meter_req_charge;
  logic        [     LEN_W-1:0] meter_req_length;
  logic                         meter_req_dei;
  logic                         meter_res_valid;
  color_e                       meter_res_color;
  logic                         meter_res_drop_yellow;

  assign o_init_done = filter_init_done && meter_init_done && gate_init_done;

  // --------------------------------------------------------------------------
  // Register window
  // --------------------------------------------------------------------------
  rbt_psfp_regs u_regs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_init_done (o_init_done),
      .i_cfg_req   (i_cfg_req),
      .o_cfg_rsp   (o_cfg_rsp),
      .o_filter_req(filter_req),
      .i_filter_rsp(filter_rsp),
      .o_meter_req (meter_req),
      .i_meter_rsp (meter_rsp),
      .o_gate_req  (gate_req),
      .i_gate_rsp  (gate_rsp)
  );

  // --------------------------------------------------------------------------
  // Filters and counters
  // --------------------------------------------------------------------------
  rbt_psfp_filter u_filter (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_evt_valid        (i_evt_valid),
      .i_evt              (i_evt),
      .o_mid_valid        (o_mid_valid),
      .o_mid_evt          (o_mid_evt),
      .o_evt_valid        (o_evt_valid),
      .o_evt              (o_evt),
      .i_gate_state       (gate_state),
      .o_meter_valid      (meter_req_valid),
      .o_meter_index      (meter_req_index),
      .o_meter_charge     (meter_req_charge),
      .o_meter_length     (meter_req_length),
      .o_meter_dei        (meter_req_dei),
      .i_meter_valid      (meter_res_valid),
      .i_meter_color      (meter_res_color),
      .i_meter_drop_yellow(meter_res_drop_yellow),
      .o_init_done        (filter_init_done),
      .i_ctl_req          (filter_req),
      .o_ctl_rsp          (filter_rsp)
  );

  // --------------------------------------------------------------------------
  // Flow meters
  // --------------------------------------------------------------------------
  rbt_psfp_meter u_meter (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_req_valid      (meter_req_valid),
      .i_req_meter      (meter_req_index),
      .i_req_charge     (meter_req_charge),
      .i_req_length     (meter_req_length),
      .i_req_dei        (meter_req_dei),
      .o_res_valid      (meter_res_valid),
      .o_res_color      (meter_res_color),
      .o_res_drop_yellow(meter_res_drop_yellow),
      .o_init_done      (meter_init_done),
      .i_ctl_req        (meter_req),
      .o_ctl_rsp        (meter_rsp)
  );

  // --------------------------------------------------------------------------
  // Stream gates
  // --------------------------------------------------------------------------
  rbt_psfp_gates u_gates (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_time_raw  (i_time_raw),
      .i_time_ns   (i_time_ns),
      .i_time_step (i_time_step),
      .o_gate_state(gate_state),
      .o_irq_gate  (o_irq_gate),
      .o_init_done (gate_init_done),
      .i_ctl_req   (gate_req),
      .o_ctl_rsp   (gate_rsp)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int unsigned LATENCY = METER_LATENCY + 1;

  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evt_valid |-> ##(LATENCY) o_evt_valid);
  a_no_spurious :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_evt_valid |-> $past(
      i_evt_valid, LATENCY
  ));
  a_order_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_evt_valid |-> ##(LATENCY) o_evt.port == $past(
      i_evt.port, LATENCY
  ) && o_evt.handle == $past(
      i_evt.handle, LATENCY
  ) && o_evt.kind == $past(
      i_evt.kind, LATENCY
  ));
`endif

endmodule
