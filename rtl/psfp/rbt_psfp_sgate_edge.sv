// ============================================================================
// rbt_psfp_sgate_edge.sv : stream gate edges and states, one set per gate
// ============================================================================
module rbt_psfp_sgate_edge
  import rbt_pkg::*;
  import rbt_psfp_pkg::*;
  import rbt_psfp_sgate_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [TIME_W-1:0] i_time_raw,
    input logic              i_time_step,

    input logic        [NUM_SGATES-1:0] i_enable,
    input gate_state_t [NUM_SGATES-1:0] i_idle_state,

    // next-edge job issued
    input logic               i_issue,
    input logic [SGATE_W-1:0] i_issue_gate,

    // next edge of gate i_gate, and control results for gate i_ctl_gate
    input logic        [SGATE_W-1:0] i_gate,
    input logic        [SGATE_W-1:0] i_ctl_gate,
    input logic                      i_set_next,
    input logic        [ TIME_W-1:0] i_next_edge,
    input sg_edge_e                  i_next_kind,
    input sg_slot_t                  i_next_slot,
    input gate_state_t               i_next_state,
    input logic                      i_set_current,
    input gate_state_t               i_current_state,
    input sg_slot_t                  i_current_slot,
    input logic                      i_set_pending,
    input logic                      i_clear_restart,
    input logic                      i_clear_copy,
    input logic                      i_clear_promote,

    output sg_mode_e    [NUM_SGATES-1:0] o_mode,
    output logic        [NUM_SGATES-1:0] o_bank,
    output logic        [NUM_SGATES-1:0] o_pending,
    output gate_state_t [NUM_SGATES-1:0] o_seen,
    output sg_slot_t    [NUM_SGATES-1:0] o_slot,
    output sg_edge_e    [NUM_SGATES-1:0] o_applied,
    output logic        [NUM_SGATES-1:0] o_need,
    output logic        [NUM_SGATES-1:0] o_restart,
    output logic        [NUM_SGATES-1:0] o_copy,
    output logic        [NUM_SGATES-1:0] o_promote,
    output logic                         o_swap
);

  localparam gate_state_t OPEN = '{open: 1'b1, ipv_valid: 1'b0, ipv: '0};
  localparam logic [TIME_W-1:0] NEAR_NS = TIME_W'(64);

  sg_mode_e    [NUM_SGATES-1:0]             mode_r;
  logic        [NUM_SGATES-1:0]             bank_r;
  logic        [NUM_SGATES-1:0]             pending_r;
  gate_state_t [NUM_SGATES-1:0]             cur_state_r;
  sg_slot_t    [NUM_SGATES-1:0]             cur_slot_r;
  gate_state_t [NUM_SGATES-1:0]             seen_r;
  sg_edge_e    [NUM_SGATES-1:0]             applied_r;
  logic        [NUM_SGATES-1:0]             need_r;
  logic        [NUM_SGATES-1:0]             restart_r;
  logic        [NUM_SGATES-1:0]             copy_r;
  logic        [NUM_SGATES-1:0]             promote_r;
  logic                                     swap_r;
  logic        [NUM_SGATES-1:0]             nxt_valid_r;
  logic        [NUM_SGATES-1:0][TIME_W-1:0] nxt_edge_r;
  gate_state_t [NUM_SGATES-1:0]             nxt_state_r;
  sg_slot_t    [NUM_SGATES-1:0]             nxt_slot_r;
  sg_edge_e    [NUM_SGATES-1:0]             nxt_kind_r;
  logic        [NUM_SGATES-1:0]             due;
  logic        [NUM_SGATES-1:0]             near;
  logic        [    TIME_W-1:0]             raw_r;
  logic        [    TIME_W-1:0]             ahead;
  logic        [NUM_SGATES-1:0]             apply;
  logic        [NUM_SGATES-1:0]             step_swap;
  logic        [NUM_SGATES-1:0]             swap_now;
  logic        [NUM_SGATES-1:0]             aligned;
  logic                                     take;

  // --------------------------------------------------------------------------
  // Edge compare per gate
  // --------------------------------------------------------------------------
  // The raw sample meets the edge registers directly, so that the state the
  // filters read changes in the cycle after the first sample at or past the
  // edge. A sample that jumps onto an edge from more than NEAR_NS before it
  // applies nothing, because it may be a time step that the scheduler flags
  // only in the next cycle.
  for (genvar g = 0; g < NUM_SGATES; g++) begin : g_compare
    logic reached;

    assign reached = time_ge(i_time_raw, nxt_edge_r[g]);
    assign near[g] = time_ge(ahead, nxt_edge_r[g]);
    assign due[g] = nxt_valid_r[g] && near[g] && reached;
    assign apply[g] = due[g] && !i_time_step;
    assign step_swap[g] = due[g] && i_time_step && (mode_r[g] == SG_IDLE);
    assign swap_now[g] = (apply[g] || step_swap[g]) && (nxt_kind_r[g] == SG_EDGE_SWAP);
    assign aligned[g] = (mode_r[g] == SG_ALIGN) && nxt_valid_r[g] && !reached && !i_time_step;
  end

  // the sample before, moved ahead by NEAR_NS
  always_ff @(posedge i_clk) begin
    raw_r <= i_time_raw;
  end

  assign ahead = raw_r + NEAR_NS;

  // Job results of a step cycle are dropped, because the sequencer abandons
  // its job in that cycle too. A list that a step takes past its change time
  // swaps in that cycle and restarts, as a running list does.
  //
  // The oper parameters of a swapped list move from the pending slot of the
  // context by the next job of the gate, next edge or restart, which clears
  // the promote flag.
  assign take  = !i_time_step;

  // --------------------------------------------------------------------------
  // Per-gate state
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int g = 0; g < NUM_SGATES; g++) begin
        mode_r[g]      <= SG_IDLE;
        cur_state_r[g] <= OPEN;
        applied_r[g]   <= SG_EDGE_NONE;
        nxt_kind_r[g]  <= SG_EDGE_NONE;
      end
      bank_r      <= '0;
      pending_r   <= '0;
      cur_slot_r  <= '0;
      nxt_valid_r <= '0;
      need_r      <= '0;
      restart_r   <= '0;
      copy_r      <= '0;
      promote_r   <= '0;
      swap_r      <= 1'b0;
    end else begin
      swap_r <= 1'b0;
      for (int g = 0; g < NUM_SGATES; g++) begin
        // edge reached
        if (apply[g]) begin
          cur_state_r[g] <= nxt_state_r[g];
          cur_slot_r[g]  <= nxt_slot_r[g];
          applied_r[g]   <= nxt_kind_r[g];
          nxt_valid_r[g] <= 1'b0;
          need_r[g]      <= 1'b1;
          if (nxt_kind_r[g] == SG_EDGE_SWAP && mode_r[g] == SG_IDLE) begin
            mode_r[g] <= SG_RUN;
          end
        end
        if (swap_now[g]) begin
          bank_r[g]    <= !bank_r[g];
          pending_r[g] <= 1'b0;
          copy_r[g]    <= 1'b1;
          promote_r[g] <= 1'b1;
          swap_r       <= 1'b1;
        end

        // a restarted list runs once its next edge lies ahead of the time
        if (aligned[g]) begin
          mode_r[g] <= SG_RUN;
        end

        // time step: running lists restart and keep their state
        if (i_time_step && (mode_r[g] != SG_IDLE || step_swap[g])) begin
          mode_r[g]      <= SG_RESTART;
          restart_r[g]   <= 1'b1;
          need_r[g]      <= 1'b0;
          nxt_valid_r[g] <= 1'b0;
        end
      end

      // Job results. An edge that the gate applied in the cycle of a result
      // for it, or since the job took its state, wins, and the gate asks for
      // a new job.
      for (int g = 0; g < NUM_SGATES; g++) begin
        if (i_set_next && take && i_gate == SGATE_W'(g) && !apply[g] && !need_r[g]) begin
          nxt_valid_r[g] <= 1'b1;
        end
      end
      if (i_set_next && take) begin
        nxt_kind_r[i_gate]  <= i_next_kind;
        nxt_slot_r[i_gate]  <= i_next_slot;
        nxt_state_r[i_gate] <= i_next_state;
      end
      if (i_set_current && take) begin
        cur_state_r[i_ctl_gate] <= i_current_state;
        cur_slot_r[i_ctl_gate]  <= i_current_slot;
        mode_r[i_ctl_gate]      <= SG_ALIGN;
      end
      if (i_set_pending && take) pending_r[i_ctl_gate] <= 1'b1;
      if (i_issue && take) need_r[i_issue_gate] <= 1'b0;
      if (i_clear_restart && take) restart_r[i_ctl_gate] <= 1'b0;
      if (i_clear_copy && take) copy_r[i_ctl_gate] <= 1'b0;
      if (i_clear_promote && take) promote_r[i_ctl_gate] <= 1'b0;
      if (i_set_next && take) promote_r[i_gate] <= 1'b0;
    end
  end

  // Edge times are data, qualified by nxt_valid_r.
  always_ff @(posedge i_clk) begin
    if (i_set_next) begin
      nxt_edge_r[i_gate] <= i_next_edge;
    end
  end

  // --------------------------------------------------------------------------
  // State seen by the filters
  // --------------------------------------------------------------------------
  // A restarting gate holds what it showed before the step, until its list
  // has caught up with the time.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int g = 0; g < NUM_SGATES; g++) begin
        seen_r[g] <= OPEN;
      end
    end else begin
      for (int g = 0; g < NUM_SGATES; g++) begin
        if (!i_enable[g]) begin
          seen_r[g] <= OPEN;
        end else if (apply[g] && (mode_r[g] == SG_IDLE || mode_r[g] == SG_RUN)) begin
          seen_r[g] <= nxt_state_r[g];
        end else if (mode_r[g] == SG_IDLE) begin
          seen_r[g] <= i_idle_state[g];
        end else if (mode_r[g] == SG_RUN || aligned[g]) begin
          seen_r[g] <= cur_state_r[g];
        end
      end
    end
  end

  assign o_mode    = mode_r;
  assign o_bank    = bank_r;
  assign o_pending = pending_r;
  assign o_seen    = seen_r;
  assign o_slot    = cur_slot_r;
  assign o_applied = applied_r;
  assign o_need    = need_r;
  assign o_restart = restart_r;
  assign o_copy    = copy_r;
  assign o_promote = promote_r;
  assign o_swap    = swap_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [NUM_SGATES-1:0] swap_due;
  logic [NUM_SGATES-1:0] idle_edge;

  always_comb begin
    for (int g = 0; g < NUM_SGATES; g++) begin
      swap_due[g]  = apply[g] && nxt_kind_r[g] == SG_EDGE_SWAP;
      idle_edge[g] = nxt_valid_r[g] && mode_r[g] == SG_IDLE;
    end
  end

  a_swap_when_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (swap_due & ~pending_r) == '0);
  a_idle_edge_is_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (idle_edge & ~pending_r) == '0);
  a_issue_needed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> need_r[i_issue_gate]);

  for (genvar g = 0; g < NUM_SGATES; g++) begin : g_hold
    a_restart_holds :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        mode_r[g] inside {SG_RESTART, SG_ALIGN} && $past(
        mode_r[g]
    ) inside {SG_RESTART, SG_ALIGN} && i_enable[g] && $past(
        i_enable[g]
    ) |-> $stable(
        seen_r[g]
    ));
  end
`endif

endmodule
