// ============================================================================
// rbt_sched_chan.sv : strict priority dequeue and wire occupancy
// ============================================================================
module rbt_sched_chan
  import rbt_pkg::*;
#(
    parameter int unsigned OCC_W = 24,
    parameter int unsigned AHEAD = 3000
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic [NUM_CLASSES-1:0]            i_eligible,
    input  logic [NUM_CLASSES-1:0]            i_blocking,
    input  logic [NUM_CLASSES-1:0][OCC_W-1:0] i_wire_units,
    input  logic [      OCC_W-1:0]            i_start_units,
    input  logic                              i_rd_busy,
    input  logic                              i_tx_done,
    output logic                              o_deq_valid,
    output logic [    CLASS_W-1:0]            o_deq_class,
    output logic [      OCC_W-1:0]            o_deq_units,
    output logic [      OCC_W-1:0]            o_deq_wait,
    output logic [      OCC_W-1:0]            o_occupancy,
    output logic                              o_idle
);

  // One core cycle is 125 units of 1/60 ns.
  localparam logic [OCC_W-1:0] CYCLE_UNITS = OCC_W'(125);
  localparam int unsigned OUT_W = 4;

  logic               deq_r;
  logic               deq_nxt;
  logic [CLASS_W-1:0] class_r;
  logic [CLASS_W-1:0] class_nxt;
  logic [  OCC_W-1:0] units_r;
  logic [  OCC_W-1:0] units_nxt;
  logic [  OCC_W-1:0] occ_r;
  logic [  OCC_W-1:0] occ_nxt;
  logic [  OCC_W-1:0] occ_base;
  logic [  OUT_W-1:0] out_r;
  logic [  OUT_W-1:0] out_nxt;

  // --------------------------------------------------------------------------
  // Selection
  // --------------------------------------------------------------------------
  // A dequeue is issued only while the reader is free and no dequeue went out
  // in the previous cycle, because the reader raises busy one cycle late. A
  // higher class whose head is still being checked holds back lower ones.
  // The next frame is taken only when the wire is about to run dry, so that
  // a later frame of a higher class is not stuck behind a run of lower ones.
  always_comb begin
    deq_nxt   = 1'b0;
    class_nxt = class_r;
    units_nxt = units_r;
    if (!i_rd_busy && !deq_r && occ_r <= i_start_units + OCC_W'(AHEAD)) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (i_eligible[c]) begin
          deq_nxt   = 1'b1;
          class_nxt = CLASS_W'(c);
          units_nxt = i_wire_units[c];
        end else if (i_blocking[c]) begin
          deq_nxt = 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Wire occupancy
  // --------------------------------------------------------------------------
  // A frame dequeued to an idle wire starts after the read and edit latency.
  always_comb begin
    occ_base = (occ_r > i_start_units) ? occ_r : i_start_units;
    if (deq_r) begin
      occ_nxt = occ_base + units_r - CYCLE_UNITS;
    end else if (occ_r > CYCLE_UNITS) begin
      occ_nxt = occ_r - CYCLE_UNITS;
    end else begin
      occ_nxt = '0;
    end
    out_nxt = out_r + OUT_W'(deq_r) - OUT_W'(i_tx_done);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deq_r   <= 1'b0;
      class_r <= '0;
      units_r <= '0;
      occ_r   <= '0;
      out_r   <= '0;
    end else begin
      deq_r   <= deq_nxt;
      class_r <= class_nxt;
      units_r <= units_nxt;
      occ_r   <= occ_nxt;
      out_r   <= out_nxt;
    end
  end

  assign o_deq_valid = deq_r;
  assign o_deq_class = class_r;
  assign o_deq_units = units_r;
  assign o_deq_wait  = occ_base;
  assign o_occupancy = occ_r;
  assign o_idle      = (out_r == '0) && !deq_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_deq_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deq_r |-> !$past(i_rd_busy));
  a_deq_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deq_r |=> !deq_r);
  a_done_matched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tx_done |-> out_r != '0 || deq_r);
  a_out_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_r != '1);
`endif

endmodule
