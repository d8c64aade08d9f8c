// ============================================================================
// rbt_frer_step.sv : one recovery operation on one function
// ============================================================================
module rbt_frer_step
  import rbt_pkg::*;
  import rbt_frer_pkg::*;
#(
    // a copy that never sees a release leaves its logic out
    parameter bit RELEASE_EN = 1'b1
) (
    input  logic                                    i_op_valid,
    input  op_e                                     i_op,
    input  logic       [ FRER_FN_W-1:0]             i_fn,
    input  logic                                    i_rtag,
    input  logic       [     SEQ_W-1:0]             i_seq,
    input  logic                                    i_cfg_write,
    input  logic       [ RCV_REG_W-1:0]             i_cfg_reg,
    input  logic       [      US_W-1:0]             i_cfg_wdata,
    input  logic       [   STAMP_W-1:0]             i_now_us,
    input  rcv_state_t                              i_state,
    input  logic       [REL_COPIES-1:0][SLOT_W-1:0] i_rel_slot,
    input  logic       [REL_COPIES-1:0][SLOT_W-1:0] i_slot,
    output rcv_state_t                              o_state,
    output verdict_e                                o_verdict,
    output logic       [          31:0]             o_cfg_rdata,
    output logic                                    o_cfg_err,
    output logic                                    o_irq,
    output logic                                    o_release,
    output rcv_inc_t                                o_inc,
    output logic                                    o_stale,

    // window
    output logic                  o_win_wr_en,
    output logic [WIN_ADDR_W-1:0] o_win_wr_addr,
    output logic                  o_win_rd_en
);

  rcv_state_t                    cur;
  rcv_state_t                    nxt;
  rcv_inc_t                      inc;
  logic                          win_wr_en;
  logic       [  WIN_ADDR_W-1:0] win_wr_addr;
  logic                          win_rd_en;
  logic                          release_now;

  verdict_e                      verdict;
  logic                          irq;
  logic       [            31:0] cfg_rdata;
  logic                          cfg_err;
  logic       [       SEQ_W-1:0] delta;
  logic                          delta_neg;
  logic       [             4:0] delta_mag;
  logic       [       SEQ_W-1:0] delta_plus;
  logic       [       SEQ_W-1:0] hist_len16;
  logic                          rogue;
  logic       [ MAX_HISTORY-1:0] hist_mask;
  logic       [ MAX_HISTORY-1:0] keep_mask;
  logic       [ MAX_HISTORY-1:0] lost_bits;
  logic       [       SEQ_W-1:0] to_rel;
  logic       [       SEQ_W-1:0] rel_less;
  logic                          to_rel_far;
  logic       [       SEQ_W-1:0] rel_after;
  logic       [       SEQ_W-1:0] to_base;
  logic       [       SEQ_W-1:0] to_flush;
  logic       [       SEQ_W-1:0] to_top;
  logic                          ordered;
  logic                          vector_pass;
  logic       [      SLOT_W-1:0] seq_slot;
  logic       [   NUM_SLOTS-1:0] from_rel;
  logic       [   NUM_SLOTS-1:0] from_slot;
  logic       [   NUM_SLOTS-1:0] slot_bit;
  logic       [   NUM_SLOTS-1:0] between;
  logic                          none_held;
  logic                          slot_moved;
  logic       [      SLOT_W-1:0] slot_gap;
  logic       [        SLOT_W:0] first_held;
  logic       [       SEQ_W-1:0] target;
  logic       [       SEQ_W-1:0] limit;
  logic                          below_flush;
  logic                          below_reset;
  logic                          reach_flush;
  logic                          reach_reset;
  logic                          held_below;
  logic                          held_reach;
  logic       [      SLOT_W-1:0] rel_slot;

  (* keep *)logic       [       SEQ_W-1:0] seq_next;
  (* keep *)logic       [       SEQ_W-1:0] recov_next;
  (* keep *)logic       [SEQ_W-SLOT_W-2:0] rel_high_next;
  logic       [      SLOT_W+1:0] rel_low_after;
  logic       [     STAMP_W-1:0] reset_elapsed;
  logic       [     STAMP_W-1:0] hold_elapsed;
  logic                          reset_due;
  logic                          hold_due;
  logic       [  HIST_LEN_W-1:0] new_len;
  logic       [       SEQ_W-1:0] overflow_to;
  logic       [       SEQ_W-1:0] beyond_flush;
  logic       [       SEQ_W-1:0] beyond_top;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  // low n bits set, n from 0 to 32
  function automatic logic [MAX_HISTORY-1:0] low_mask(input logic [HIST_LEN_W-1:0] n);
    logic [MAX_HISTORY-1:0] mask;
    for (int i = 0; i < MAX_HISTORY; i++) begin
      mask[i] = (HIST_LEN_W'(i) < n);
    end
    return mask;
  endfunction

  // The distance from the release point to a target, split at bit 7: its
  // low part and whether its high part is zero
  localparam int unsigned LOW_W = SLOT_W + 1;

  function automatic logic [LOW_W:0] split_distance(input logic [SEQ_W-1:0] goal,
                                                    input logic [SEQ_W-1:0] rel,
                                                    input logic [SEQ_W-LOW_W-1:0] rel_up);
    logic [LOW_W:0] low;
    logic           high_zero;
    low = {1'b0, goal[LOW_W-1:0]} - {1'b0, rel[LOW_W-1:0]};
    high_zero = low[LOW_W] ? (goal[SEQ_W-1:LOW_W] == rel_up)
                           : (goal[SEQ_W-1:LOW_W] == rel[SEQ_W-1:LOW_W]);
    return {high_zero, low[LOW_W-1:0]};
  endfunction

  // first held slot below the goal distance
  function automatic logic below_limit(input logic [SEQ_W-1:0] goal, input logic [SEQ_W-1:0] rel,
                                       input logic [SEQ_W-LOW_W-1:0] rel_up,
                                       input logic [SLOT_W:0] first);
    logic [LOW_W:0] distance;
    distance = split_distance(goal, rel, rel_up);
    return !distance[LOW_W] || (first < distance[LOW_W-1:0]);
  endfunction

  // release of the first held slot reaches the goal
  function automatic logic reaches_limit(input logic [SEQ_W-1:0] goal, input logic [SEQ_W-1:0] rel,
                                         input logic [SEQ_W-LOW_W-1:0] rel_up,
                                         input logic [SLOT_W:0] first);
    logic [LOW_W:0] distance;
    distance = split_distance(goal, rel, rel_up);
    return distance[LOW_W] && (distance[LOW_W-1:0] == first + 1'b1);
  endfunction

  // --------------------------------------------------------------------------
  // Arithmetic on the current state
  // --------------------------------------------------------------------------
  always_comb begin
    hist_len16 = SEQ_W'(cur.hist_len);

    // The increments are kept apart, because one shared increment behind
    // the choice of the new top missed the clock.
    seq_next = i_seq + 1'b1;
    recov_next = cur.recov + 1'b1;
    rel_high_next = cur.rel[SEQ_W-1:SLOT_W+1] + 1'b1;

    delta = i_seq - cur.recov;
    // sign of delta from a compare of the lower bits, so that the branch
    // choice does not wait for the carry through the difference
    delta_neg = i_seq[SEQ_W-1] ^ cur.recov[SEQ_W-1] ^ (i_seq[SEQ_W-2:0] < cur.recov[SEQ_W-2:0]);
    delta_mag = delta_neg ? (~delta[4:0] + 1'b1) : delta[4:0];

    // Distance at least the history length, from sums taken beside delta
    // rather than from its magnitude, to keep one carry chain.
    delta_plus = i_seq - cur.recov + hist_len16;
    beyond_top = i_seq - cur.recov - hist_len16;
    rogue = delta_neg ? (delta_plus[SEQ_W-1] || (delta_plus == '0)) : !beyond_top[SEQ_W-1];
    hist_mask = low_mask(cur.hist_len);
    // used only on a forward move, where the distance is delta itself
    keep_mask = low_mask(cur.hist_len - HIST_LEN_W'(delta));
    lost_bits = ~cur.hist & hist_mask & ~keep_mask;
    ordered = cur.in_order || (cur.held_count != '0) || cur.flushing || cur.reset_pending;
    seq_slot = i_seq[SLOT_W-1:0];
    rel_slot = cur.rel[SLOT_W-1:0];
    // A release takes its slot from the view. That slot is the first held
    // one from the release point only when it is held and no held slot lies
    // between the two, which is checked here instead of searching the map.
    none_held = (cur.held == '0);
    slot_gap = i_slot[0] - rel_slot;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      from_rel[i]  = (SLOT_W'(i) >= i_rel_slot[i*REL_COPIES/NUM_SLOTS]);
      from_slot[i] = (SLOT_W'(i) >= i_slot[i*REL_COPIES/NUM_SLOTS]);
      slot_bit[i]  = (SLOT_W'(i) == i_slot[i*REL_COPIES/NUM_SLOTS]);
    end
    between = (rel_slot <= i_slot[0]) ? (from_rel & ~from_slot) : (from_rel | ~from_slot);
    slot_moved = !none_held && (((cur.held & slot_bit) == '0) || ((cur.held & between) != '0));
    first_held = none_held ? (SLOT_W + 1)'(NUM_SLOTS) : {1'b0, slot_gap};
    target = cur.reset_pending ? recov_next : cur.flush_to;
    limit = cur.flushing ? (target - cur.rel) : '0;

    // The first held slot against the distance to the flush target, for
    // both targets, and the reset flag picks at the end. The distance is
    // split at bit 7, so no carry runs through the whole number.
    below_flush = below_limit(cur.flush_to, cur.rel, rel_high_next, first_held);
    below_reset = below_limit(recov_next, cur.rel, rel_high_next, first_held);
    reach_flush = reaches_limit(cur.flush_to, cur.rel, rel_high_next, first_held);
    reach_reset = reaches_limit(recov_next, cur.rel, rel_high_next, first_held);
    held_below = cur.flushing && (cur.reset_pending ? below_reset : below_flush);
    held_reach = cur.reset_pending ? reach_reset : reach_flush;
    reset_elapsed = i_now_us - cur.last_us;
    hold_elapsed = i_now_us - cur.hold_us;
    reset_due     = !cur.take_any && !cur.reset_pending && (cur.reset_to != '0) &&
                    (reset_elapsed > STAMP_W'(cur.reset_to));
    hold_due      = !cur.take_any && (cur.held_count != '0) && !cur.flushing &&
                    !cur.reset_pending && (cur.hold_to != '0) && (hold_elapsed > STAMP_W'(cur.hold_to));
    new_len = i_cfg_wdata[HIST_LEN_W-1:0];
    overflow_to = i_seq - hist_len16 + 1'b1;
    beyond_flush = overflow_to - cur.flush_to;
    to_rel = i_seq - cur.rel;

    // to_rel at least the history length: the distance less the length is
    // then below 2^16 - length, which one sum and a short compare show
    rel_less = i_seq - cur.rel - hist_len16;
    to_rel_far = !((&rel_less[SEQ_W-1:SLOT_W]) &&
                   (rel_less[SLOT_W-1:0] >= (SLOT_W'(NUM_SLOTS) - SLOT_W'(cur.hist_len))));
    to_flush = i_seq - cur.flush_to;
    to_top = delta - 1'b1;
    // release point after the first held frame, the high part picked by
    // the carry of the low one
    rel_low_after = {1'b0, cur.rel[SLOT_W:0]} + (SLOT_W + 2)'(first_held) + 1'b1;
    rel_after = {
      rel_low_after[SLOT_W+1] ? rel_high_next : cur.rel[SEQ_W-1:SLOT_W+1], rel_low_after[SLOT_W:0]
    };

  end

  // --------------------------------------------------------------------------
  // Operation
  // --------------------------------------------------------------------------
  always_comb begin
    nxt         = cur;
    inc         = '0;
    verdict     = VERDICT_NONE;
    irq         = 1'b0;
    cfg_rdata   = '0;
    cfg_err     = 1'b0;
    win_wr_en   = 1'b0;
    win_wr_addr = {i_fn, seq_slot};
    win_rd_en   = 1'b0;
    vector_pass = 1'b0;
    release_now = 1'b0;
    to_base     = '0;

    unique case (i_op)
      // ------------------------------------------------------------------
      // Frame at its end
      // ------------------------------------------------------------------
      OP_EVENT: begin
        if (!i_rtag) begin
          verdict     = VERDICT_PASS;
          inc.tagless = 1'b1;
        end else if (cur.take_any) begin
          // numbers below the first one taken count as seen
          verdict      = VERDICT_PASS;
          nxt.take_any = 1'b0;
          nxt.recov    = i_seq;
          nxt.hist     = hist_mask;
          nxt.rel      = seq_next;
          inc.passed   = 1'b1;
          nxt.last_us  = i_now_us;
        end else if (rogue) begin
          verdict   = VERDICT_DISCARD;
          inc.rogue = 1'b1;
        end else if (delta_neg || (i_seq == cur.recov)) begin
          if (cur.hist[delta_mag[4:0]]) begin
            verdict       = VERDICT_DISCARD;
            inc.discarded = 1'b1;
          end else begin
            vector_pass              = 1'b1;
            nxt.hist[delta_mag[4:0]] = 1'b1;
            inc.out_of_ord           = 1'b1;
          end
        end else begin
          vector_pass = 1'b1;
          nxt.hist    = ((cur.hist << delta[4:0]) | MAX_HISTORY'(1)) & hist_mask;
          nxt.recov   = i_seq;
          if (!ordered) begin
            inc.lost_bits = lost_bits;
          end
        end

        // a frame that passes the old state withdraws a waiting reset
        if (vector_pass && cur.reset_pending) begin
          nxt.reset_pending = 1'b0;
          nxt.flush_to      = recov_next;
        end

        // Distance to the release base, from differences formed ahead of the
        // history lookup. A withdrawn reset moves the flush target to the
        // number after the old top.
        if (!cur.flushing) begin
          to_base = to_rel;
        end else if (vector_pass && cur.reset_pending) begin
          to_base = to_top;
        end else begin
          to_base = to_flush;
        end
        if (vector_pass) begin
          nxt.last_us = i_now_us;
          if (!ordered) begin
            verdict    = VERDICT_PASS;
            inc.passed = 1'b1;
            nxt.rel    = (delta_neg || (i_seq == cur.recov)) ? recov_next : seq_next;
          end else if ((i_seq == cur.rel) && !cur.flushing) begin
            verdict    = VERDICT_PASS;
            inc.passed = 1'b1;
            nxt.rel    = seq_next;
          end else if (to_base[SEQ_W-1] || cur.held[seq_slot]) begin
            // numbers below a running flush target are given up already
            // behind the release point, or its slot is still taken
            verdict       = VERDICT_DISCARD;
            inc.discarded = 1'b1;
          end else begin
            verdict            = VERDICT_HOLD;
            win_wr_en          = 1'b1;
            inc.passed         = 1'b1;
            nxt.held[seq_slot] = 1'b1;
            nxt.held_count     = cur.held_count + 1'b1;
            if (cur.held_count == '0) begin
              nxt.hold_us = i_now_us;
            end
            // too far ahead: give up the oldest numbers
            if (to_rel_far && !nxt.reset_pending) begin
              // The target in force is top + 1 once a reset was withdrawn.
              if (!cur.flushing || (cur.reset_pending ? !beyond_top[SEQ_W-1]
                                                      : !beyond_flush[SEQ_W-1])) begin
                nxt.flush_to = overflow_to;
              end
              nxt.flushing = 1'b1;
            end
          end
        end

      end

      // ------------------------------------------------------------------
      // Release one held frame, or give up missing numbers
      // ------------------------------------------------------------------
      OP_RELEASE: begin
        if (RELEASE_EN) begin
          if (!cur.take_any) begin
            if (!slot_moved && (first_held == '0 || held_below)) begin
              release_now    = 1'b1;
              win_rd_en      = 1'b1;
              nxt.held       = cur.held & ~slot_bit;
              nxt.held_count = cur.held_count - 1'b1;
              inc.lost       = SEQ_W'(first_held);
              nxt.rel        = rel_after;
            end else if (!slot_moved && cur.flushing) begin
              inc.lost = limit;
              nxt.rel  = target;
            end
            // target reached, from the distance rather than the new number
            if (!slot_moved && cur.flushing && (!release_now || held_reach)) begin
              nxt.flushing = 1'b0;
              if (cur.reset_pending) begin
                nxt.reset_pending = 1'b0;
                nxt.take_any      = 1'b1;
                nxt.hist          = '0;
              end else if (nxt.held_count != '0) begin
                nxt.hold_us = i_now_us;
              end
            end
          end
        end
      end

      // ------------------------------------------------------------------
      // Timeouts found by the scanner, checked again here
      // ------------------------------------------------------------------
      OP_TIMER: begin
        if (reset_due) begin
          irq        = 1'b1;
          inc.resets = 1'b1;
          if ((cur.held_count == '0) && !cur.flushing) begin
            nxt.take_any = 1'b1;
            nxt.hist     = '0;
          end else begin
            nxt.reset_pending = 1'b1;
            nxt.flushing      = 1'b1;
          end
        end else if (hold_due) begin
          nxt.flushing = 1'b1;
          nxt.flush_to = recov_next;
        end
      end

      // ------------------------------------------------------------------
      // Register access
      // ------------------------------------------------------------------
      OP_CFG: begin
        unique case (i_cfg_reg)
          RCV_CFG: cfg_rdata = {23'd0, cur.in_order, 2'd0, cur.hist_len};
          RCV_RESET: cfg_rdata = {16'd0, cur.reset_to};
          RCV_HOLD: cfg_rdata = {16'd0, cur.hold_to};
          RCV_STATUS: cfg_rdata = {2'd0, cur.held_count[5:0], 7'd0, cur.take_any, cur.recov};
          RCV_PASSED, RCV_DISC, RCV_OOO, RCV_ROGUE, RCV_LOST, RCV_TAGLES, RCV_RESETS: ;
          default: cfg_err = 1'b1;
        endcase
        if (i_cfg_write) begin
          unique case (i_cfg_reg)
            RCV_CFG: begin
              if ((new_len < HIST_MIN) || (32'(new_len) > MAX_HISTORY)) begin
                cfg_err = 1'b1;
              end else begin
                nxt.hist_len = new_len;
                nxt.in_order = i_cfg_wdata[8];
                inc.resets   = 1'b1;
                if ((cur.held_count == '0) && !cur.flushing) begin
                  nxt.take_any      = 1'b1;
                  nxt.reset_pending = 1'b0;
                  nxt.hist          = '0;
                end else begin
                  nxt.reset_pending = 1'b1;
                  nxt.flushing      = 1'b1;
                end
              end
            end
            RCV_RESET: nxt.reset_to = i_cfg_wdata[US_W-1:0];
            RCV_HOLD:  nxt.hold_to = i_cfg_wdata[US_W-1:0];
            default:   cfg_err = 1'b1;
          endcase
        end
      end

      default: ;
    endcase

    if (!i_op_valid) begin
      inc       = '0;
      verdict   = VERDICT_NONE;
      irq       = 1'b0;
      win_wr_en = 1'b0;
      win_rd_en = 1'b0;
    end
  end

  assign o_verdict     = verdict;
  assign o_cfg_rdata   = cfg_rdata;
  assign o_cfg_err     = cfg_err;
  assign o_irq         = irq;
  assign o_release     = release_now;
  assign o_inc         = inc;
  assign o_stale       = i_op_valid && (i_op == OP_RELEASE) && !cur.take_any && slot_moved;
  assign cur           = i_state;
  assign o_state       = nxt;
  assign o_win_wr_en   = win_wr_en;
  assign o_win_wr_addr = win_wr_addr;
  assign o_win_rd_en   = win_rd_en;

endmodule
