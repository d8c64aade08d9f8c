// ============================================================================
// rbt_gcl_show.sv : gate list edge records shown on time
// ============================================================================
module rbt_gcl_show
  import rbt_pkg::*;
  import rbt_gcl_pkg::*;
#(
    parameter int unsigned PAYLOAD_W = 10,
    parameter int unsigned IDX_W     = 7,
    parameter int unsigned DEPTH     = 16,
    parameter int unsigned LANES     = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // raw time, the value sampled at this clock edge
    input logic [TIME_W-1:0] i_time_ns,

    // records of the engine, in time order from lane 0
    input logic [LANES-1:0]                 i_rec_valid,
    input logic [LANES-1:0][   KIND_W-1:0] i_rec_kind,
    input logic [LANES-1:0][   TIME_W-1:0] i_rec_edge,
    input logic [LANES-1:0][PAYLOAD_W-1:0] i_rec_payload,
    input logic [LANES-1:0][    IDX_W-1:0] i_rec_idx,
    input logic                            i_found_lead_valid,
    input logic [     OP_W-1:0]            i_found_lead,

    // records dropped, by a restart of the engine or an undone change
    input logic i_flush,
    input logic i_restart,
    input logic i_swap_made,

    // engine edges, which belong to the entry shown while no record waits
    input logic              i_entry_end_valid,
    input logic [TIME_W-1:0] i_entry_end,
    input logic              i_cycle_end_valid,
    input logic [TIME_W-1:0] i_cycle_end,
    input logic              i_cycle_end_swap,

    // state shown
    output logic                 o_idle,
    output logic                 o_restarting,
    output logic [PAYLOAD_W-1:0] o_payload,
    output logic [    IDX_W-1:0] o_entry_idx,
    output logic                 o_entry_start,
    output logic                 o_lead_valid,
    output logic [     OP_W-1:0] o_lead_operation,
    output logic                 o_swap,
    output logic                 o_swap_waiting,
    output logic                 o_swap_taken,

    // edges of the entry and cycle shown, one cycle behind the queue
    output logic              o_entry_end_valid,
    output logic [TIME_W-1:0] o_entry_end,
    output logic              o_cycle_end_valid,
    output logic [TIME_W-1:0] o_cycle_end,
    output logic              o_cycle_end_swap
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------
  logic [DEPTH-1:0]                valid_r;
  logic [DEPTH-1:0]                valid_nxt;
  logic [DEPTH-1:0][   KIND_W-1:0] kind_r;
  logic [DEPTH-1:0][   TIME_W-1:0] edge_r;
  logic [DEPTH-1:0][PAYLOAD_W-1:0] payload_r;
  logic [DEPTH-1:0][    IDX_W-1:0] idx_r;
  logic                            found_lead_valid_r;
  logic [     OP_W-1:0]            found_lead_r;
  logic [    PTR_W-1:0]            rd_r;
  logic [    PTR_W-1:0]            rd_nxt;
  logic [    PTR_W-1:0]            wr_r;
  logic [    PTR_W-1:0]            wr_nxt;
  logic [DEPTH-1:0]                written;
  logic [DEPTH-1:0]                written_r;

  logic [DEPTH-1:0]                hi_gt_r;
  logic [DEPTH-1:0]                hi_eq_r;
  logic [DEPTH-1:0]                lo_ge_r;
  logic [DEPTH-1:0]                reached;

  logic [DEPTH-1:0]                taken;
  logic [DEPTH-1:0]                last;
  logic                            any_taken;
  logic [CNT_W-1:0]                num_taken;
  logic [CNT_W-1:0]                num_pushed;
  logic [PAYLOAD_W-1:0]            last_payload;
  logic [IDX_W-1:0]                last_idx;
  logic                            starts;
  logic                            swaps;
  logic                            opens;
  logic                            lead_valid;
  logic [OP_W-1:0]                 lead_op;
  logic                            swap_waiting;

  logic                            idle_r;
  logic                            restart_r;
  logic [PAYLOAD_W-1:0]            shown_payload_r;
  logic [IDX_W-1:0]                shown_idx_r;
  logic                            entry_start_r;
  logic                            lead_valid_r;
  logic [OP_W-1:0]                 lead_op_r;
  logic                            swap_r;

  logic                            head_valid;
  logic [PTR_W-1:0]                head;
  logic                            cycle_found;
  logic [PTR_W-1:0]                cycle_slot;
  logic                            ent_vld_r;
  logic [TIME_W-1:0]               ent_edge_r;
  logic                            cyc_vld_r;
  logic [TIME_W-1:0]               cyc_edge_r;
  logic                            cyc_swap_r;

  // --------------------------------------------------------------------------
  // Edge compare, split over two cycles
  // --------------------------------------------------------------------------
  // Every slot is compared each cycle. A slot written at this edge was
  // compared with its old record, so its result waits a cycle.
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < DEPTH; p++) begin
      hi_gt_r[p] <= i_time_ns[TIME_W-1:HALF_W] > edge_r[p][TIME_W-1:HALF_W];
      hi_eq_r[p] <= i_time_ns[TIME_W-1:HALF_W] == edge_r[p][TIME_W-1:HALF_W];
      lo_ge_r[p] <= i_time_ns[HALF_W-1:0] >= edge_r[p][HALF_W-1:0];
    end
  end

  // A found entry is shown at once, because the port is closed until its
  // target comes.
  always_comb begin
    for (int p = 0; p < DEPTH; p++) begin
      reached[p] = valid_r[p] && ((kind_r[p] == KIND_FOUND)
                                  || (!written_r[p] && (hi_gt_r[p] || (hi_eq_r[p] && lo_ge_r[p]))));
    end
  end

  // --------------------------------------------------------------------------
  // Records taken this cycle
  // --------------------------------------------------------------------------
  // Every record at the head whose edge the sample has reached is taken. The
  // last one is shown, and the hold operations of the others come first as
  // the lead, so that only their net value reaches the port.
  always_comb begin
    logic run;
    run          = 1'b1;
    taken        = '0;
    last         = '0;
    num_taken    = '0;
    last_payload = shown_payload_r;
    last_idx     = shown_idx_r;
    starts       = 1'b0;
    swaps        = 1'b0;
    opens        = 1'b0;
    lead_valid   = 1'b0;
    lead_op      = OP_W'(0);
    for (int j = 0; j < DEPTH; j++) begin
      logic [PTR_W-1:0] p;
      p = rd_r + PTR_W'(j);
      run = run && reached[p];
      if (run) begin
        taken[p] = 1'b1;
        num_taken = num_taken + 1'b1;
      end
    end
    for (int j = 0; j < DEPTH; j++) begin
      logic [PTR_W-1:0] p;
      logic [PTR_W-1:0] q;
      p = rd_r + PTR_W'(j);
      q = p + 1'b1;
      last[p] = taken[p] && !taken[q];
      if (j == DEPTH - 1) begin
        last[p] = taken[p];
      end
    end
    for (int j = 0; j < DEPTH; j++) begin
      logic [PTR_W-1:0] p;
      p = rd_r + PTR_W'(j);
      if (taken[p]) begin
        if (kind_r[p] == KIND_FOUND && found_lead_valid_r) begin
          lead_valid = 1'b1;
          lead_op    = found_lead_r;
        end
        if (!last[p] && kind_r[p] != KIND_OPEN
            && moves_hold(payload_r[p][PAYLOAD_W-1-:OP_W])) begin
          lead_valid = 1'b1;
          lead_op    = payload_r[p][PAYLOAD_W-1-:OP_W];
        end
        if (kind_r[p] != KIND_OPEN) begin
          starts = 1'b1;
        end
        if (kind_r[p] == KIND_SWAP) begin
          swaps = 1'b1;
        end
        if (kind_r[p] == KIND_OPEN) begin
          opens = 1'b1;
        end
      end
      if (last[p]) begin
        last_payload = payload_r[p];
        last_idx     = idx_r[p];
      end
    end
    any_taken = |taken;
  end

  always_comb begin
    swap_waiting = 1'b0;
    for (int p = 0; p < DEPTH; p++) begin
      swap_waiting = swap_waiting || (valid_r[p] && kind_r[p] == KIND_SWAP);
    end
  end

  // --------------------------------------------------------------------------
  // Queue
  // --------------------------------------------------------------------------
  // A restart drops every record, including those of its own cycle.
  always_comb begin
    valid_nxt  = valid_r & ~taken;
    written    = '0;
    num_pushed = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_rec_valid[lane]) begin
        num_pushed = num_pushed + 1'b1;
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      logic [PTR_W-1:0] p;
      p = wr_r + PTR_W'(lane);
      if (i_rec_valid[lane] && !i_flush) begin
        written[p]   = 1'b1;
        valid_nxt[p] = 1'b1;
      end
    end
    rd_nxt = rd_r + PTR_W'(num_taken);
    wr_nxt = wr_r + PTR_W'(num_pushed);
    if (i_flush) begin
      valid_nxt = '0;
      rd_nxt    = wr_r;
      wr_nxt    = wr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      rd_r      <= '0;
      wr_r      <= '0;
      written_r <= '0;
    end else begin
      valid_r   <= valid_nxt;
      rd_r      <= rd_nxt;
      wr_r      <= wr_nxt;
      written_r <= written;
    end
  end

  // Datapath registers need no reset: every use is qualified by a valid bit.
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [PTR_W-1:0] p;
      p = wr_r + PTR_W'(lane);
      if (i_rec_valid[lane]) begin
        kind_r[p]    <= i_rec_kind[lane];
        edge_r[p]    <= i_rec_edge[lane];
        payload_r[p] <= i_rec_payload[lane];
        idx_r[p]     <= i_rec_idx[lane];
      end
    end
    if (i_rec_valid[0] && i_rec_kind[0] == KIND_FOUND) begin
      found_lead_valid_r <= i_found_lead_valid;
      found_lead_r       <= i_found_lead;
    end
  end

  // --------------------------------------------------------------------------
  // State shown
  // --------------------------------------------------------------------------
  // After a restart the port stays closed until the record of its target is
  // taken. A change made with the restart is given at once, because its
  // record is dropped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r        <= 1'b1;
      restart_r     <= 1'b0;
      entry_start_r <= 1'b0;
      lead_valid_r  <= 1'b0;
      swap_r        <= 1'b0;
    end else if (i_flush) begin
      if (i_restart) begin
        idle_r    <= 1'b0;
        restart_r <= 1'b1;
      end
      entry_start_r <= 1'b0;
      lead_valid_r  <= 1'b0;
      swap_r        <= i_swap_made;
    end else begin
      if (swaps) begin
        idle_r <= 1'b0;
      end
      if (opens) begin
        restart_r <= 1'b0;
      end
      entry_start_r <= starts;
      lead_valid_r  <= lead_valid;
      swap_r        <= swaps;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shown_payload_r <= '0;
      shown_idx_r     <= '0;
    end else if (any_taken && !i_flush) begin
      shown_payload_r <= last_payload;
      shown_idx_r     <= last_idx;
    end
  end

  always_ff @(posedge i_clk) begin
    lead_op_r <= lead_op;
  end

  // --------------------------------------------------------------------------
  // Edges of the entry and cycle shown
  // --------------------------------------------------------------------------
  // The first record ends the entry shown, and the first cycle start or
  // change ends its cycle. Both are unknown for the cycle after records are
  // taken, which the guard band treats as no open time.
  always_comb begin
    head_valid  = 1'b0;
    head        = rd_r;
    cycle_found = 1'b0;
    cycle_slot  = rd_r;
    head_valid  = valid_r[rd_r];
    for (int j = DEPTH - 1; j >= 0; j--) begin
      logic [PTR_W-1:0] p;
      p = rd_r + PTR_W'(j);
      if (valid_r[p] && (kind_r[p] == KIND_CYCLE || kind_r[p] == KIND_SWAP)) begin
        cycle_found = 1'b1;
        cycle_slot  = p;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ent_vld_r  <= 1'b0;
      cyc_vld_r  <= 1'b0;
      cyc_swap_r <= 1'b0;
    end else if (any_taken || i_flush) begin
      ent_vld_r  <= 1'b0;
      cyc_vld_r  <= 1'b0;
      cyc_swap_r <= 1'b0;
    end else begin
      ent_vld_r  <= head_valid ? (kind_r[head] == KIND_ENTRY) : i_entry_end_valid;
      cyc_vld_r  <= cycle_found || i_cycle_end_valid;
      cyc_swap_r <= cycle_found ? (kind_r[cycle_slot] == KIND_SWAP) : i_cycle_end_swap;
    end
  end

  always_ff @(posedge i_clk) begin
    ent_edge_r <= head_valid ? edge_r[head] : i_entry_end;
    cyc_edge_r <= cycle_found ? edge_r[cycle_slot] : i_cycle_end;
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign o_idle            = idle_r;
  assign o_restarting      = restart_r;
  assign o_payload         = shown_payload_r;
  assign o_entry_idx       = shown_idx_r;
  assign o_entry_start     = entry_start_r;
  assign o_lead_valid      = lead_valid_r;
  assign o_lead_operation  = lead_op_r;
  assign o_swap            = swap_r;
  assign o_swap_waiting    = swap_waiting;
  assign o_swap_taken      = swaps;
  assign o_entry_end_valid = ent_vld_r;
  assign o_entry_end       = ent_edge_r;
  assign o_cycle_end_valid = cyc_vld_r;
  assign o_cycle_end       = cyc_edge_r;
  assign o_cycle_end_swap  = cyc_swap_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [CNT_W-1:0] count;
  always_comb begin
    count = '0;
    for (int p = 0; p < DEPTH; p++) begin
      count = count + CNT_W'(valid_r[p]);
    end
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_flush |-> 32'(count) - 32'(num_taken) + 32'(num_pushed) <= DEPTH);
  a_lanes_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rec_valid != 3'b010 && i_rec_valid != 3'b100 && i_rec_valid != 3'b110
                   && i_rec_valid != 3'b101);
  a_found_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rec_valid[0] && i_rec_kind[0] == KIND_FOUND |-> i_rec_valid[2:1] == '0);
  a_found_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rec_valid[0] && i_rec_kind[0] == KIND_FOUND |-> valid_r == '0);
  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   PTR_W'(wr_r - rd_r) == PTR_W'(count));
  a_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   count == '0 || valid_r[rd_r]);
  a_flush_with_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_restart || i_swap_made) |-> i_flush);
  a_lead_with_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lead_valid_r |-> entry_start_r);
  a_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rec_valid[1] |-> i_rec_edge[0] <= i_rec_edge[1] || i_rec_kind[0] == KIND_FOUND);
`endif

endmodule
