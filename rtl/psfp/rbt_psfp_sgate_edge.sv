// ============================================================================
// rbt_psfp_sgate_edge.sv : stream gate edges and states, one set per gate
// ============================================================================
module rbt_psfp_sgate_edge
  import rbt_pkg::*;
  import rbt_psfp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [TIME_W-1:0] i_time_ns,
    input logic              i_time_step,

    // results of the sequencer job for gate i_gate
    input logic                      i_locked,
    input logic        [SGATE_W-1:0] i_gate,
    input logic                      i_set_next,
    input logic        [ TIME_W-1:0] i_next_edge,
    input sg_edge_e                  i_next_kind,
    input sg_slot_t                  i_next_slot,
    input gate_state_t               i_next_state,
    input logic                      i_set_current,
    input gate_state_t               i_current_state,
    input sg_slot_t                  i_current_slot,
    input logic                      i_set_pending,
    input logic                      i_clear_need,
    input logic                      i_clear_restart,
    input logic                      i_clear_copy,

    output sg_mode_e    [NUM_SGATES-1:0] o_mode,
    output logic        [NUM_SGATES-1:0] o_bank,
    output logic        [NUM_SGATES-1:0] o_pending,
    output gate_state_t [NUM_SGATES-1:0] o_state,
    output sg_slot_t    [NUM_SGATES-1:0] o_slot,
    output sg_edge_e    [NUM_SGATES-1:0] o_applied,
    output logic        [NUM_SGATES-1:0] o_need,
    output logic        [NUM_SGATES-1:0] o_restart,
    output logic        [NUM_SGATES-1:0] o_copy,
    output logic                         o_swap
);

  localparam int unsigned HALF_W = TIME_W / 2;

  sg_mode_e    [NUM_SGATES-1:0]             mode_r;
  logic        [NUM_SGATES-1:0]             bank_r;
  logic        [NUM_SGATES-1:0]             pending_r;
  gate_state_t [NUM_SGATES-1:0]             cur_state_r;
  sg_slot_t    [NUM_SGATES-1:0]             cur_slot_r;
  sg_edge_e    [NUM_SGATES-1:0]             applied_r;
  logic        [NUM_SGATES-1:0]             need_r;
  logic        [NUM_SGATES-1:0]             restart_r;
  logic        [NUM_SGATES-1:0]             copy_r;
  logic                                     swap_r;
  logic        [NUM_SGATES-1:0]             nxt_valid_r;
  logic        [NUM_SGATES-1:0][TIME_W-1:0] nxt_edge_r;
  gate_state_t [NUM_SGATES-1:0]             nxt_state_r;
  sg_slot_t    [NUM_SGATES-1:0]             nxt_slot_r;
  sg_edge_e    [NUM_SGATES-1:0]             nxt_kind_r;
  logic        [NUM_SGATES-1:0]             fresh_r;
  logic        [NUM_SGATES-1:0]             hi_gt_r;
  logic        [NUM_SGATES-1:0]             hi_eq_r;
  logic        [NUM_SGATES-1:0]             lo_ge_r;
  logic        [NUM_SGATES-1:0]             due;
  logic        [NUM_SGATES-1:0]             apply;

  // --------------------------------------------------------------------------
  // Edge compare per gate, split over two cycles
  // --------------------------------------------------------------------------
  // A gate whose edge was just written waits one cycle for a fresh compare.
  always_ff @(posedge i_clk) begin
    for (int g = 0; g < NUM_SGATES; g++) begin
      hi_gt_r[g] <= i_time_ns[TIME_W-1:HALF_W] > nxt_edge_r[g][TIME_W-1:HALF_W];
      hi_eq_r[g] <= i_time_ns[TIME_W-1:HALF_W] == nxt_edge_r[g][TIME_W-1:HALF_W];
      lo_ge_r[g] <= i_time_ns[HALF_W-1:0] >= nxt_edge_r[g][HALF_W-1:0];
    end
  end

  always_comb begin
    for (int g = 0; g < NUM_SGATES; g++) begin
      due[g]   = nxt_valid_r[g] && fresh_r[g] && (hi_gt_r[g] || (hi_eq_r[g] && lo_ge_r[g]));
      apply[g] = due[g] && !(i_locked && i_gate == SGATE_W'(g)) && !i_time_step;
    end
  end

  // --------------------------------------------------------------------------
  // Per-gate state
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int g = 0; g < NUM_SGATES; g++) begin
        mode_r[g]      <= SG_IDLE;
        cur_state_r[g] <= '{open: 1'b1, ipv_valid: 1'b0, ipv: '0};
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
      fresh_r     <= '0;
      swap_r      <= 1'b0;
    end else begin
      swap_r  <= 1'b0;
      fresh_r <= nxt_valid_r;
      for (int g = 0; g < NUM_SGATES; g++) begin
        // edge reached
        if (apply[g]) begin
          cur_state_r[g] <= nxt_state_r[g];
          cur_slot_r[g]  <= nxt_slot_r[g];
          applied_r[g]   <= nxt_kind_r[g];
          nxt_valid_r[g] <= 1'b0;
          fresh_r[g]     <= 1'b0;
          need_r[g]      <= 1'b1;
          if (nxt_kind_r[g] == SG_EDGE_SWAP) begin
            mode_r[g]    <= SG_RUN;
            bank_r[g]    <= !bank_r[g];
            pending_r[g] <= 1'b0;
            copy_r[g]    <= 1'b1;
            swap_r       <= 1'b1;
          end
        end

        // time step: running lists restart and keep their state
        if (i_time_step && mode_r[g] != SG_IDLE) begin
          mode_r[g]      <= SG_RESTART;
          restart_r[g]   <= 1'b1;
          need_r[g]      <= 1'b0;
          nxt_valid_r[g] <= 1'b0;
          fresh_r[g]     <= 1'b0;
        end
      end

      // job results
      if (i_set_next) begin
        nxt_valid_r[i_gate] <= 1'b1;
        nxt_kind_r[i_gate]  <= i_next_kind;
        nxt_slot_r[i_gate]  <= i_next_slot;
        nxt_state_r[i_gate] <= i_next_state;
        fresh_r[i_gate]     <= 1'b0;
      end
      if (i_set_current) begin
        cur_state_r[i_gate] <= i_current_state;
        cur_slot_r[i_gate]  <= i_current_slot;
        mode_r[i_gate]      <= SG_RUN;
      end
      if (i_set_pending) pending_r[i_gate] <= 1'b1;
      if (i_clear_need) need_r[i_gate] <= 1'b0;
      if (i_clear_restart) restart_r[i_gate] <= 1'b0;
      if (i_clear_copy) copy_r[i_gate] <= 1'b0;
    end
  end

  // Edge times are data, qualified by nxt_valid_r.
  always_ff @(posedge i_clk) begin
    if (i_set_next) begin
      nxt_edge_r[i_gate] <= i_next_edge;
    end
  end

  assign o_mode    = mode_r;
  assign o_bank    = bank_r;
  assign o_pending = pending_r;
  assign o_state   = cur_state_r;
  assign o_slot    = cur_slot_r;
  assign o_applied = applied_r;
  assign o_need    = need_r;
  assign o_restart = restart_r;
  assign o_copy    = copy_r;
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
  a_apply_not_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_locked |-> !apply[i_gate]);
  a_next_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_set_next |-> i_locked);
`endif

endmodule
