// ============================================================================
// rbt_sched_chan.sv : strict priority dequeue and wire occupancy
// ============================================================================
module rbt_sched_chan
  import rbt_pkg::*;
  import rbt_gcl_pkg::*;
#(
    parameter int unsigned OCC_W = 24,
    parameter int unsigned AHEAD = 3000
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic [NUM_CLASSES-1:0]            i_eligible,
    input  logic [NUM_CLASSES-1:0]            i_blocking,
    input  logic [NUM_CLASSES-1:0]            i_discard,
    input  logic [NUM_CLASSES-1:0][OCC_W-1:0] i_wire_units,
    input  logic [      OCC_W-1:0]            i_start_units,
    input  logic                              i_rd_busy,
    input  logic                              i_tx_done,
    output logic                              o_deq_valid,
    output logic                              o_deq_discard,
    output logic                              o_deq_send,
    output logic [    CLASS_W-1:0]            o_deq_class,
    output logic [      OCC_W-1:0]            o_deq_units,
    output logic [      OCC_W-1:0]            o_deq_wait,
    output logic [      OCC_W-1:0]            o_occupancy,
    output logic                              o_idle,

    // cut-through copy: head kind at the dequeue, true wire time, first
    // word, and the copy discarded without a beat
    input logic             i_deq_cut,
    input logic             i_true_valid,
    input logic [OCC_W-1:0] i_true_units,
    input logic             i_started,
    input logic             i_dropped
);

  // One core cycle is 125 units of 1/60 ns.
  localparam logic [OCC_W-1:0] CYCLE_UNITS = OCC_W'(125);
  localparam int unsigned OUT_W = 4;

  logic               deq_r;
  logic               deq_nxt;
  logic               discard_r;
  logic               discard_nxt;
  logic               send_r;
  logic               take;
  logic               send_ok;
  logic [CLASS_W-1:0] class_r;
  logic [CLASS_W-1:0] class_nxt;
  logic [  OCC_W-1:0] units_r;
  logic [  OCC_W-1:0] units_nxt;
  logic [  OCC_W-1:0] occ_r;
  logic [  OCC_W-1:0] occ_nxt;
  logic [  OCC_W-1:0] occ_base;
  logic               occ_low;
  logic [  OUT_W-1:0] out_r;
  logic [  OUT_W-1:0] out_nxt;

  logic               cut_open_r;
  logic               cut_wait_r;
  logic [  OCC_W-1:0] cut_units_r;
  logic [  OCC_W-1:0] floor_r;
  logic               corr_valid_r;
  logic [  OCC_W-1:0] corr_r;
  logic [  OCC_W-1:0] corr_cycle_r;
  logic [  OCC_W-1:0] charge_floor_r;
  logic               shorter;
  logic               base_start;
  logic [  OCC_W-1:0] deq_row;
  logic [  OCC_W-2:0] deq_major;
  logic [  OCC_W-1:0] deq_carry;
  logic [  OCC_W-1:0] deq_occ;
  logic [  OCC_W-1:0] start_occ;
  logic               use_corr;
  logic               corr_over;
  logic               cycle_over;
  logic [  OCC_W-1:0] corr_left;
  logic [  OCC_W-1:0] cycle_left;
  logic               below_floor;
  logic [  OCC_W-1:0] one_left;

  assign occ_low = (occ_r <= i_start_units + OCC_W'(AHEAD));

  // --------------------------------------------------------------------------
  // Selection
  // --------------------------------------------------------------------------
  // A dequeue is issued only while the reader is free and no dequeue went out
  // in the previous cycle, because the reader raises busy one cycle late. A
  // higher class whose head is still being checked holds back lower ones.
  // The next frame is taken only when the wire is about to run dry, so that
  // a later frame of a higher class is not stuck behind a run of lower ones.
  // A cut-through copy that has not passed its first word holds the channel,
  // because the occupancy only bounds the wire once the copy has started.
  //
  // A head to be discarded keeps its place in the priority order and holds
  // back the lower classes, but it takes no wire time, so it does not wait
  // for the occupancy. An eligible class that cannot be sent yet still holds
  // back a lower discard.
  assign take    = !i_rd_busy && !deq_r;
  assign send_ok = !cut_wait_r && occ_low;

  always_comb begin
    deq_nxt     = 1'b0;
    discard_nxt = 1'b0;
    class_nxt   = class_r;
    units_nxt   = units_r;
    if (take) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (i_eligible[c] && send_ok) begin
          deq_nxt     = 1'b1;
          discard_nxt = 1'b0;
          class_nxt   = CLASS_W'(c);
          units_nxt   = i_wire_units[c];
        end else if (i_discard[c]) begin
          deq_nxt     = 1'b1;
          discard_nxt = 1'b1;
          class_nxt   = CLASS_W'(c);
        end else if (i_eligible[c] || i_blocking[c]) begin
          deq_nxt     = 1'b0;
          discard_nxt = 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Cut-through charge
  // --------------------------------------------------------------------------
  // A cut-through copy is charged at its class limit. Its true wire time
  // replaces the charge once the frame has ended, and until the copy starts
  // the occupancy does not fall below it.
  assign shorter = i_true_valid && cut_open_r && (i_true_units < cut_units_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_open_r     <= 1'b0;
      cut_wait_r     <= 1'b0;
      cut_units_r    <= '0;
      floor_r        <= '0;
      corr_valid_r   <= 1'b0;
      corr_r         <= '0;
      corr_cycle_r   <= '0;
      charge_floor_r <= '0;
    end else begin
      if (send_r && i_deq_cut) begin
        cut_open_r  <= 1'b1;
        cut_wait_r  <= 1'b1;
        cut_units_r <= units_r;
        floor_r     <= units_r + CYCLE_UNITS;
      end else begin
        if (i_true_valid) begin
          cut_open_r <= 1'b0;
        end
        if (shorter) begin
          cut_units_r <= i_true_units;
          floor_r     <= i_true_units + CYCLE_UNITS;
        end
        if (i_started) begin
          cut_wait_r <= 1'b0;
        end
      end

      if (shorter) begin
        corr_valid_r   <= 1'b1;
        corr_r         <= cut_units_r - i_true_units;
        corr_cycle_r   <= floor_r - i_true_units;
        charge_floor_r <= floor_r;
      end else if (!send_r) begin
        corr_valid_r <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Wire occupancy
  // --------------------------------------------------------------------------
  // A frame dequeued to an idle wire starts after the read and edit latency.
  // A discarded head leaves the occupancy and the frame count as they are.
  // A cut-through copy that the reader drops before its first beat gets no
  // transmit done, so the drop pulse ends it in the frame count instead. Its
  // charge stays in the occupancy.
  // A correction waits out a dequeue cycle. It skips that cycle's decrement
  // only where the decrement would take the occupancy below a copy that has
  // not started, so that a run of corrections does not drift.
  //
  // Every sum and compare of the occupancy is formed beside the others from
  // registers, and only the choice between them depends on the state. The
  // dequeue sum is formed from the occupancy and from the start latency side
  // by side, the first through one carry-save row, and the larger base picks.
  assign base_start = !fast_less(SUM_W'(i_start_units), SUM_W'(occ_r));
  assign occ_base = base_start ? i_start_units : occ_r;
  assign deq_row = occ_r ^ units_r ^ ~CYCLE_UNITS;
  assign deq_major  = (occ_r[OCC_W-2:0] & units_r[OCC_W-2:0])
                    | ((occ_r[OCC_W-2:0] | units_r[OCC_W-2:0]) & ~CYCLE_UNITS[OCC_W-2:0]);
  assign deq_carry = {deq_major, 1'b1};
  assign deq_occ = base_start ? start_occ : OCC_W'(fast_sum(
      SUM_W'(deq_row), SUM_W'(deq_carry), 1'b0
  ));
  assign start_occ = i_start_units + units_r - CYCLE_UNITS;
  assign use_corr = cut_wait_r && fast_less(SUM_W'(occ_r), SUM_W'(charge_floor_r));
  assign corr_over = fast_less(SUM_W'(corr_r), SUM_W'(occ_r));
  assign cycle_over = fast_less(SUM_W'(corr_cycle_r), SUM_W'(occ_r));
  assign corr_left = OCC_W'(fast_diff(SUM_W'(occ_r), SUM_W'(corr_r)));
  assign cycle_left = OCC_W'(fast_diff(SUM_W'(occ_r), SUM_W'(corr_cycle_r)));
  assign below_floor = cut_wait_r && fast_less(SUM_W'(occ_r), SUM_W'(floor_r));
  assign one_left = OCC_W'(fast_diff(SUM_W'(occ_r), SUM_W'(CYCLE_UNITS)));

  always_comb begin
    if (send_r) begin
      occ_nxt = deq_occ;
    end else if (corr_valid_r) begin
      if (use_corr) begin
        occ_nxt = corr_over ? corr_left : '0;
      end else begin
        occ_nxt = cycle_over ? cycle_left : '0;
      end
    end else if (below_floor) begin
      occ_nxt = occ_r;
    end else if (occ_r > CYCLE_UNITS) begin
      occ_nxt = one_left;
    end else begin
      occ_nxt = '0;
    end
    out_nxt = out_r + OUT_W'(send_r) - OUT_W'(i_tx_done) - OUT_W'(i_dropped);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deq_r     <= 1'b0;
      discard_r <= 1'b0;
      send_r    <= 1'b0;
      class_r   <= '0;
      units_r   <= '0;
      occ_r     <= '0;
      out_r     <= '0;
    end else begin
      deq_r     <= deq_nxt;
      discard_r <= discard_nxt;
      // Equal to deq_r && !discard_r, kept as its own register so that the
      // shapers and the occupancy take it without a gate in front.
      send_r    <= deq_nxt && !discard_nxt;
      class_r   <= class_nxt;
      units_r   <= units_nxt;
      occ_r     <= occ_nxt;
      out_r     <= out_nxt;
    end
  end

  assign o_deq_valid   = deq_r;
  assign o_deq_discard = discard_r;
  assign o_deq_send    = send_r;
  assign o_deq_class   = class_r;
  assign o_deq_units   = units_r;
  assign o_deq_wait    = occ_base;
  assign o_occupancy   = occ_r;
  assign o_idle        = (out_r == '0) && !deq_r && !cut_wait_r && occ_low;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_deq_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deq_r |-> !$past(i_rd_busy));
  a_deq_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deq_r |=> !deq_r);
  a_done_matched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tx_done |-> out_r != '0 || send_r);
  a_drop_matched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                       i_dropped |-> out_r > OUT_W'(i_tx_done));
  a_drop_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                       i_dropped |-> $past(i_started));
  a_send_or_discard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deq_r == (send_r || discard_r));
  a_discard_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(send_r && discard_r));
  a_out_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_r != '1);
  a_cut_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                       cut_wait_r && !corr_valid_r |-> occ_r >= cut_units_r);
  a_started_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_started |-> cut_wait_r);
`endif

endmodule
