// ============================================================================
// rbt_sched_analyzer.sv : gate list summaries and open time per entry
// ============================================================================
module rbt_sched_analyzer
  import rbt_pkg::*;
#(
    parameter int unsigned IDX_W = LIST_IDX_W,
    parameter int unsigned NUM_W = LIST_IDX_W + 1,
    parameter int unsigned SAT_W = 16
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_start,
    input  logic [     NUM_W-1:0] i_len,
    input  logic [INTERVAL_W-1:0] i_cycle,
    input  logic                  i_swap,
    output logic                  o_busy,
    output logic                  o_done,

    // admin bank scan
    output logic                   o_scan_rd,
    output logic [      IDX_W-1:0] o_scan_idx,
    input  logic [NUM_CLASSES-1:0] i_scan_gates,
    input  logic [ INTERVAL_W-1:0] i_scan_interval,

    // open time after each entry
    output logic                              o_after_we,
    output logic [      IDX_W-1:0]            o_after_idx,
    output logic [NUM_CLASSES-1:0][SAT_W-1:0] o_after_data,

    // summaries
    output logic [NUM_CLASSES-1:0][INTERVAL_W-1:0] o_admin_closed_max,
    output logic [NUM_CLASSES-1:0][INTERVAL_W-1:0] o_admin_open_min,
    output logic [NUM_CLASSES-1:0][INTERVAL_W-1:0] o_admin_lead_closed,
    output logic [NUM_CLASSES-1:0][INTERVAL_W-1:0] o_admin_trail_closed,
    output logic [NUM_CLASSES-1:0][     SAT_W-1:0] o_admin_lead_open,
    output logic [NUM_CLASSES-1:0][INTERVAL_W-1:0] o_oper_closed_max,
    output logic [NUM_CLASSES-1:0][INTERVAL_W-1:0] o_oper_open_min,
    output logic [NUM_CLASSES-1:0][INTERVAL_W-1:0] o_oper_lead_closed,
    output logic [NUM_CLASSES-1:0][INTERVAL_W-1:0] o_oper_trail_closed,
    output logic [NUM_CLASSES-1:0][     SAT_W-1:0] o_oper_lead_open
);

  localparam int unsigned OFF_W = INTERVAL_W + 2;
  localparam int unsigned SCRATCH_W = NUM_CLASSES + SAT_W;
  localparam int unsigned HALF_W = INTERVAL_W / 2;
  localparam logic [INTERVAL_W-1:0] RUN_MAX = '1;
  localparam logic [SAT_W-1:0] SAT_MAX = '1;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_READ,
    ST_SUM,
    ST_ADD,
    ST_CLIP,
    ST_DUR,
    ST_PLUS,
    ST_RUN,
    ST_FIN_SUM,
    ST_FIN_CARRY,
    ST_FIN,
    ST_BACK_READ,
    ST_BACK_WRITE,
    ST_DONE
  } state_e;

  state_e                                   state_r;
  logic   [      IDX_W-1:0]                 idx_r;
  logic   [      OFF_W-1:0]                 cum_r;
  logic   [ INTERVAL_W-1:0]                 interval_r;
  logic   [      OFF_W-1:0]                 room_r;
  logic   [      OFF_W-1:0]                 end_sum_r;
  logic                                     over_r;
  logic   [      OFF_W-1:0]                 end_r;
  logic   [ INTERVAL_W-1:0]                 dur_r;
  logic                                     dur_valid_r;
  logic   [NUM_CLASSES-1:0]                 continues_r;
  logic   [NUM_CLASSES-1:0]                 shorter_r;
  logic   [NUM_CLASSES-1:0]                 longer_r;
  logic   [NUM_CLASSES-1:0]                 gates_r;
  logic                                     last_r;
  logic                                     first_r;
  logic   [NUM_CLASSES-1:0]                 in_first_r;
  logic   [NUM_CLASSES-1:0]                 first_state_r;
  logic   [NUM_CLASSES-1:0]                 cur_state_r;
  logic   [NUM_CLASSES-1:0][INTERVAL_W-1:0] cur_len_r;
  logic   [NUM_CLASSES-1:0][INTERVAL_W-1:0] cur_plus_r;
  logic   [NUM_CLASSES-1:0][INTERVAL_W-1:0] lead_len_r;
  logic   [NUM_CLASSES-1:0][  INTERVAL_W:0] merged_r;
  logic   [NUM_CLASSES-1:0][      HALF_W:0] merged_low_r;
  logic   [NUM_CLASSES-1:0][     SAT_W-1:0] run_r;
  logic                                     scratch_we;
  logic   [  SCRATCH_W-1:0]                 scratch_rdata;
  logic                                     done_r;

  logic   [NUM_CLASSES-1:0][INTERVAL_W-1:0] a_closed_max_r;
  logic   [NUM_CLASSES-1:0][INTERVAL_W-1:0] a_open_min_r;
  logic   [NUM_CLASSES-1:0][INTERVAL_W-1:0] a_lead_closed_r;
  logic   [NUM_CLASSES-1:0][INTERVAL_W-1:0] a_trail_closed_r;
  logic   [NUM_CLASSES-1:0][     SAT_W-1:0] a_lead_open_r;
  logic   [NUM_CLASSES-1:0][INTERVAL_W-1:0] o_closed_max_r;
  logic   [NUM_CLASSES-1:0][INTERVAL_W-1:0] o_open_min_r;
  logic   [NUM_CLASSES-1:0][INTERVAL_W-1:0] o_lead_closed_r;
  logic   [NUM_CLASSES-1:0][INTERVAL_W-1:0] o_trail_closed_r;
  logic   [NUM_CLASSES-1:0][     SAT_W-1:0] o_lead_open_r;

  function automatic logic [SAT_W-1:0] sat_add(input logic [SAT_W-1:0] a,
                                               input logic [SAT_W-1:0] b);
    logic [SAT_W:0] s;
    s = {1'b0, a} + {1'b0, b};
    return s[SAT_W] ? SAT_MAX : s[SAT_W-1:0];
  endfunction

  function automatic logic [SAT_W-1:0] sat_len(input logic [INTERVAL_W-1:0] a);
    return (a > INTERVAL_W'(SAT_MAX)) ? SAT_MAX : a[SAT_W-1:0];
  endfunction

  // --------------------------------------------------------------------------
  // Per-entry gate states and durations for the backward pass
  // --------------------------------------------------------------------------
  // The scratch row is written in ST_RUN from the registered duration.
  assign scratch_we = (state_r == ST_RUN);

  rbt_ram_1r1w #(
      .DEPTH(LIST_LEN),
      .WIDTH(SCRATCH_W)
  ) u_scratch (
      .i_clk    (i_clk),
      .i_wr_en  (scratch_we),
      .i_wr_addr(idx_r),
      .i_wr_data({gates_r, sat_len(dur_r)}),
      .i_rd_en  (state_r == ST_BACK_READ),
      .i_rd_addr(idx_r),
      .o_rd_data(scratch_rdata)
  );

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      idx_r   <= '0;
      done_r  <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            idx_r   <= '0;
            state_r <= ST_READ;
          end
        end
        ST_READ:      state_r <= ST_SUM;
        ST_SUM:       state_r <= ST_ADD;
        ST_ADD:       state_r <= ST_CLIP;
        ST_CLIP:      state_r <= ST_DUR;
        ST_DUR:       state_r <= ST_PLUS;
        ST_PLUS:      state_r <= ST_RUN;
        ST_RUN: begin
          if (last_r) begin
            state_r <= ST_FIN_SUM;
          end else begin
            idx_r   <= idx_r + 1'b1;
            state_r <= ST_READ;
          end
        end
        ST_FIN_SUM:   state_r <= ST_FIN_CARRY;
        ST_FIN_CARRY: state_r <= ST_FIN;
        ST_FIN:       state_r <= ST_BACK_READ;
        ST_BACK_READ: state_r <= ST_BACK_WRITE;
        ST_BACK_WRITE: begin
          if (idx_r == '0) begin
            state_r <= ST_DONE;
          end else begin
            idx_r   <= idx_r - 1'b1;
            state_r <= ST_BACK_READ;
          end
        end
        ST_DONE: begin
          done_r  <= 1'b1;
          state_r <= ST_IDLE;
        end
        default:      state_r <= ST_IDLE;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Free-running arithmetic
  // --------------------------------------------------------------------------
  // Every sum and compare of the forward pass is formed each cycle from
  // registers, and the sequencer takes it in the state after its inputs
  // settled: the end sum and its clip in ST_CLIP, the duration in ST_PLUS,
  // the run sums and the run compares in ST_RUN. No adder sits behind a state decode, so
  // synthesis cannot share one adder between states through a choice of its
  // inputs.
  always_ff @(posedge i_clk) begin
    room_r      <= (cum_r >= OFF_W'(i_cycle)) ? '0 : OFF_W'(i_cycle) - cum_r;
    end_sum_r   <= cum_r + OFF_W'(interval_r);
    over_r      <= OFF_W'(interval_r) >= room_r;
    dur_valid_r <= (end_r > cum_r);
    dur_r       <= (end_r > cum_r) ? end_r[INTERVAL_W-1:0] - cum_r[INTERVAL_W-1:0] : '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      continues_r[c] <= (gates_r[c] == cur_state_r[c]);
      shorter_r[c] <= (cur_len_r[c] < a_open_min_r[c]);
      longer_r[c] <= (cur_len_r[c] > a_closed_max_r[c]);
      cur_plus_r[c] <= cur_len_r[c] + dur_r;
    end

    // The wrapped run is summed in halves, ready in ST_FIN.
    for (int c = 0; c < NUM_CLASSES; c++) begin
      merged_low_r[c] <= {1'b0, lead_len_r[c][HALF_W-1:0]} + {1'b0, cur_len_r[c][HALF_W-1:0]};
      merged_r[c] <= {
        {1'b0, lead_len_r[c][INTERVAL_W-1:HALF_W]} + {1'b0, cur_len_r[c][INTERVAL_W-1:HALF_W]}
            + (HALF_W + 1)'(merged_low_r[c][HALF_W]),
        merged_low_r[c][HALF_W-1:0]
      };
    end
  end

  // --------------------------------------------------------------------------
  // Forward pass: durations clipped to the cycle, runs per class
  // --------------------------------------------------------------------------
  // The last entry holds to the cycle end, and entries past the end are empty.
  // A run lies within one cycle, so its sum stays below 2^32 unsaturated.
  always_ff @(posedge i_clk) begin
    case (state_r)
      ST_IDLE: begin
        cum_r      <= '0;
        first_r    <= 1'b1;
        in_first_r <= '1;
        if (i_start) begin
          for (int c = 0; c < NUM_CLASSES; c++) begin
            a_closed_max_r[c] <= '0;
            a_open_min_r[c]   <= RUN_MAX;
          end
        end
      end
      ST_SUM: begin
        interval_r <= i_scan_interval;
        gates_r    <= i_scan_gates;
        last_r     <= (NUM_W'(idx_r) + 1'b1) >= i_len;
      end
      ST_CLIP: begin
        end_r <= (last_r || over_r) ? OFF_W'(i_cycle) : end_sum_r;
      end
      // The run decisions were formed in ST_DUR, which leaves their inputs
      // as they are.
      ST_RUN: begin
        if (dur_valid_r) begin
          cum_r <= end_r;
        end
        if (dur_valid_r) begin
          first_r <= 1'b0;
          for (int c = 0; c < NUM_CLASSES; c++) begin
            if (first_r) begin
              cur_state_r[c]   <= gates_r[c];
              first_state_r[c] <= gates_r[c];
              cur_len_r[c]     <= dur_r;
            end else if (continues_r[c]) begin
              cur_len_r[c] <= cur_plus_r[c];
            end else begin
              if (in_first_r[c]) begin
                lead_len_r[c] <= cur_len_r[c];
                in_first_r[c] <= 1'b0;
              end else if (cur_state_r[c]) begin
                if (shorter_r[c]) a_open_min_r[c] <= cur_len_r[c];
              end else begin
                if (longer_r[c]) a_closed_max_r[c] <= cur_len_r[c];
              end
              cur_state_r[c] <= gates_r[c];
              cur_len_r[c]   <= dur_r;
            end
          end
        end
      end
      ST_FIN: begin
        // Runs wrap from the cycle end to its start.
        for (int c = 0; c < NUM_CLASSES; c++) begin
          logic [INTERVAL_W-1:0] merged;
          merged = merged_r[c][INTERVAL_W] ? RUN_MAX : merged_r[c][INTERVAL_W-1:0];
          if (in_first_r[c]) begin
            a_closed_max_r[c]   <= cur_state_r[c] ? '0 : RUN_MAX;
            a_open_min_r[c]     <= cur_state_r[c] ? RUN_MAX : '0;
            a_lead_closed_r[c]  <= cur_state_r[c] ? '0 : i_cycle;
            a_trail_closed_r[c] <= cur_state_r[c] ? '0 : i_cycle;
            a_lead_open_r[c]    <= cur_state_r[c] ? SAT_MAX : '0;
            run_r[c]            <= cur_state_r[c] ? SAT_MAX : '0;
          end else begin
            a_lead_closed_r[c]  <= first_state_r[c] ? '0 : lead_len_r[c];
            a_trail_closed_r[c] <= cur_state_r[c] ? '0 : cur_len_r[c];
            a_lead_open_r[c]    <= first_state_r[c] ? sat_len(lead_len_r[c]) : '0;
            run_r[c]            <= first_state_r[c] ? sat_len(lead_len_r[c]) : '0;
            if (first_state_r[c] == cur_state_r[c]) begin
              if (cur_state_r[c]) begin
                if (merged < a_open_min_r[c]) a_open_min_r[c] <= merged;
              end else begin
                if (merged > a_closed_max_r[c]) a_closed_max_r[c] <= merged;
              end
            end else if (first_state_r[c]) begin
              if (lead_len_r[c] < a_open_min_r[c]) a_open_min_r[c] <= lead_len_r[c];
              if (cur_len_r[c] > a_closed_max_r[c]) a_closed_max_r[c] <= cur_len_r[c];
            end else begin
              if (cur_len_r[c] < a_open_min_r[c]) a_open_min_r[c] <= cur_len_r[c];
              if (lead_len_r[c] > a_closed_max_r[c]) a_closed_max_r[c] <= lead_len_r[c];
            end
          end
        end
      end
      ST_BACK_WRITE: begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          run_r[c] <= scratch_rdata[SAT_W+c] ? sat_add(run_r[c], scratch_rdata[SAT_W-1:0]) : '0;
        end
      end
      default: ;
    endcase
  end

  // --------------------------------------------------------------------------
  // Oper copies follow the change
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_closed_max_r   <= '0;
      o_open_min_r     <= '0;
      o_lead_closed_r  <= '0;
      o_trail_closed_r <= '0;
      o_lead_open_r    <= '0;
    end else if (i_swap) begin
      o_closed_max_r   <= a_closed_max_r;
      o_open_min_r     <= a_open_min_r;
      o_lead_closed_r  <= a_lead_closed_r;
      o_trail_closed_r <= a_trail_closed_r;
      o_lead_open_r    <= a_lead_open_r;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign o_busy               = (state_r != ST_IDLE);
  assign o_done               = done_r;
  assign o_scan_rd            = (state_r == ST_READ);
  assign o_scan_idx           = idx_r;
  assign o_after_we           = (state_r == ST_BACK_WRITE);
  assign o_after_idx          = idx_r;
  assign o_after_data         = run_r;
  assign o_admin_closed_max   = a_closed_max_r;
  assign o_admin_open_min     = a_open_min_r;
  assign o_admin_lead_closed  = a_lead_closed_r;
  assign o_admin_trail_closed = a_trail_closed_r;
  assign o_admin_lead_open    = a_lead_open_r;
  assign o_oper_closed_max    = o_closed_max_r;
  assign o_oper_open_min      = o_open_min_r;
  assign o_oper_lead_closed   = o_lead_closed_r;
  assign o_oper_trail_closed  = o_trail_closed_r;
  assign o_oper_lead_open     = o_lead_open_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);
  a_len_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                    i_start |-> i_len != '0 && 32'(i_len) <= LIST_LEN);
  a_dur_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_RUN |-> dur_valid_r == (dur_r != '0));
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_merged_check
    a_run_decisions :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r == ST_RUN && !first_r |-> continues_r[c] == (gates_r[c] == cur_state_r[c])
            && shorter_r[c] == (cur_len_r[c] < a_open_min_r[c])
            && longer_r[c] == (cur_len_r[c] > a_closed_max_r[c]));
    a_run_in_cycle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r == ST_RUN && dur_valid_r && !first_r && gates_r[c] == cur_state_r[c]
        |-> ({1'b0, cur_len_r[c]} + {1'b0, dur_r}) <= {1'b0, RUN_MAX});
    a_run_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r == ST_RUN && !first_r |-> cur_plus_r[c] == cur_len_r[c] + dur_r);
    a_merged_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r == ST_FIN && !in_first_r[c]
        |-> merged_r[c] == {1'b0, lead_len_r[c]} + {1'b0, cur_len_r[c]});
  end
  a_no_swap_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap |-> !o_busy);
`endif

endmodule
