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
    parameter int unsigned LANES     = 3,
    parameter int unsigned TAKE      = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // raw time, the value sampled at this clock edge
    input logic [TIME_W-1:0] i_time_ns,

    // records of the engine, in time order from lane 0
    input logic [LANES-1:0]                i_rec_valid,
    input logic [LANES-1:0][   KIND_W-1:0] i_rec_kind,
    input logic [LANES-1:0][   TIME_W-1:0] i_rec_edge,
    input logic [LANES-1:0][PAYLOAD_W-1:0] i_rec_payload,
    input logic [LANES-1:0][    IDX_W-1:0] i_rec_idx,
    input logic                            i_found_lead_valid,
    input logic [     OP_W-1:0]            i_found_lead,

    // change time, the edge of every change record
    input logic [   TIME_W-1:0]            i_change_time,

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
    output logic                 o_swap_due,

    // edges of the entry and cycle shown, one cycle behind the queue
    output logic              o_entry_end_valid,
    output logic [TIME_W-1:0] o_entry_end,
    output logic              o_cycle_end_valid,
    output logic [TIME_W-1:0] o_cycle_end,
    output logic              o_cycle_end_swap
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned TAKE_W = $clog2(TAKE + 1);
  localparam int unsigned ALL = DEPTH + LANES;

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------
  // Slot 0 is the head. The input stage holds the records of the last engine
  // event, which join the queue behind its last record in the next cycle.
  logic [LANES-1:0]                  in_valid_r;
  logic [LANES-1:0][   KIND_W-1:0]   in_kind_r;
  logic [LANES-1:0][   TIME_W-1:0]   in_edge_r;
  logic [LANES-1:0][PAYLOAD_W-1:0]   in_payload_r;
  logic [LANES-1:0][    IDX_W-1:0]   in_idx_r;
  logic                              found_lead_valid_r;
  logic [     OP_W-1:0]              found_lead_r;

  logic [DEPTH-1:0]                  valid_r;
  logic [DEPTH-1:0][   KIND_W-1:0]   kind_r;
  logic [DEPTH-1:0][   TIME_W-1:0]   edge_r;
  logic [DEPTH-1:0][PAYLOAD_W-1:0]   payload_r;
  logic [DEPTH-1:0][    IDX_W-1:0]   idx_r;
  logic [DEPTH-1:0]                  reached_r;
  logic [    CNT_W-1:0]              count_r;

  // queue and input stage as one list, in order
  logic [ALL-1:0]                    all_valid;
  logic [ALL-1:0][      KIND_W-1:0]  all_kind;
  logic [ALL-1:0][      TIME_W-1:0]  all_edge;
  logic [ALL-1:0][   PAYLOAD_W-1:0]  all_payload;
  logic [ALL-1:0][       IDX_W-1:0]  all_idx;
  logic [ALL-1:0]                    all_reached;

  // Records taken in a cycle leave the queue at the edge after the next, so
  // that the wide shift is selected by a register. Until then they stay at
  // the head and are skipped.
  logic [TAKE:0]                     gone_r;
  logic [DEPTH-1:0]                  gone_mask;
  logic [TAKE:0]                     lv_valid;
  logic [TAKE:0]                     lv_reached;
  logic [TAKE:0]                     win_valid_r;
  logic [TAKE:0]                     win_reached_r;
  logic [DEPTH-1:0]                  valid_sel;
  logic [DEPTH-1:0]                  reached_sel;
  logic [TAKE-1:0][   KIND_W-1:0]    lv_kind;
  logic [TAKE-1:0][PAYLOAD_W-1:0]    lv_payload;
  logic [TAKE-1:0][    IDX_W-1:0]    lv_idx;

  logic                              stage_take;
  logic [TAKE-1:0]                   taken;
  logic [TAKE-1:0]                   last;
  logic                              any_taken;
  logic [PAYLOAD_W-1:0]              last_payload;
  logic [IDX_W-1:0]                  last_idx;
  logic                              starts;
  logic                              swaps;
  logic                              opens;
  logic                              lead_valid;
  logic [OP_W-1:0]                   lead_op;
  logic                              swap_waiting;
  logic                              swap_due;
  logic                              swap_due_queue;
  logic                              swap_due_stage;
  logic                              change_reached_r;

  logic                              idle_r;
  logic                              restart_r;
  logic [PAYLOAD_W-1:0]              shown_payload_r;
  logic [IDX_W-1:0]                  shown_idx_r;
  logic                              entry_start_r;
  logic                              lead_valid_r;
  logic [OP_W-1:0]                   lead_op_r;
  logic                              swap_r;

  logic                              head_valid;
  logic [KIND_W-1:0]                 head_kind;
  logic [TIME_W-1:0]                 head_edge;
  logic                              cycle_found;
  logic                              cycle_swap;
  logic [TIME_W-1:0]                 cycle_edge;
  logic                              ent_vld_r;
  logic [TIME_W-1:0]                 ent_edge_r;
  logic                              cyc_vld_r;
  logic [TIME_W-1:0]                 cyc_edge_r;
  logic                              cyc_swap_r;

  // --------------------------------------------------------------------------
  // Edge compare, split over two cycles
  // --------------------------------------------------------------------------
  // Every slot and every input lane is compared with the sample of the next
  // edge, and the result moves with its record. A found entry is shown at
  // once, because the port stays closed until its target comes.
  function automatic logic at_or_after(input logic [TIME_W-1:0] now,
                                       input logic [TIME_W-1:0] edge_time);
    logic hi_gt;
    logic hi_eq;
    logic lo_ge;
    hi_gt = now[TIME_W-1:HALF_W] > edge_time[TIME_W-1:HALF_W];
    hi_eq = now[TIME_W-1:HALF_W] == edge_time[TIME_W-1:HALF_W];
    lo_ge = now[HALF_W-1:0] >= edge_time[HALF_W-1:0];
    return hi_gt || (hi_eq && lo_ge);
  endfunction

  always_comb begin
    for (int j = 0; j < ALL; j++) begin
      if (j < DEPTH) begin
        all_valid[j]   = valid_r[j];
        all_kind[j]    = kind_r[j];
        all_edge[j]    = edge_r[j];
        all_payload[j] = payload_r[j];
        all_idx[j]     = idx_r[j];
      end else begin
        all_valid[j]   = 1'b0;
        all_kind[j]    = in_kind_r[j-DEPTH];
        all_edge[j]    = in_edge_r[j-DEPTH];
        all_payload[j] = in_payload_r[j-DEPTH];
        all_idx[j]     = in_idx_r[j-DEPTH];
      end
      all_reached[j] = at_or_after(i_time_ns, all_edge[j]);
    end
  end

  // A change record in the input stage is compared through the change time,
  // which is its edge, so that no compare hangs off the record inputs.
  always_ff @(posedge i_clk) begin
    change_reached_r <= at_or_after(i_time_ns, i_change_time);
  end

  // --------------------------------------------------------------------------
  // Records taken this cycle
  // --------------------------------------------------------------------------
  // Every record at the head whose edge the sample has reached is taken, up
  // to TAKE in a cycle. Under the time rule no sample reaches more, and an
  // engine that has fallen behind leaves the rest for the next cycle. The last one is shown, and the hold operations of
  // the others come first as the lead, so that only their net value reaches
  // the port.
  always_comb begin
    lv_valid   = '0;
    lv_reached = '0;
    lv_kind    = '0;
    lv_payload = '0;
    lv_idx     = '0;
    gone_mask  = '0;
    for (int k = 0; k <= TAKE; k++) begin
      if (gone_r[k]) begin
        for (int j = 0; j <= TAKE; j++) begin
          lv_valid[j]   = valid_r[j+k];
          lv_reached[j] = reached_r[j+k];
          if (j < TAKE) begin
            lv_kind[j]    = kind_r[j+k];
            lv_payload[j] = payload_r[j+k];
            lv_idx[j]     = idx_r[j+k];
          end
        end
        for (int j = 0; j < k; j++) begin
          gone_mask[j] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    logic run;
    run       = 1'b1;
    taken     = '0;
    for (int j = 0; j < TAKE; j++) begin
      run = run && win_valid_r[j] && win_reached_r[j];
      taken[j] = run;
    end
    for (int j = 0; j < TAKE; j++) begin
      last[j] = taken[j] && ((j == TAKE - 1) || !taken[(j+1)%TAKE]);
    end

    // A port that runs no list makes a change ahead also in the cycle of a
    // step that stops just short of it, so the change record can still be
    // in the input stage at its time. It is taken from there, and marked
    // gone when it joins the queue.
    stage_take = !win_valid_r[0] && in_valid_r[0] && in_kind_r[0] == KIND_SWAP && change_reached_r;
    any_taken  = taken[0] || stage_take;
  end

  always_comb begin
    last_payload = shown_payload_r;
    last_idx     = shown_idx_r;
    starts       = 1'b0;
    swaps        = 1'b0;
    opens        = 1'b0;
    lead_valid   = 1'b0;
    lead_op      = OP_W'(0);
    for (int j = 0; j < TAKE; j++) begin
      if (taken[j]) begin
        if (lv_kind[j] == KIND_FOUND && found_lead_valid_r) begin
          lead_valid = 1'b1;
          lead_op    = found_lead_r;
        end
        if (!last[j] && lv_kind[j] != KIND_OPEN
            && moves_hold(lv_payload[j][PAYLOAD_W-1-:OP_W])) begin
          lead_valid = 1'b1;
          lead_op    = lv_payload[j][PAYLOAD_W-1-:OP_W];
        end
        if (lv_kind[j] != KIND_OPEN) begin
          starts = 1'b1;
        end
        if (lv_kind[j] == KIND_SWAP) begin
          swaps = 1'b1;
        end
        if (lv_kind[j] == KIND_OPEN) begin
          opens = 1'b1;
        end
      end
      if (last[j]) begin
        last_payload = lv_payload[j];
        last_idx     = lv_idx[j];
      end
    end
    if (stage_take) begin
      starts       = 1'b1;
      swaps        = 1'b1;
      last_payload = in_payload_r[0];
      last_idx     = in_idx_r[0];
    end
  end

  // A change record in the queue that this sample reaches is taken in this
  // cycle, because every record ahead of it has an earlier edge. One still
  // in the input stage is reached only by a step, which restarts the list.
  always_comb begin
    swap_waiting   = 1'b0;
    swap_due_queue = 1'b0;
    swap_due_stage = 1'b0;
    for (int j = 0; j < DEPTH; j++) begin
      swap_waiting = swap_waiting || (valid_r[j] && !gone_mask[j] && kind_r[j] == KIND_SWAP);
      swap_due_queue = swap_due_queue
                     || (valid_r[j] && !gone_mask[j] && kind_r[j] == KIND_SWAP && reached_r[j]);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      swap_due_stage = swap_due_stage
                     || (in_valid_r[lane] && in_kind_r[lane] == KIND_SWAP && change_reached_r);
    end
    swap_due = swap_due_queue || swap_due_stage;
    for (int lane = 0; lane < LANES; lane++) begin
      swap_waiting = swap_waiting || (in_valid_r[lane] && in_kind_r[lane] == KIND_SWAP);
    end
  end

  // --------------------------------------------------------------------------
  // Queue
  // --------------------------------------------------------------------------
  // The queue moves up by the records taken, and the input stage joins it
  // behind the last record. The next contents are prepared for every number
  // of records taken from the registered count, so that the take decision
  // only selects among them. A found entry counts as reached. A restart drops
  // every record.
  logic [TAKE:0]                         take_num;
  logic [TAKE:0][CNT_W-1:0]              count_next;
  logic [TAKE:0][DEPTH-1:0]              valid_next;
  logic [TAKE:0][DEPTH-1:0][KIND_W-1:0]  kind_next;
  logic [TAKE:0][DEPTH-1:0][TIME_W-1:0]  edge_next;
  logic [TAKE:0][DEPTH-1:0][PAYLOAD_W-1:0] payload_next;
  logic [TAKE:0][DEPTH-1:0][IDX_W-1:0]   idx_next;
  logic [TAKE:0][DEPTH-1:0]              reached_next;

  always_comb begin
    logic [CNT_W-1:0] joined;
    joined = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      joined = joined + CNT_W'(in_valid_r[lane]);
    end
    for (int k = 0; k <= TAKE; k++) begin
      logic [CNT_W-1:0] kept;
      kept = (count_r > CNT_W'(k)) ? count_r - CNT_W'(k) : '0;
      count_next[k] = kept + joined;
      for (int j = 0; j < DEPTH; j++) begin
        valid_next[k][j]   = (CNT_W'(j) < kept + joined);
        kind_next[k][j]    = all_kind[(j+k)%ALL];
        edge_next[k][j]    = all_edge[(j+k)%ALL];
        payload_next[k][j] = all_payload[(j+k)%ALL];
        idx_next[k][j]     = all_idx[(j+k)%ALL];
        reached_next[k][j] = all_reached[(j+k)%ALL] || all_kind[(j+k)%ALL] == KIND_FOUND;
        if (CNT_W'(j) >= kept) begin
          for (int lane = 0; lane < LANES; lane++) begin
            if (CNT_W'(j) - kept == CNT_W'(lane)) begin
              kind_next[k][j]    = in_kind_r[lane];
              edge_next[k][j]    = in_edge_r[lane];
              payload_next[k][j] = in_payload_r[lane];
              idx_next[k][j]     = in_idx_r[lane];
              reached_next[k][j] = all_reached[DEPTH+lane] || in_kind_r[lane] == KIND_FOUND;
            end
          end
        end
      end
    end
    take_num = '0;
    for (int k = 0; k <= TAKE; k++) begin
      take_num[k] = (k == 0) ? !taken[0] : (taken[k-1] && ((k == TAKE) || !taken[k%TAKE]));
    end
    if (stage_take) begin
      take_num = (TAKE + 1)'(2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      gone_r <= (TAKE + 1)'(1);
    end else begin
      gone_r <= take_num;
    end
  end

  // The valid and reached bits of the head past the gone records are kept in
  // registers of their own, taken from the next contents by the records taken
  // now, so that the take decision starts from flip-flops.
  always_comb begin
    valid_sel   = '0;
    reached_sel = '0;
    for (int k = 0; k <= TAKE; k++) begin
      if (gone_r[k]) begin
        valid_sel   = valid_next[k];
        reached_sel = reached_next[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      win_valid_r   <= '0;
      win_reached_r <= '0;
    end else begin
      for (int j = 0; j <= TAKE; j++) begin
        win_valid_r[j]   <= 1'b0;
        win_reached_r[j] <= 1'b0;
        for (int k = 0; k <= TAKE; k++) begin
          if (take_num[k]) begin
            win_valid_r[j]   <= valid_sel[j+k];
            win_reached_r[j] <= reached_sel[j+k];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= '0;
      valid_r    <= '0;
      count_r    <= '0;
    end else if (i_flush) begin
      in_valid_r <= '0;
      valid_r    <= '0;
      count_r    <= '0;
    end else begin
      in_valid_r <= i_rec_valid;
      for (int k = 0; k <= TAKE; k++) begin
        if (gone_r[k]) begin
          valid_r <= valid_next[k];
          count_r <= count_next[k];
        end
      end
    end
  end

  // Datapath registers need no reset: every use is qualified by a valid bit.
  always_ff @(posedge i_clk) begin
    for (int k = 0; k <= TAKE; k++) begin
      if (gone_r[k]) begin
        kind_r    <= kind_next[k];
        edge_r    <= edge_next[k];
        payload_r <= payload_next[k];
        idx_r     <= idx_next[k];
        reached_r <= reached_next[k];
      end
    end
    in_kind_r    <= i_rec_kind;
    in_edge_r    <= i_rec_edge;
    in_payload_r <= i_rec_payload;
    in_idx_r     <= i_rec_idx;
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
  // change ends its cycle. Records still in the input stage count behind the
  // queue. Both edges are unknown for the cycle after records are taken,
  // which the guard band treats as no open time.
  always_comb begin
    logic [ALL-1:0] present;
    present = all_valid;
    for (int j = 0; j < DEPTH; j++) begin
      present[j] = all_valid[j] && !gone_mask[j];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      present[DEPTH+lane] = in_valid_r[lane];
    end
    head_valid = lv_valid[0] || in_valid_r[0];
    head_kind  = lv_valid[0] ? lv_kind[0] : in_kind_r[0];
    head_edge  = in_edge_r[0];
    for (int k = 0; k <= TAKE; k++) begin
      if (gone_r[k] && valid_r[k]) begin
        head_edge = edge_r[k];
      end
    end
    cycle_found = 1'b0;
    cycle_swap  = 1'b0;
    cycle_edge  = i_cycle_end;
    for (int j = ALL - 1; j >= 0; j--) begin
      if (present[j] && (all_kind[j] == KIND_CYCLE || all_kind[j] == KIND_SWAP)) begin
        cycle_found = 1'b1;
        cycle_swap  = (all_kind[j] == KIND_SWAP);
        cycle_edge  = all_edge[j];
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
      ent_vld_r  <= head_valid ? (head_kind == KIND_ENTRY) : i_entry_end_valid;
      cyc_vld_r  <= cycle_found || i_cycle_end_valid;
      cyc_swap_r <= cycle_found ? cycle_swap : i_cycle_end_swap;
    end
  end

  always_ff @(posedge i_clk) begin
    ent_edge_r <= head_valid ? head_edge : i_entry_end;
    cyc_edge_r <= cycle_edge;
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
  assign o_swap_due        = swap_due;
  assign o_entry_end_valid = ent_vld_r;
  assign o_entry_end       = ent_edge_r;
  assign o_cycle_end_valid = cyc_vld_r;
  assign o_cycle_end       = cyc_edge_r;
  assign o_cycle_end_swap  = cyc_swap_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [CNT_W:0] joined_count;
  always_comb begin
    joined_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      joined_count = joined_count + (CNT_W + 1)'(in_valid_r[lane]);
    end
  end

  logic [TAKE_W-1:0] gone_count;
  always_comb begin
    gone_count = '0;
    for (int k = 0; k <= TAKE; k++) begin
      if (gone_r[k]) gone_count = TAKE_W'(k);
    end
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_flush |-> 32'(count_r) - 32'(gone_count) + 32'(joined_count) <= DEPTH);
  a_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   win_valid_r == lv_valid && (win_reached_r & win_valid_r) == (lv_reached & lv_valid));
  a_due_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap_due_queue |-> swaps);
  a_due_in_stage_restarts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap_due_stage |-> i_flush || stage_take);
  a_gone_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(gone_r));
  a_valid_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid_r == DEPTH'((DEPTH + 1)'(1) << count_r) - DEPTH'(1)
                   || (count_r == CNT_W'(DEPTH) && valid_r == '1));
  a_lanes_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rec_valid == 3'b000 || i_rec_valid == 3'b001 || i_rec_valid == 3'b011
                   || i_rec_valid == 3'b111);
  a_found_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rec_valid[0] && i_rec_kind[0] == KIND_FOUND
                   |-> i_rec_valid[2:1] == '0 && valid_r == '0 && in_valid_r == '0);
  a_flush_with_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_restart || i_swap_made) |-> i_flush);
  a_lead_with_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lead_valid_r |-> entry_start_r);
  a_change_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rec_valid[0] && i_rec_kind[0] == KIND_SWAP |-> i_rec_edge[0] == i_change_time);
  a_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rec_valid[1] |-> i_rec_edge[0] <= i_rec_edge[1] || i_rec_kind[0] == KIND_FOUND);
`endif

endmodule
