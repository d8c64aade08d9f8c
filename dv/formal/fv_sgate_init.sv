// ============================================================================
// fv_sgate_init.sv : stream gate block ready flag against its reference
// ============================================================================
// The flag of the register sweep is rebuilt here with the expression of the
// design, and o_init_done is proved equal to that flag and the list sweep.
// Run on a copy of the tree with a mutant of the flag, the proof shows that
// the mutant cannot be seen at the ports.
module fv_sgate_init
  import rbt_pkg::*;
  import rbt_psfp_pkg::*;
  import rbt_psfp_sgate_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic     [TIME_W-1:0] i_time_raw,
    input logic     [TIME_W-1:0] i_time_ns,
    input logic                  i_time_step,
    input ctl_req_t              i_ctl_req
);

  gate_state_t [NUM_SGATES-1:0] gate_state;
  logic                         irq_gate;
  logic                         init_done;
  cfg_rsp_t                     ctl_rsp;

  rbt_psfp_gates u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_time_raw  (i_time_raw),
      .i_time_ns   (i_time_ns),
      .i_time_step (i_time_step),
      .o_gate_state(gate_state),
      .o_irq_gate  (irq_gate),
      .o_init_done (init_done),
      .i_ctl_req   (i_ctl_req),
      .o_ctl_rsp   (ctl_rsp)
  );

  // --------------------------------------------------------------------------
  // Reference flag
  // --------------------------------------------------------------------------
  // Codes of the register sequencer states, whose type is local to the block
  localparam logic [2:0] CTL_SWEEP = 3'd0;
  localparam logic [2:0] CTL_IDLE = 3'd1;

  logic started = 1'b0;
  logic ref_done_r;
  logic ref_done_q;
  logic list_done;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
    if (!i_rst_n) begin
      ref_done_r <= 1'b0;
      ref_done_q <= 1'b0;
    end else begin
      ref_done_r <= ref_done_r || (u_dut.ctl_state_r == CTL_SWEEP
                                   && u_dut.ctl_state_nxt == CTL_IDLE);
      ref_done_q <= ref_done_r;
    end
  end

  assign list_done = u_dut.list_init_done;

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  // The trace starts in reset, and requests wait for o_init_done, as the
  // register decode of the unit holds them.
  always_comb begin
    if (!started) assume (!i_rst_n);
    assume (!i_ctl_req.valid || init_done);
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_comb begin
    if (started) begin
      // the result
      assert (init_done == (ref_done_r && list_done));

      // the design flag lies between the reference and its delayed copy
      assert (!u_dut.sweep_done_r || ref_done_r);
      assert (!ref_done_q || u_dut.sweep_done_r);

      // the register sweep ends while the list sweep still runs
      assert (ref_done_r == (u_dut.ctl_state_r != CTL_SWEEP));
      assert (u_dut.ctl_state_r != CTL_SWEEP
              || (u_dut.u_lists.seq_r == SQ_SWEEP
                  && {u_dut.u_lists.sweep_r, u_dut.u_lists.slot_r} == 10'(u_dut.sweep_index_r)));
      assert (!ref_done_r || ref_done_q || u_dut.u_lists.seq_r == SQ_SWEEP);
      assert (u_dut.u_lists.seq_r != SQ_SWEEP || !list_done);
    end
  end

endmodule
