// ============================================================================
// rbt_gcl_calc.sv : gate list change time and restart walk
// ============================================================================
module rbt_gcl_calc
  import rbt_pkg::*;
  import rbt_gcl_pkg::*;
#(
    parameter int unsigned LEN       = 128,
    parameter int unsigned PAYLOAD_W = 10,
    parameter int unsigned IDX_W     = $clog2(LEN),
    parameter int unsigned NUM_W     = $clog2(LEN + 1),
    parameter int unsigned OFF_W     = INTERVAL_W + 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [TIME_W-1:0] i_time_ns,
    input logic              i_step,
    input logic              i_restart,

    // list parameters
    input logic                  i_commit,
    input logic                  i_pending,
    input logic [    TIME_W-1:0] i_oper_base,
    input logic [INTERVAL_W-1:0] i_oper_cycle,
    input logic [     NUM_W-1:0] i_oper_len,
    input logic [    TIME_W-1:0] i_pend_base,
    input logic [INTERVAL_W-1:0] i_pend_cycle,
    input logic                  i_prior_extended,

    // walk reads of the oper bank, data one cycle after the read
    output logic                  o_walk_rd,
    output logic [     IDX_W-1:0] o_walk_idx,
    input  logic [ PAYLOAD_W-1:0] i_oper_payload,
    input  logic [INTERVAL_W-1:0] i_oper_interval,

    // restart results
    output logic                  o_start_load,
    output logic [    TIME_W-1:0] o_start,
    output logic                  o_restart_done,
    output logic [     IDX_W-1:0] o_restart_idx,
    output logic [ PAYLOAD_W-1:0] o_restart_payload,
    output logic [INTERVAL_W-1:0] o_restart_interval,
    output logic [     OFF_W-1:0] o_restart_offset,
    output logic                  o_restart_extended,
    output logic                  o_restart_lead_valid,
    output logic [      OP_W-1:0] o_restart_lead,
    output logic [    TIME_W-1:0] o_restart_time,

    // change time results
    output logic              o_computing,
    output logic              o_pending_set,
    output logic [TIME_W-1:0] o_change_time,
    output logic [TIME_W-1:0] o_change_next,
    output logic [TIME_W-1:0] o_change_min
);

  // The restart takes at most about 220 cycles (460 ns) with 128 entries:
  // the snapshot, 66 for the division, 3 for the extension test and one per
  // entry walked. The list needs a few more to set up its edges.
  localparam int unsigned AIM_LEAD_NS = 640;
  // A change time is valid at most 74 cycles (154 ns) after its sample and
  // is compared from the cycle after, so a time this far ahead of the sample
  // still lies ahead at its first compare.
  localparam int unsigned CHANGE_LEAD_NS = 256;

  typedef enum logic [4:0] {
    CALC_IDLE,
    CALC_RS_SUB,
    CALC_RS_SUB_HI,
    CALC_RS_DIV_GO,
    CALC_RS_DIV,
    CALC_RS_POS,
    CALC_RS_CS_LO,
    CALC_RS_CS_HI,
    CALC_RS_EXT_A,
    CALC_RS_EXT_B,
    CALC_RS_EXT,
    CALC_RS_WALK,
    CALC_RS_DONE,
    CALC_CH_SUB,
    CALC_CH_SUB_HI,
    CALC_CH_DIV_GO,
    CALC_CH_DIV,
    CALC_CH_BACK_LO,
    CALC_CH_BACK_HI,
    CALC_CH_FWD_LO,
    CALC_CH_FWD_HI
  } calc_e;

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------
  calc_e                  calc_r;
  calc_e                  calc_nxt;
  logic                   ch_req_r;
  logic                   ch_req_nxt;
  logic                   rs_req_r;
  logic                   rs_req_nxt;
  logic  [    TIME_W-1:0] change_r;
  logic  [    TIME_W-1:0] change_nxt;
  logic  [    TIME_W-1:0] min_r;

  // split arithmetic
  logic  [    TIME_W-1:0] snap_r;
  logic  [    TIME_W-1:0] snap_nxt;
  logic                   neg_r;
  logic                   neg_nxt;
  logic  [INTERVAL_W-1:0] pos_r;
  logic  [INTERVAL_W-1:0] pos_nxt;
  logic  [INTERVAL_W-1:0] wrap_pos_r;
  logic                   rem_zero_r;

  // restart target in the extension of the cycle before a pending change
  logic                   ext_r;
  logic                   ext_nxt;
  logic  [     OFF_W-1:0] walk_pos_r;
  logic  [     OFF_W-1:0] walk_pos_nxt;
  logic  [     OFF_W-1:0] pos_plus_r;
  logic  [    TIME_W-1:0] start_norm;
  logic  [    TIME_W-1:0] start_ext;
  logic  [    TIME_W-1:0] e_r;
  logic  [      HALF_W:0] e_back_lo_r;
  logic  [    HALF_W-1:0] e_hi_dec_r;

  // restart walk: read, data, sum and test stages
  logic                   walking;
  logic                   walk_rd;
  logic  [     IDX_W-1:0] walk_idx_r;
  logic                   walk_last_rd_r;
  logic                   read_vld_r;
  logic                   read_last_r;
  logic  [     IDX_W-1:0] read_idx_r;
  logic                   data_vld_r;
  logic                   data_last_r;
  logic  [     IDX_W-1:0] data_idx_r;
  logic  [ PAYLOAD_W-1:0] data_pay_r;
  logic  [INTERVAL_W-1:0] data_intv_r;
  logic                   sum_vld_r;
  logic                   sum_last_r;
  logic  [     IDX_W-1:0] sum_idx_r;
  logic  [ PAYLOAD_W-1:0] sum_pay_r;
  logic  [INTERVAL_W-1:0] sum_intv_r;
  logic  [     OFF_W-1:0] sum_start_r;
  logic  [     OFF_W-1:0] sum_end_r;
  logic                   walk_found;
  logic                   walk_done;
  logic                   walk_kept;
  logic                   test_vld_r;
  logic                   test_hit_r;
  logic                   test_tail_r;
  logic                   test_last_r;
  logic  [     IDX_W-1:0] test_idx_r;
  logic  [ PAYLOAD_W-1:0] test_pay_r;
  logic  [INTERVAL_W-1:0] test_intv_r;
  logic  [     OFF_W-1:0] test_start_r;

  // entry found and the operations met on the way
  logic                   found_r;
  logic  [     IDX_W-1:0] found_idx_r;
  logic  [ PAYLOAD_W-1:0] found_pay_r;
  logic  [INTERVAL_W-1:0] found_intv_r;
  logic  [     OFF_W-1:0] found_start_r;
  logic                   test_holds;
  logic                   before_vld_r;
  logic  [      OP_W-1:0] before_op_r;
  logic                   cycle_vld_r;
  logic  [      OP_W-1:0] cycle_op_r;

  // free-running arithmetic
  logic  [    TIME_W-1:0] base_sel_r;
  logic  [    TIME_W-1:0] now_q_r;
  logic  [    TIME_W-1:0] now_a_r;
  logic  [      HALF_W:0] ahead_lo_r;
  logic  [    HALF_W-1:0] ahead_hi_r;
  logic  [    HALF_W-1:0] ahead_hi_inc_r;
  logic  [    TIME_W-1:0] source;
  logic  [      HALF_W:0] dlo_a_r;
  logic  [      HALF_W:0] alo_a_r;
  logic  [    TIME_W-1:0] snap_b_r;
  logic                   neg_b_r;
  logic  [    HALF_W-1:0] dhi_b_r;
  logic  [    HALF_W-1:0] dlo_b_r;
  logic  [    HALF_W-1:0] ahi_b_r;
  logic  [    HALF_W-1:0] alo_b_r;
  logic  [    HALF_W-1:0] snap_hi_dec_r;
  logic  [      HALF_W:0] cs_back_r;
  logic  [      HALF_W:0] ch_back_r;
  logic  [      HALF_W:0] ch_fwd_r;
  logic  [    HALF_W-1:0] change_hi_inc_r;

  // divider
  logic                   div_start;
  logic  [    TIME_W-1:0] div_dividend;
  logic  [INTERVAL_W-1:0] div_divisor;
  logic                   div_done;
  // Only the remainder is used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   div_busy;
  logic  [    TIME_W-1:0] div_quotient;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [INTERVAL_W-1:0] div_remainder;

  // --------------------------------------------------------------------------
  // Free-running arithmetic
  // --------------------------------------------------------------------------
  // Every sum below is computed each cycle from registers, and the sequencer
  // waits for the stage it needs. No adder sits behind a state decode.
  //
  // Both calculations work from a time ahead of their sample rather than
  // from the sample itself. A restart walk then ends before that time comes,
  // however short the entries are, and the list resumes there without
  // catching up. A change time is then found among the cycle starts that
  // still lie ahead when the calculation ends.
  assign source = {ahead_lo_r[HALF_W] ? ahead_hi_inc_r : ahead_hi_r, ahead_lo_r[HALF_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (calc_r == CALC_IDLE) begin
      base_sel_r <= rs_req_r ? i_oper_base : i_pend_base;
    end
    now_q_r <= i_time_ns;
    ahead_lo_r <= (HALF_W + 1)'(fast_sum(
        SUM_W'(now_q_r[HALF_W-1:0]), SUM_W'(rs_req_r ? AIM_LEAD_NS : CHANGE_LEAD_NS), 1'b0
    ));
    ahead_hi_r <= now_q_r[TIME_W-1:HALF_W];
    ahead_hi_inc_r <= increment(now_q_r[TIME_W-1:HALF_W]);
    now_a_r <= source;
    dlo_a_r <= (HALF_W + 1)'(fast_diff(SUM_W'(source[HALF_W-1:0]), SUM_W'(base_sel_r[HALF_W-1:0])));
    alo_a_r <= (HALF_W + 1)'(fast_diff(SUM_W'(base_sel_r[HALF_W-1:0]), SUM_W'(source[HALF_W-1:0])));
    snap_b_r <= now_a_r;
    {neg_b_r, dhi_b_r} <= (HALF_W + 1)'(fast_sum(
        SUM_W'(now_a_r[TIME_W-1:HALF_W]),
        SUM_W'(~{1'b0, base_sel_r[TIME_W-1:HALF_W]}),
        !dlo_a_r[HALF_W]
    ));
    ahi_b_r <= HALF_W'(fast_sum(
        SUM_W'(base_sel_r[TIME_W-1:HALF_W]), SUM_W'(~now_a_r[TIME_W-1:HALF_W]), !alo_a_r[HALF_W]
    ));
    dlo_b_r <= dlo_a_r[HALF_W-1:0];
    alo_b_r <= alo_a_r[HALF_W-1:0];
    snap_hi_dec_r <= decrement(snap_r[TIME_W-1:HALF_W]);
    cs_back_r <= (HALF_W + 1)'(fast_diff(SUM_W'(snap_r[HALF_W-1:0]), SUM_W'(pos_r)));
    ch_back_r <= (HALF_W + 1)'(fast_diff(SUM_W'(snap_r[HALF_W-1:0]), SUM_W'(div_remainder)));
    wrap_pos_r <= INTERVAL_W'(fast_diff(SUM_W'(i_oper_cycle), SUM_W'(div_remainder)));
    rem_zero_r <= (div_remainder == '0);
    ch_fwd_r <= (HALF_W + 1)'(fast_sum(SUM_W'(change_r[HALF_W-1:0]), SUM_W'(i_pend_cycle), 1'b0));
    change_hi_inc_r <= increment(change_r[TIME_W-1:HALF_W]);
    pos_plus_r <= OFF_W'(fast_sum(SUM_W'(pos_r), SUM_W'(i_oper_cycle), 1'b0));
    e_r <= start_norm;
    e_back_lo_r <= (HALF_W + 1)'(fast_diff(SUM_W'(e_r[HALF_W-1:0]), SUM_W'(i_oper_cycle)));
    e_hi_dec_r <= decrement(e_r[TIME_W-1:HALF_W]);
  end

  // --------------------------------------------------------------------------
  // Divider
  // --------------------------------------------------------------------------
  rbt_divider #(
      .DIVIDEND_W(TIME_W),
      .DIVISOR_W (INTERVAL_W)
  ) u_divider (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (div_start),
      .i_dividend (div_dividend),
      .i_divisor  (div_divisor),
      .o_busy     (div_busy),
      .o_done     (div_done),
      .o_quotient (div_quotient),
      .o_remainder(div_remainder)
  );

  // --------------------------------------------------------------------------
  // Restart walk
  // --------------------------------------------------------------------------
  // One entry is read per cycle. Its data is registered before the sum,
  // because the bank select sits behind the RAM output. Reads run ahead of
  // the test, and the entries past the last one that starts in the cycle are
  // dropped. The test of an entry is registered behind its sum, so the sum
  // stage may take one entry past that one, which is dropped with the rest.
  // The walk goes on past the entry found to the end of the cycle, so that
  // the hold can be taken from the last operation of the cycle when no
  // operation lies at or before that entry. This costs no time against the
  // longest walk, which reads the whole list.
  assign walking = (calc_r == CALC_RS_WALK);
  assign walk_rd = walking && !walk_last_rd_r;
  assign walk_found = test_vld_r && test_hit_r && !found_r;
  assign walk_done = test_vld_r && test_tail_r;
  assign walk_kept = walking || (calc_r == CALC_RS_DONE);
  assign test_holds = moves_hold(test_pay_r[PAYLOAD_W-1-:OP_W]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_vld_r <= 1'b0;
      data_vld_r <= 1'b0;
      sum_vld_r  <= 1'b0;
      test_vld_r <= 1'b0;
    end else begin
      read_vld_r <= walk_rd;
      data_vld_r <= read_vld_r && walking;
      sum_vld_r  <= data_vld_r && walking && !walk_done;
      test_vld_r <= sum_vld_r && walking && !walk_done;
    end
  end

  // In the extension the walk ends at the entry found, and the entries past
  // the nominal cycle end count.
  always_ff @(posedge i_clk) begin
    test_tail_r <= sum_last_r
        || (ext_r ? sum_end_r > walk_pos_r : sum_end_r >= OFF_W'(i_oper_cycle));
    test_hit_r <= sum_end_r > walk_pos_r || sum_last_r
        || (!ext_r && sum_end_r >= OFF_W'(i_oper_cycle));
    test_last_r <= sum_last_r;
    test_idx_r <= sum_idx_r;
    test_pay_r <= sum_pay_r;
    test_intv_r <= sum_intv_r;
    test_start_r <= sum_start_r;
  end

  always_ff @(posedge i_clk) begin
    if (!walking) begin
      walk_idx_r     <= '0;
      walk_last_rd_r <= 1'b0;
    end else if (walk_rd) begin
      walk_idx_r     <= walk_idx_r + 1'b1;
      walk_last_rd_r <= (NUM_W'(walk_idx_r) + 1'b1) >= i_oper_len;
    end
    read_idx_r  <= walk_idx_r;
    read_last_r <= (NUM_W'(walk_idx_r) + 1'b1) >= i_oper_len;
    data_idx_r  <= read_idx_r;
    data_last_r <= read_last_r;
    data_pay_r  <= i_oper_payload;
    data_intv_r <= i_oper_interval;
    if (!walking) begin
      sum_end_r <= '0;
    end else if (data_vld_r && !walk_done) begin
      sum_end_r   <= sum_end_r + OFF_W'(data_intv_r);
      sum_start_r <= sum_end_r;
      sum_last_r  <= data_last_r;
      sum_idx_r   <= data_idx_r;
      sum_pay_r   <= data_pay_r;
      sum_intv_r  <= data_intv_r;
    end
  end

  // The last hold or release at or before the entry found, and in the cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !walk_kept) begin
      found_r      <= 1'b0;
      before_vld_r <= 1'b0;
      cycle_vld_r  <= 1'b0;
    end else if (walking && test_vld_r) begin
      if (walk_found) begin
        found_r <= 1'b1;
      end
      if (!found_r && test_holds) begin
        before_vld_r <= 1'b1;
      end
      if (test_holds) begin
        cycle_vld_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (walking && walk_found) begin
      found_idx_r   <= test_idx_r;
      found_pay_r   <= test_pay_r;
      found_intv_r  <= test_intv_r;
      found_start_r <= test_start_r;
    end
    if (walking && test_vld_r && !found_r && test_holds) begin
      before_op_r <= test_pay_r[PAYLOAD_W-1-:OP_W];
    end
    if (walking && test_vld_r && test_holds) begin
      cycle_op_r <= test_pay_r[PAYLOAD_W-1-:OP_W];
    end
  end

  // --------------------------------------------------------------------------
  // Change time and restart
  // --------------------------------------------------------------------------
  always_comb begin
    calc_nxt       = calc_r;
    ext_nxt        = ext_r;
    walk_pos_nxt   = walk_pos_r;
    ch_req_nxt     = ch_req_r;
    rs_req_nxt     = rs_req_r;
    change_nxt     = change_r;
    snap_nxt       = snap_r;
    neg_nxt        = neg_r;
    pos_nxt        = pos_r;
    div_start      = 1'b0;
    div_dividend   = neg_b_r ? {ahi_b_r, alo_b_r} : {dhi_b_r, dlo_b_r};
    div_divisor    = i_oper_cycle;
    o_start_load   = 1'b0;
    o_restart_done = 1'b0;
    o_pending_set  = 1'b0;

    if (i_commit) begin
      ch_req_nxt = 1'b1;
    end

    case (calc_r)
      CALC_IDLE: begin
        if (rs_req_r) begin
          calc_nxt = CALC_RS_SUB;
        end else if (ch_req_r && !i_pending) begin
          calc_nxt = CALC_CH_SUB;
        end
      end

      // restart: position = (now - base) mod cycle
      CALC_RS_SUB: begin
        ext_nxt  = 1'b0;
        calc_nxt = CALC_RS_SUB_HI;
      end
      CALC_RS_SUB_HI: begin
        calc_nxt = CALC_RS_DIV_GO;
      end
      CALC_RS_DIV_GO: begin
        snap_nxt  = snap_b_r;
        neg_nxt   = neg_b_r;
        div_start = 1'b1;
        calc_nxt  = CALC_RS_DIV;
      end
      CALC_RS_DIV: begin
        if (div_done) begin
          calc_nxt = CALC_RS_POS;
        end
      end
      CALC_RS_POS: begin
        if (neg_r && !rem_zero_r) begin
          pos_nxt = wrap_pos_r;
        end else begin
          pos_nxt = div_remainder;
        end
        calc_nxt = CALC_RS_CS_LO;
      end
      CALC_RS_CS_LO: begin
        calc_nxt = CALC_RS_CS_HI;
      end
      CALC_RS_CS_HI: begin
        o_start_load = 1'b1;
        walk_pos_nxt = OFF_W'(pos_r);
        calc_nxt     = CALC_RS_EXT_A;
      end

      // A target in the extension of the cycle before a pending change
      // belongs to that cycle. Its start moves back one cycle, and its
      // position forward by one.
      CALC_RS_EXT_A: begin
        calc_nxt = CALC_RS_EXT_B;
      end
      CALC_RS_EXT_B: begin
        calc_nxt = CALC_RS_EXT;
      end
      CALC_RS_EXT: begin
        if (i_pending && i_prior_extended) begin
          o_start_load = 1'b1;
          ext_nxt      = 1'b1;
          walk_pos_nxt = pos_plus_r;
        end
        calc_nxt = CALC_RS_WALK;
      end
      CALC_RS_WALK: begin
        if (walk_done) begin
          calc_nxt = CALC_RS_DONE;
        end
      end
      CALC_RS_DONE: begin
        o_restart_done = 1'b1;
        rs_req_nxt     = 1'b0;
        calc_nxt       = CALC_IDLE;
      end

      // change time: base if ahead, else the next cycle start ahead
      CALC_CH_SUB: begin
        calc_nxt = CALC_CH_SUB_HI;
      end
      CALC_CH_SUB_HI: begin
        calc_nxt = CALC_CH_DIV_GO;
      end
      CALC_CH_DIV_GO: begin
        snap_nxt = snap_b_r;
        if (neg_b_r || {dhi_b_r, dlo_b_r} == '0) begin
          change_nxt    = i_pend_base;
          o_pending_set = 1'b1;
          ch_req_nxt    = 1'b0;
          calc_nxt      = CALC_IDLE;
        end else begin
          div_divisor = i_pend_cycle;
          div_start   = 1'b1;
          calc_nxt    = CALC_CH_DIV;
        end
      end
      CALC_CH_DIV: begin
        if (div_done) begin
          calc_nxt = CALC_CH_BACK_LO;
        end
      end
      CALC_CH_BACK_LO: begin
        pos_nxt  = div_remainder;
        calc_nxt = CALC_CH_BACK_HI;
      end
      CALC_CH_BACK_HI: begin
        change_nxt = {
          ch_back_r[HALF_W] ? snap_hi_dec_r : snap_r[TIME_W-1:HALF_W], ch_back_r[HALF_W-1:0]
        };
        if (pos_r == '0) begin
          o_pending_set = 1'b1;
          ch_req_nxt    = 1'b0;
          calc_nxt      = CALC_IDLE;
        end else begin
          calc_nxt = CALC_CH_FWD_LO;
        end
      end
      CALC_CH_FWD_LO: begin
        calc_nxt = CALC_CH_FWD_HI;
      end
      CALC_CH_FWD_HI: begin
        change_nxt = {
          ch_fwd_r[HALF_W] ? change_hi_inc_r : change_r[TIME_W-1:HALF_W], ch_fwd_r[HALF_W-1:0]
        };
        o_pending_set = 1'b1;
        ch_req_nxt = 1'b0;
        calc_nxt = CALC_IDLE;
      end
      default: calc_nxt = CALC_IDLE;
    endcase

    // A time step abandons the calculation under way, which a change time
    // finished in this cycle survives. A restart then comes first.
    if (i_step && calc_r != CALC_IDLE) begin
      calc_nxt = CALC_IDLE;
    end
    if (i_restart) begin
      rs_req_nxt = 1'b1;
      calc_nxt   = CALC_IDLE;
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      calc_r   <= CALC_IDLE;
      ext_r    <= 1'b0;
      ch_req_r <= 1'b0;
      rs_req_r <= 1'b0;
      change_r <= '0;
      min_r    <= '0;
    end else begin
      calc_r   <= calc_nxt;
      ext_r    <= ext_nxt;
      ch_req_r <= ch_req_nxt;
      rs_req_r <= rs_req_nxt;
      change_r <= change_nxt;
      if (o_pending_set) begin
        min_r <= snap_nxt;
      end
    end
  end

  // Datapath registers need no reset: every use is qualified by reset state.
  always_ff @(posedge i_clk) begin
    snap_r     <= snap_nxt;
    neg_r      <= neg_nxt;
    pos_r      <= pos_nxt;
    walk_pos_r <= walk_pos_nxt;
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign o_walk_rd = walk_rd;
  assign o_walk_idx = walk_idx_r;
  assign start_norm = {
    cs_back_r[HALF_W] ? snap_hi_dec_r : snap_r[TIME_W-1:HALF_W], cs_back_r[HALF_W-1:0]
  };
  assign start_ext = {
    e_back_lo_r[HALF_W] ? e_hi_dec_r : e_r[TIME_W-1:HALF_W], e_back_lo_r[HALF_W-1:0]
  };
  assign o_start = ext_nxt ? start_ext : start_norm;
  assign o_restart_idx = found_idx_r;
  assign o_restart_payload = found_pay_r;
  assign o_restart_interval = found_intv_r;
  assign o_restart_offset = found_start_r;
  assign o_restart_extended = ext_r;
  assign o_restart_lead_valid = before_vld_r || cycle_vld_r;
  assign o_restart_lead = before_vld_r ? before_op_r : cycle_op_r;
  assign o_restart_time = snap_r;
  assign o_computing = ch_req_r;
  assign o_change_time = change_r;
  assign o_change_next = change_nxt;
  assign o_change_min = min_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_wrap_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      calc_r == CALC_RS_POS
      |-> wrap_pos_r == i_oper_cycle - div_remainder && rem_zero_r == (div_remainder == '0));
  a_walk_in_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_rd |-> NUM_W'(walk_idx_r) < i_oper_len);
  a_walk_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) test_vld_r && test_last_r |-> walk_done);
  a_extension_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walking && ext_r |-> i_pending);
  a_found_by_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_restart_done |-> found_r);
  a_change_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pending_set |-> change_nxt >= snap_nxt);
  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_restart_done && o_pending_set));
`endif

endmodule
