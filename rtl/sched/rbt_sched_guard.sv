// ============================================================================
// rbt_sched_guard.sv : length-aware guard band for one port
// ============================================================================
module rbt_sched_guard
  import rbt_pkg::*;
  import rbt_gcl_pkg::*;
#(
    parameter int unsigned IDX_W  = LIST_IDX_W,
    parameter int unsigned SAT_W  = 16,
    parameter int unsigned OCC_W  = 24,
    parameter int unsigned MARGIN = 1500
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [TIME_W-1:0] i_time_ns,
    input logic              i_gate_enable,

    // list state
    input logic                              i_running,
    input logic [      IDX_W-1:0]            i_entry_idx,
    input logic                              i_entry_start,
    input logic                              i_entry_end_valid,
    input logic [     TIME_W-1:0]            i_entry_end,
    input logic                              i_cycle_end_valid,
    input logic [     TIME_W-1:0]            i_cycle_end,
    input logic                              i_cycle_end_swap,
    input logic                              i_swap,
    input logic [NUM_CLASSES-1:0][SAT_W-1:0] i_oper_lead_open,
    input logic [NUM_CLASSES-1:0][SAT_W-1:0] i_admin_lead_open,

    // approved list change, its time known or still being computed
    input logic              i_change_valid,
    input logic [TIME_W-1:0] i_change_time,
    input logic              i_computing,

    // open time after each admin entry, from the analyzer
    input logic                              i_after_we,
    input logic [      IDX_W-1:0]            i_after_idx,
    input logic [NUM_CLASSES-1:0][SAT_W-1:0] i_after_data,

    // frames
    input  logic [NUM_CLASSES-1:0]            i_express,
    input  logic [      OCC_W-1:0]            i_start_units,
    input  logic [      OCC_W-1:0]            i_occ_express,
    input  logic [      OCC_W-1:0]            i_occ_preempt,
    input  logic [NUM_CLASSES-1:0][OCC_W-1:0] i_wire_units,
    output logic [NUM_CLASSES-1:0]            o_guard_ok
);

  localparam int unsigned DIST_W = SAT_W + 1;
  localparam int unsigned REM_W = SAT_W + 2;
  localparam int unsigned ROW_W = NUM_CLASSES * SAT_W;
  localparam int unsigned UNITS_W = REM_W + 6;
  localparam logic [DIST_W-1:0] DIST_MAX = '1;

  // --------------------------------------------------------------------------
  // Open time after each entry, one bank per list
  // --------------------------------------------------------------------------
  logic             oper_sel_r;
  logic [ROW_W-1:0] row_rdata  [2];
  logic [ROW_W-1:0] after_row;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    rbt_ram_1r1w #(
        .DEPTH(LIST_LEN),
        .WIDTH(ROW_W)
    ) u_after (
        .i_clk    (i_clk),
        .i_wr_en  (i_after_we && (oper_sel_r != 1'(b))),
        .i_wr_addr(i_after_idx),
        .i_wr_data(i_after_data),
        .i_rd_en  (oper_sel_r == 1'(b)),
        .i_rd_addr(i_entry_idx),
        .o_rd_data(row_rdata[b])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oper_sel_r <= 1'b0;
    end else if (i_swap) begin
      oper_sel_r <= !oper_sel_r;
    end
  end

  assign after_row = row_rdata[oper_sel_r];

  // --------------------------------------------------------------------------
  // Stage 1: low halves of the distances to the coming edges
  // --------------------------------------------------------------------------
  logic [  HALF_W:0] ent_lo_r;
  logic [  HALF_W:0] cyc_lo_r;
  logic [HALF_W-1:0] ent_hi_r;
  logic [HALF_W-1:0] ent_hi_dec_r;
  logic [HALF_W-1:0] cyc_hi_r;
  logic [HALF_W-1:0] cyc_hi_dec_r;
  logic [HALF_W-1:0] now_hi_r;
  logic [  HALF_W:0] chg_lo_r;
  logic [HALF_W-1:0] chg_hi_r;
  logic [HALF_W-1:0] chg_hi_dec_r;
  logic              ent_vld_1_r;
  logic              cyc_vld_1_r;
  logic              swap_1_r;
  logic              chg_on_1_r;
  logic              chg_now_1_r;
  logic              idle_1_r;
  logic              settle_1_r;
  logic [       2:0] settle_r;

  // The time is registered first, so no subtract hangs off the input.
  logic [TIME_W-1:0] now_r;

  // The edge of a new entry is known a few cycles after the entry starts.
  // Until then the entry is not taken for the last one of the cycle, which
  // keeps the closed entries that may follow it in view. A cycle end that
  // turns into the swap can extend the cycle, and the current entry is then
  // set up again against the longer cycle, so it settles in the same way.
  logic              swap_rise;

  assign swap_rise = i_cycle_end_swap && !swap_1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
    end else if (i_entry_start || swap_rise) begin
      settle_r <= 3'd6;
    end else if (settle_r != '0) begin
      settle_r <= settle_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    now_r        <= i_time_ns;
    ent_lo_r     <= {1'b0, i_entry_end[HALF_W-1:0]} - {1'b0, now_r[HALF_W-1:0]};
    cyc_lo_r     <= {1'b0, i_cycle_end[HALF_W-1:0]} - {1'b0, now_r[HALF_W-1:0]};
    ent_hi_r     <= i_entry_end[TIME_W-1:HALF_W];
    ent_hi_dec_r <= decrement(i_entry_end[TIME_W-1:HALF_W]);
    cyc_hi_r     <= i_cycle_end[TIME_W-1:HALF_W];
    cyc_hi_dec_r <= decrement(i_cycle_end[TIME_W-1:HALF_W]);
    now_hi_r     <= now_r[TIME_W-1:HALF_W];
    chg_lo_r     <= {1'b0, i_change_time[HALF_W-1:0]} - {1'b0, now_r[HALF_W-1:0]};
    chg_hi_r     <= i_change_time[TIME_W-1:HALF_W];
    chg_hi_dec_r <= decrement(i_change_time[TIME_W-1:HALF_W]);
    ent_vld_1_r  <= i_entry_end_valid;
    cyc_vld_1_r  <= i_cycle_end_valid;
    swap_1_r     <= i_cycle_end_swap;
    chg_on_1_r   <= i_change_valid || i_computing;
    chg_now_1_r  <= !i_change_valid;
    idle_1_r     <= !i_running && !i_cycle_end_valid;
    settle_1_r   <= i_entry_start || swap_rise || (settle_r != '0);
  end

  // --------------------------------------------------------------------------
  // Stage 2: saturated distances in ns
  // --------------------------------------------------------------------------
  // The high halves are compared rather than subtracted. Their difference
  // less the borrow of the low half is negative when the edge half is below
  // the time half, or equal to it with a borrow, and it is 0 when the edge
  // half equals the time half, or the time half plus one with a borrow.
  function automatic logic [DIST_W-1:0] saturate(
      input logic [HALF_W:0] lo, input logic [HALF_W-1:0] edge_hi,
      input logic [HALF_W-1:0] edge_hi_dec, input logic [HALF_W-1:0] now_hi);
    logic hi_eq;
    hi_eq = (edge_hi == now_hi);
    if (edge_hi < now_hi || (hi_eq && lo[HALF_W])) begin
      return '0;
    end else if (!(lo[HALF_W] ? (edge_hi_dec == now_hi) : hi_eq) || lo[HALF_W-1:DIST_W] != '0) begin
      return DIST_MAX;
    end
    return lo[DIST_W-1:0];
  endfunction

  logic [     DIST_W-1:0]            ent_dist_r;
  logic [     DIST_W-1:0]            cyc_dist_r;
  logic                              ent_vld_2_r;
  logic                              cyc_vld_2_r;
  logic [     DIST_W-1:0]            chg_dist_r;
  logic                              idle_2_r;
  logic                              settle_2_r;
  logic                              chg_on_2_r;

  // The open time after the entry and the lead of the list are registered
  // here, one cycle behind the distances, because the bank select fans out
  // to every bit of the row. The settling of the port covers the extra cycle.
  logic [NUM_CLASSES-1:0][SAT_W-1:0] after_2_r;
  logic [NUM_CLASSES-1:0][SAT_W-1:0] lead_2_r;
  logic [NUM_CLASSES-1:0][SAT_W-1:0] new_lead_2_r;

  // While a change is pending, the cycle that ends next may be extended up
  // to the change time, and it then runs the entries that begin past its
  // nominal end. At a cycle end that is not the swap, the open time after the
  // last entry of the cycle stands in for the lead. It equals the lead unless
  // one of those entries closes the gate, and it is 0 then.
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      after_2_r[c] <= after_row[c*SAT_W+:SAT_W];
      if (swap_1_r) begin
        lead_2_r[c] <= i_admin_lead_open[c];
      end else if (chg_on_1_r && !ent_vld_1_r) begin
        lead_2_r[c] <= after_row[c*SAT_W+:SAT_W];
      end else begin
        lead_2_r[c] <= i_oper_lead_open[c];
      end
      new_lead_2_r[c] <= i_admin_lead_open[c];
    end
  end

  // A change whose time is still being computed is taken to happen at once.
  always_ff @(posedge i_clk) begin
    ent_dist_r  <= saturate(ent_lo_r, ent_hi_r, ent_hi_dec_r, now_hi_r);
    cyc_dist_r  <= saturate(cyc_lo_r, cyc_hi_r, cyc_hi_dec_r, now_hi_r);
    chg_dist_r  <= chg_now_1_r ? '0 : saturate(chg_lo_r, chg_hi_r, chg_hi_dec_r, now_hi_r);
    ent_vld_2_r <= ent_vld_1_r;
    cyc_vld_2_r <= cyc_vld_1_r;
    idle_2_r    <= idle_1_r;
    settle_2_r  <= settle_1_r;
    chg_on_2_r  <= chg_on_1_r;
  end

  // --------------------------------------------------------------------------
  // Stage 3: open time left per class
  // --------------------------------------------------------------------------
  // The time left runs to the next entry edge and on through the open time
  // after it, or to the cycle end and on through the lead after it. A pending
  // change caps it at the change time plus the open time at the start of the
  // new list, whichever cycle the change time lies in.
  logic [NUM_CLASSES-1:0][REM_W-1:0] left_r;
  logic                              chg_on_3_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic [REM_W-1:0] via_entry;
      logic [REM_W-1:0] via_cycle;
      logic [REM_W-1:0] via_change;
      logic [  REM_W:0] change_below_entry;
      logic [  REM_W:0] change_below_cycle;
      logic             by_entry;
      logic             by_cycle;
      via_entry = REM_W'(ent_dist_r) + REM_W'(after_2_r[c]);
      via_cycle = REM_W'(cyc_dist_r) + REM_W'(lead_2_r[c]);
      via_change = REM_W'(chg_dist_r) + REM_W'(new_lead_2_r[c]);
      // sums of four terms, so the choice does not wait for the sums above
      change_below_entry = (REM_W + 1)'(chg_dist_r) + (REM_W + 1)'(new_lead_2_r[c])
                         - (REM_W + 1)'(ent_dist_r) - (REM_W + 1)'(after_2_r[c]);
      change_below_cycle = (REM_W + 1)'(chg_dist_r) + (REM_W + 1)'(new_lead_2_r[c])
                         - (REM_W + 1)'(cyc_dist_r) - (REM_W + 1)'(lead_2_r[c]);
      by_entry = ent_vld_2_r && (!cyc_vld_2_r || ent_dist_r < cyc_dist_r);
      by_cycle = cyc_vld_2_r && !settle_2_r;
      if (idle_2_r) begin
        left_r[c] <= chg_on_2_r ? via_change : '1;
      end else if (by_entry) begin
        left_r[c] <= (chg_on_2_r && change_below_entry[REM_W]) ? via_change : via_entry;
      end else if (by_cycle) begin
        left_r[c] <= (chg_on_2_r && change_below_cycle[REM_W]) ? via_change : via_cycle;
      end else begin
        left_r[c] <= '0;
      end
    end
    chg_on_3_r <= chg_on_2_r;
  end

  // --------------------------------------------------------------------------
  // Stage 4: scale to wire units and compare
  // --------------------------------------------------------------------------
  // The occupancy comes straight from a register of the channel, so its
  // stage only picks the largest base. The sum of base, wire time and
  // margin is folded into the compare of the last stage by one carry-save
  // row: left >= base + wire is left + ~base + ~wire + 2 reaching 2^(CMP_W+1),
  // that is the top bit of the carry row and the carry out of both rows.
  localparam int unsigned CMP_W = UNITS_W + 2;

  logic [NUM_CLASSES-1:0][UNITS_W-1:0] left_units_r;
  logic [NUM_CLASSES-1:0][UNITS_W-1:0] wire_margin_r;
  logic [      OCC_W-1:0]              base_express_r;
  logic [      OCC_W-1:0]              base_preempt_r;
  logic [NUM_CLASSES-1:0]              express_r;
  logic                                chg_on_4_r;
  logic                                chg_unseen;
  logic                                preempt_over_express;
  logic                                express_over_start;
  logic                                preempt_over_start;

  assign preempt_over_express = i_occ_preempt > i_occ_express;
  assign express_over_start   = i_occ_express > i_start_units;
  assign preempt_over_start   = i_occ_preempt > i_start_units;

  always_ff @(posedge i_clk) begin
    express_r      <= i_express;
    chg_on_4_r     <= chg_on_3_r;
    base_express_r <= express_over_start ? i_occ_express : i_start_units;
    if (preempt_over_express) begin
      base_preempt_r <= preempt_over_start ? i_occ_preempt : i_start_units;
    end else begin
      base_preempt_r <= express_over_start ? i_occ_express : i_start_units;
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      left_units_r[c]  <= (UNITS_W'(left_r[c]) << 6) - (UNITS_W'(left_r[c]) << 2);
      wire_margin_r[c] <= UNITS_W'(i_wire_units[c]) + UNITS_W'(MARGIN);
    end
  end

  function automatic logic fits(input logic [UNITS_W-1:0] left, input logic [OCC_W-1:0] base,
                                input logic [UNITS_W-1:0] wire_time);
    logic [CMP_W-1:0] left_term;
    logic [CMP_W-1:0] base_term;
    logic [CMP_W-1:0] wire_term;
    logic [CMP_W-1:0] sum_bits;
    logic [  CMP_W:0] carry_bits;
    logic [CMP_W-1:0] generate_bits;
    logic [CMP_W-1:0] propagate_bits;
    left_term = CMP_W'(left);
    base_term = ~CMP_W'(base);
    wire_term = ~CMP_W'(wire_time);
    sum_bits = left_term ^ base_term ^ wire_term;
    carry_bits = {
      (left_term & base_term) | (left_term & wire_term) | (base_term & wire_term), 1'b1
    };

    // carry out of the two rows plus one, by a prefix network
    generate_bits = sum_bits & carry_bits[CMP_W-1:0];
    propagate_bits = sum_bits | carry_bits[CMP_W-1:0];
    for (int span = 1; span < CMP_W; span *= 2) begin
      for (int i = CMP_W - 1; i >= span; i--) begin
        generate_bits[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-span]);
        propagate_bits[i] = propagate_bits[i] & propagate_bits[i-span];
      end
    end
    return carry_bits[CMP_W] && (generate_bits[CMP_W-1] || propagate_bits[CMP_W-1]);
  endfunction

  // An approved change reaches the compare four cycles after it shows. No
  // frame is allowed in between, because the open time in flight does not
  // yet know of the change.
  assign chg_unseen = (i_change_valid || i_computing) && !chg_on_4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_guard_ok <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        o_guard_ok[c] <= !i_gate_enable ||
            (!chg_unseen && fits(left_units_r[c], express_r[c] ? base_express_r : base_preempt_r,
                                 wire_margin_r[c]));
      end
    end
  end

`ifndef SYNTHESIS
  a_swap_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap |=> !i_swap);
  a_change_one_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_change_valid && i_computing));
  a_swap_with_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                    i_cycle_end_valid && i_cycle_end_swap |-> i_change_valid);
`endif

endmodule
