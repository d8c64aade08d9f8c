// ============================================================================
// rbt_gcl_engine.sv : gate control list with admin and oper banks
// ============================================================================
module rbt_gcl_engine
  import rbt_pkg::*;
  import rbt_gcl_pkg::*;
#(
    parameter int unsigned LEN       = 128,
    parameter int unsigned PAYLOAD_W = 10,
    parameter int unsigned IDX_W     = $clog2(LEN),
    parameter int unsigned NUM_W     = $clog2(LEN + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // raw time, the value sampled at this clock edge
    input logic [TIME_W-1:0] i_time_ns,
    input logic              i_time_step,

    // admin parameters, latched by i_commit
    input logic [    TIME_W-1:0] i_admin_base,
    input logic [INTERVAL_W-1:0] i_admin_cycle,
    input logic [INTERVAL_W-1:0] i_admin_ext,
    input logic [     NUM_W-1:0] i_admin_len,
    input logic [ PAYLOAD_W-1:0] i_idle_payload,
    input logic                  i_commit,

    // entry access, request held until ready
    input  logic                   i_mem_req,
    input  logic                   i_mem_write,
    input  bank_e                  i_mem_bank,
    input  logic  [     IDX_W-1:0] i_mem_idx,
    input  logic  [ PAYLOAD_W-1:0] i_mem_wpayload,
    input  logic  [INTERVAL_W-1:0] i_mem_winterval,
    output logic                   o_mem_ready,
    output logic  [ PAYLOAD_W-1:0] o_mem_rpayload,
    output logic  [INTERVAL_W-1:0] o_mem_rinterval,

    // admin bank scan, data one cycle after the read
    input  logic                  i_scan_rd,
    input  logic [     IDX_W-1:0] i_scan_idx,
    output logic [ PAYLOAD_W-1:0] o_scan_payload,
    output logic [INTERVAL_W-1:0] o_scan_interval,

    // list state
    output logic                  o_init_done,
    output logic [ PAYLOAD_W-1:0] o_payload,
    output logic [     IDX_W-1:0] o_entry_idx,
    output logic                  o_entry_start,
    output logic                  o_lead_valid,
    output logic [      OP_W-1:0] o_lead_operation,
    output logic                  o_running,
    output logic                  o_restarting,
    output logic                  o_computing,
    output logic                  o_pending,
    output logic [    TIME_W-1:0] o_change_time,
    output logic [    TIME_W-1:0] o_change_min,
    output logic                  o_refused,
    output logic                  o_swap,
    output logic                  o_copying,
    output logic [    TIME_W-1:0] o_oper_base,
    output logic [INTERVAL_W-1:0] o_oper_cycle,
    output logic [INTERVAL_W-1:0] o_oper_ext,
    output logic [     NUM_W-1:0] o_oper_len,

    // coming edges, for the guard band
    output logic              o_entry_end_valid,
    output logic [TIME_W-1:0] o_entry_end,
    output logic              o_cycle_end_valid,
    output logic [TIME_W-1:0] o_cycle_end,
    output logic              o_cycle_end_swap
);

  localparam int unsigned OFF_W = INTERVAL_W + 2;

  // The list runs this far ahead of the time, and its display queue shows
  // each edge when the time reaches it.
  localparam int unsigned LEAD_NS = 48;
  localparam int unsigned LANES = 3;

  typedef enum logic [2:0] {
    MODE_INIT,
    MODE_IDLE,
    MODE_RUN,
    MODE_RESTART,
    MODE_ALIGN
  } mode_e;

  typedef enum logic [2:0] {
    SU_IDLE,
    SU_SUM,
    SU_CLIP,
    SU_ADD_LO,
    SU_ADD_HI,
    SU_RECLIP
  } su_e;

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------
  mode_e                  mode_r;
  mode_e                  mode_nxt;
  su_e                    su_r;
  su_e                    su_nxt;

  // oper and pending parameters
  logic  [    TIME_W-1:0] oper_base_r;
  logic  [    TIME_W-1:0] oper_base_nxt;
  logic  [INTERVAL_W-1:0] oper_cycle_r;
  logic  [INTERVAL_W-1:0] oper_cycle_nxt;
  logic  [INTERVAL_W-1:0] oper_ext_r;
  logic  [INTERVAL_W-1:0] oper_ext_nxt;
  logic  [     NUM_W-1:0] oper_len_r;
  logic  [     NUM_W-1:0] oper_len_nxt;
  logic  [     OFF_W-1:0] cycle_len_r;
  logic  [     OFF_W-1:0] cycle_len_nxt;
  logic  [    TIME_W-1:0] pend_base_r;
  logic  [    TIME_W-1:0] pend_base_nxt;
  logic  [INTERVAL_W-1:0] pend_cycle_r;
  logic  [INTERVAL_W-1:0] pend_cycle_nxt;
  logic  [INTERVAL_W-1:0] pend_ext_r;
  logic  [INTERVAL_W-1:0] pend_ext_nxt;
  logic  [     NUM_W-1:0] pend_len_r;
  logic  [     NUM_W-1:0] pend_len_nxt;
  logic                   pending_r;
  logic                   pending_nxt;

  // oper list before a change, kept until the change is shown
  logic  [    TIME_W-1:0] prev_base_r;
  logic  [INTERVAL_W-1:0] prev_cycle_r;
  logic  [INTERVAL_W-1:0] prev_ext_r;
  logic  [     NUM_W-1:0] prev_len_r;
  logic                   prev_idle_r;

  // walker
  logic  [     IDX_W-1:0] idx_r;
  logic  [     IDX_W-1:0] idx_nxt;
  logic  [ PAYLOAD_W-1:0] payload_r;
  logic  [ PAYLOAD_W-1:0] payload_nxt;
  logic  [INTERVAL_W-1:0] cur_intv_r;
  logic  [INTERVAL_W-1:0] cur_intv_nxt;
  logic  [ PAYLOAD_W-1:0] next_pay_r;
  logic  [ PAYLOAD_W-1:0] next_pay_nxt;
  logic  [INTERVAL_W-1:0] next_intv_r;
  logic  [INTERVAL_W-1:0] next_intv_nxt;
  logic                   has_next_r;
  logic                   has_next_nxt;
  logic  [     OFF_W-1:0] start_off_r;
  logic  [     OFF_W-1:0] start_off_nxt;
  logic  [     OFF_W-1:0] end_off_r;
  logic  [     OFF_W-1:0] end_off_nxt;
  logic  [     OFF_W-1:0] sum_r;
  logic  [     OFF_W-1:0] sum_nxt;
  logic  [    TIME_W-1:0] cs_r;
  logic  [    TIME_W-1:0] cs_nxt;
  logic  [    HALF_W-1:0] cs_hi_inc_r;
  logic                   next_in_cycle_r;
  logic                   ent_hi_lt_r;
  logic                   ent_hi_eq_r;
  logic                   ent_lo_lt_r;
  logic                   ent_early;
  logic  [      HALF_W:0] su_lo_r;
  logic  [      HALF_W:0] su_lo_nxt;

  // the entry after the one set up, and the current entry, end at the cycle
  // end, as found by the last setup
  logic  [     OFF_W-1:0] next_end_r;
  logic                   next_pass_r;
  logic                   next_pass_nxt;
  logic                   cur_past_r;
  logic                   cur_past_nxt;

  // unclipped entry end, for an extension of the running cycle
  logic  [      HALF_W:0] open_lo_r;
  logic  [    TIME_W-1:0] open_edge;
  logic                   open_small_r;
  logic                   open_hi_lt_r;
  logic                   open_hi_eq_r;
  logic                   open_lo_lt_r;
  logic                   open_early;
  logic                   at_cycle_end;

  // time ahead of the sample, for every edge compare
  logic  [      HALF_W:0] lead_lo;
  logic  [    TIME_W-1:0] time_lead;

  // edge records for the display queue
  logic  [     LANES-1:0]                 rec_valid;
  logic  [     LANES-1:0][    KIND_W-1:0] rec_kind;
  logic  [     LANES-1:0][    TIME_W-1:0] rec_edge;
  logic  [     LANES-1:0][ PAYLOAD_W-1:0] rec_payload;
  logic  [     LANES-1:0][     IDX_W-1:0] rec_idx;
  logic                                   show_idle;
  logic  [ PAYLOAD_W-1:0]                 show_payload;
  logic                                   swap_waiting;
  logic                                   swap_due;
  logic                                   show_swap;
  logic                                   revert;
  logic                                   wait_first;
  logic                                   show_flush;
  logic                                   swap_made;

  // edges and their compare pipeline
  logic  [    TIME_W-1:0] ent_edge_r;
  logic  [    TIME_W-1:0] ent_edge_nxt;
  logic                   ent_vld_r;
  logic                   ent_vld_nxt;
  logic  [    TIME_W-1:0] cyc_edge_r;
  logic  [    TIME_W-1:0] cyc_edge_nxt;
  logic                   cyc_vld_r;
  logic                   cyc_vld_nxt;
  logic                   cyc_swap_r;
  logic                   cyc_swap_nxt;
  logic                   ce_start;
  logic                   ce_hold;
  logic                   ce_place;
  logic                   ce_abort;
  logic                   ce_load;
  logic  [    TIME_W-1:0] ce_edge;
  logic                   ce_edge_swap;
  logic                   ce_flush;
  logic                   ce_extend;
  logic  [    HALF_W-1:0] ce_extend_len;
  logic                   flush;
  logic                   cyc_flush;
  logic                   ent_hit;
  logic                   ent_compared;
  logic                   cyc_compared;
  logic                   cyc_hi_lt_r;
  logic                   cyc_hi_eq_r;
  logic                   cyc_lo_lt_r;
  logic                   cyc_early;
  logic                   cycle_clear;
  logic                   change_clear;
  logic                   ent_block;
  logic                   cyc_block;
  logic                   cyc_hit;
  logic                   swap_event;
  logic                   walking;
  logic                   step;
  logic                   aim_hit;
  logic                   change_hit;
  logic                   change_raw_hit;
  logic                   early_swap;
  logic                   now_swap;
  logic  [    TIME_W-1:0] aim_r;
  logic                   change_first_r;
  logic                   aim_reached;
  logic                   restart;

  // banks
  logic                   init_last;
  logic                   walk_rd;
  logic  [     IDX_W-1:0] walk_rd_idx;
  logic  [ PAYLOAD_W-1:0] oper_rpay;
  logic  [INTERVAL_W-1:0] oper_rintv;
  logic  [ PAYLOAD_W-1:0] e0_oper_pay;
  logic  [INTERVAL_W-1:0] e0_oper_intv;
  logic  [ PAYLOAD_W-1:0] e0_admin_pay;
  logic  [INTERVAL_W-1:0] e0_admin_intv;
  logic                   next_exists;

  // change time and restart
  logic                   calc_walk_rd;
  logic  [     IDX_W-1:0] calc_walk_idx;
  logic                   calc_start_load;
  logic  [    TIME_W-1:0] calc_start;
  logic                   calc_restart_done;
  logic  [     IDX_W-1:0] calc_restart_idx;
  logic  [ PAYLOAD_W-1:0] calc_restart_pay;
  logic  [INTERVAL_W-1:0] calc_restart_intv;
  logic                   calc_restart_lead_valid;
  logic  [      OP_W-1:0] calc_restart_lead;
  logic  [     OFF_W-1:0] calc_restart_off;
  logic                   calc_restart_ext;
  logic  [    TIME_W-1:0] calc_restart_time;
  logic                   calc_computing;
  logic                   calc_pending_set;
  logic  [    TIME_W-1:0] change_r;
  logic  [    TIME_W-1:0] change_nxt;
  logic  [    TIME_W-1:0] change_min;
  logic                   ce_refuse;
  logic                   ce_prior_extended;
  logic                   refused_r;

  // --------------------------------------------------------------------------
  // Free-running arithmetic
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    next_in_cycle_r <= has_next_r && (end_off_r < cycle_len_r);
  end

  // An extension moves only an entry end clipped at the nominal cycle end.
  // The unclipped end and its compare with the change time are kept ready
  // from the sum, so that the extension can load the new edge at once.
  assign open_edge = {
    open_lo_r[HALF_W] ? cs_hi_inc_r : cs_r[TIME_W-1:HALF_W], open_lo_r[HALF_W-1:0]
  };
  assign open_early = open_small_r && (open_hi_lt_r || (open_hi_eq_r && open_lo_lt_r));
  assign at_cycle_end = !(end_off_r < cycle_len_r);

  // An entry that a change meets at or before its start never runs, and a
  // cycle end at or after the change never comes.
  assign ent_early = ent_hi_lt_r || (ent_hi_eq_r && ent_lo_lt_r);
  assign cyc_early = cyc_hi_lt_r || (cyc_hi_eq_r && cyc_lo_lt_r);

  always_ff @(posedge i_clk) begin
    ent_hi_lt_r <= ent_edge_r[TIME_W-1:HALF_W] < change_r[TIME_W-1:HALF_W];
    ent_hi_eq_r <= ent_edge_r[TIME_W-1:HALF_W] == change_r[TIME_W-1:HALF_W];
    ent_lo_lt_r <= ent_edge_r[HALF_W-1:0] < change_r[HALF_W-1:0];
    cyc_hi_lt_r <= cyc_edge_r[TIME_W-1:HALF_W] < change_r[TIME_W-1:HALF_W];
    cyc_hi_eq_r <= cyc_edge_r[TIME_W-1:HALF_W] == change_r[TIME_W-1:HALF_W];
    cyc_lo_lt_r <= cyc_edge_r[HALF_W-1:0] < change_r[HALF_W-1:0];
  end

  // End offset of the entry after the one being set up, ready in SU_ADD_HI
  always_ff @(posedge i_clk) begin
    next_end_r <= OFF_W'(fast_sum(SUM_W'(end_off_r), SUM_W'(next_intv_r), 1'b0));
  end

  always_ff @(posedge i_clk) begin
    open_lo_r <= (HALF_W + 1)'(fast_sum(SUM_W'(cs_r[HALF_W-1:0]), SUM_W'(sum_r[HALF_W-1:0]), 1'b0));
    open_small_r <= (sum_r[OFF_W-1:HALF_W] == '0);
    open_hi_lt_r <= open_edge[TIME_W-1:HALF_W] < change_r[TIME_W-1:HALF_W];
    open_hi_eq_r <= open_edge[TIME_W-1:HALF_W] == change_r[TIME_W-1:HALF_W];
    open_lo_lt_r <= open_edge[HALF_W-1:0] < change_r[HALF_W-1:0];
  end

  // --------------------------------------------------------------------------
  // Edge compare, split over two cycles
  // --------------------------------------------------------------------------
  // The compares take the time LEAD_NS ahead of the sample. The high half
  // takes only the carry of the low half.
  assign lead_lo = (HALF_W + 1)'(fast_sum(SUM_W'(i_time_ns[HALF_W-1:0]), SUM_W'(LEAD_NS), 1'b0));
  assign time_lead = {
    lead_lo[HALF_W] ? increment(i_time_ns[TIME_W-1:HALF_W]) : i_time_ns[TIME_W-1:HALF_W],
    lead_lo[HALF_W-1:0]
  };

  rbt_gcl_edges u_edges (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_time_ns     (time_lead),
      .i_time_raw    (i_time_ns),
      .i_entry_valid (ent_vld_r),
      .i_entry_keep  (!flush && ent_vld_nxt),
      .i_entry_edge  (ent_edge_r),
      .o_entry_hit   (ent_hit),
      .o_entry_compared(ent_compared),
      .i_cycle_valid (cyc_vld_r),
      .i_cycle_keep  (!cyc_flush && cyc_vld_nxt),
      .i_cycle_edge  (cyc_edge_r),
      .o_cycle_hit   (cyc_hit),
      .o_cycle_compared(cyc_compared),
      .i_change_valid(pending_r),
      .i_change_keep (pending_nxt),
      .i_change      (change_r),
      .o_change_hit  (change_hit),
      .o_change_raw_hit(change_raw_hit),
      .i_aim_valid   (mode_r == MODE_ALIGN),
      .i_aim_keep    (mode_nxt == MODE_ALIGN),
      .i_aim         (aim_r),
      .o_aim_hit     (aim_hit)
  );

  assign walking = (mode_r == MODE_RUN) || (mode_r == MODE_ALIGN);
  assign step = i_time_step && (mode_r != MODE_INIT);

  // Every entry end before a cycle end gets its record first, because
  // after a move the lead time can pass an entry end and a cycle end just
  // behind it together. The current entry is passed at once when the setup
  // of the entry before it found that it ends at the cycle end, and
  // otherwise once its own end is set up and compared. An entry end reached
  // together with the cycle end goes with it only if the entry after it also
  // ends at the cycle end.
  assign cycle_clear = cur_past_r
                     || ((su_r == SU_IDLE)
                         && (!ent_vld_r || (ent_compared && (!ent_hit || next_pass_r))));

  // A change waits for the current entry end in the same way, and for the
  // cycle end to be compared, so that a cycle end before the change can go
  // with it. It does not wait for entry ends behind the one compared, which
  // under the time rule never lie before the change.
  assign change_clear = cyc_compared
                      && (cur_past_r || ((su_r == SU_IDLE) && (!ent_vld_r || ent_compared)));

  // While a change that the lead time has reached waits, no entry end or
  // cycle end at or after it is taken, so that records stay in time order.
  assign ent_block = (mode_r == MODE_RUN) && change_hit && !ent_early;
  assign cyc_block = (mode_r == MODE_RUN) && change_hit && !cyc_early;

  // The change time is compared on its own as well, so that a change placed
  // in the middle of a cycle is made before the placement has moved the
  // cycle end to it.
  // A running or idle list makes the change ahead of the time, and undoes it
  // if a step comes before the change is shown. With a step, or while a
  // restart waits for its target, the change is made only once the sampled
  // time itself has reached it, because the list restarts at once.
  // A port that runs no list also takes a step that stops short of the
  // change time ahead, because it has no list to restart.
  assign early_swap = ((cyc_hit && cyc_swap_r) || change_hit)
                    && ((mode_r == MODE_RUN && change_clear && !step)
                        || (mode_r == MODE_IDLE && !(step && change_raw_hit)));
  assign now_swap = change_raw_hit && (step || mode_r == MODE_ALIGN)
                  && (walking || mode_r == MODE_IDLE);
  assign swap_event = early_swap || now_swap;

  // The target of a restart is compared ahead of the time, and a change is
  // made ahead only from a running list. A change at or before the target
  // therefore keeps the list aligning until the time itself reaches the
  // change, which then restarts the new list.
  always_ff @(posedge i_clk) begin
    change_first_r <= !(aim_r < change_r);
  end

  assign aim_reached = (mode_r == MODE_ALIGN) && aim_hit && !step
                     && !(pending_r && change_first_r);

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------
  rbt_gcl_banks #(
      .LEN      (LEN),
      .PAYLOAD_W(PAYLOAD_W),
      .IDX_W    (IDX_W)
  ) u_banks (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_init                (mode_r == MODE_INIT),
      .o_init_last           (init_last),
      .i_swap                (swap_event),
      .i_revert              (revert),
      .i_shown               (show_swap),
      .i_swap_waiting        (swap_waiting),
      .o_copying             (o_copying),
      .i_mem_req             (i_mem_req),
      .i_mem_write           (i_mem_write),
      .i_mem_bank            (i_mem_bank),
      .i_mem_idx             (i_mem_idx),
      .i_mem_wpayload        (i_mem_wpayload),
      .i_mem_winterval       (i_mem_winterval),
      .o_mem_ready           (o_mem_ready),
      .o_mem_rpayload        (o_mem_rpayload),
      .o_mem_rinterval       (o_mem_rinterval),
      .i_scan_rd             (i_scan_rd),
      .i_scan_idx            (i_scan_idx),
      .o_scan_payload        (o_scan_payload),
      .o_scan_interval       (o_scan_interval),
      .i_walk_rd             (walk_rd),
      .i_walk_idx            (walk_rd_idx),
      .o_oper_payload        (oper_rpay),
      .o_oper_interval       (oper_rintv),
      .o_oper_first_payload  (e0_oper_pay),
      .o_oper_first_interval (e0_oper_intv),
      .o_admin_first_payload (e0_admin_pay),
      .o_admin_first_interval(e0_admin_intv)
  );

  // --------------------------------------------------------------------------
  // Change time and restart
  // --------------------------------------------------------------------------
  rbt_gcl_calc #(
      .LEN      (LEN),
      .PAYLOAD_W(PAYLOAD_W),
      .IDX_W    (IDX_W),
      .NUM_W    (NUM_W),
      .OFF_W    (OFF_W)
  ) u_calc (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_time_ns           (i_time_ns),
      .i_step              (step),
      .i_restart           (restart),
      .i_commit            (i_commit),
      .i_pending           (pending_r),
      .i_oper_base         (oper_base_r),
      .i_oper_cycle        (oper_cycle_r),
      .i_oper_len          (oper_len_r),
      .i_pend_base         (pend_base_r),
      .i_pend_cycle        (pend_cycle_r),
      .i_prior_extended    (ce_prior_extended),
      .o_walk_rd           (calc_walk_rd),
      .o_walk_idx          (calc_walk_idx),
      .i_oper_payload      (oper_rpay),
      .i_oper_interval     (oper_rintv),
      .o_start_load        (calc_start_load),
      .o_start             (calc_start),
      .o_restart_done      (calc_restart_done),
      .o_restart_idx       (calc_restart_idx),
      .o_restart_payload   (calc_restart_pay),
      .o_restart_interval  (calc_restart_intv),
      .o_restart_lead_valid(calc_restart_lead_valid),
      .o_restart_lead      (calc_restart_lead),
      .o_restart_offset    (calc_restart_off),
      .o_restart_extended  (calc_restart_ext),
      .o_restart_time      (calc_restart_time),
      .o_computing         (calc_computing),
      .o_pending_set       (calc_pending_set),
      .o_change_time       (change_r),
      .o_change_next       (change_nxt),
      .o_change_min        (change_min)
  );

  // --------------------------------------------------------------------------
  // Cycle end and pending change
  // --------------------------------------------------------------------------
  rbt_gcl_cycle u_cycle (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_start             (ce_start),
      .i_hold              (ce_hold),
      .i_place             (ce_place),
      .i_abort             (ce_abort),
      .i_cycle_start       (cs_r),
      .i_cycle_start_hi_inc(cs_hi_inc_r),
      .i_oper_cycle        (oper_cycle_r),
      .i_oper_ext          (oper_ext_r),
      .i_pending           (pending_r),
      .i_change_time       (change_r),
      .i_change_min        (change_min),
      .o_load              (ce_load),
      .o_edge              (ce_edge),
      .o_edge_swap         (ce_edge_swap),
      .o_flush             (ce_flush),
      .o_extend            (ce_extend),
      .o_extend_len        (ce_extend_len),
      .o_refuse            (ce_refuse),
      .o_prior_extended    (ce_prior_extended)
  );

  // --------------------------------------------------------------------------
  // Walker reads
  // --------------------------------------------------------------------------
  assign next_exists = (NUM_W'(idx_r) + 1'b1) < oper_len_r;

  always_comb begin
    walk_rd     = 1'b0;
    walk_rd_idx = idx_r + 1'b1;
    if (su_r == SU_SUM && next_exists) begin
      walk_rd = 1'b1;
    end
    if (calc_walk_rd) begin
      walk_rd     = 1'b1;
      walk_rd_idx = calc_walk_idx;
    end
  end

  // --------------------------------------------------------------------------
  // Main control
  // --------------------------------------------------------------------------
  always_comb begin
    mode_nxt        = mode_r;
    su_nxt          = su_r;
    oper_base_nxt   = oper_base_r;
    oper_cycle_nxt  = oper_cycle_r;
    oper_ext_nxt    = oper_ext_r;
    oper_len_nxt    = oper_len_r;
    cycle_len_nxt   = cycle_len_r;
    pend_base_nxt   = pend_base_r;
    pend_cycle_nxt  = pend_cycle_r;
    pend_ext_nxt    = pend_ext_r;
    pend_len_nxt    = pend_len_r;
    pending_nxt     = pending_r;
    idx_nxt         = idx_r;
    payload_nxt     = payload_r;
    cur_intv_nxt    = cur_intv_r;
    next_pay_nxt    = next_pay_r;
    next_intv_nxt   = next_intv_r;
    has_next_nxt    = has_next_r;
    start_off_nxt   = start_off_r;
    end_off_nxt     = end_off_r;
    sum_nxt         = sum_r;
    cs_nxt          = cs_r;
    ent_edge_nxt    = ent_edge_r;
    ent_vld_nxt     = ent_vld_r;
    cyc_edge_nxt    = cyc_edge_r;
    cyc_vld_nxt     = cyc_vld_r;
    cyc_swap_nxt    = cyc_swap_r;
    su_lo_nxt       = su_lo_r;
    next_pass_nxt   = next_pass_r;
    cur_past_nxt    = cur_past_r;
    flush           = 1'b0;
    cyc_flush       = 1'b0;
    restart         = 1'b0;
    ce_start        = 1'b0;
    ce_hold         = 1'b0;
    ce_place        = 1'b0;

    // ---- initialization sweep -------------------------------------------
    if (mode_r == MODE_INIT && init_last) begin
      mode_nxt = MODE_IDLE;
    end

    // ---- requests -------------------------------------------------------
    if (i_commit) begin
      pend_base_nxt  = i_admin_base;
      pend_cycle_nxt = i_admin_cycle;
      pend_ext_nxt   = i_admin_ext;
      pend_len_nxt   = i_admin_len;
    end

    // ---- events ---------------------------------------------------------
    // An edge met by the first sample of a step belongs to no position of
    // the list, so only a change falls through and the restart follows.
    if (swap_event) begin
      flush           = 1'b1;
      mode_nxt        = (mode_r == MODE_ALIGN) ? MODE_ALIGN : MODE_RUN;
      oper_base_nxt   = pend_base_r;
      oper_cycle_nxt  = pend_cycle_r;
      oper_ext_nxt    = pend_ext_r;
      oper_len_nxt    = pend_len_r;
      cycle_len_nxt   = OFF_W'(pend_cycle_r);
      pending_nxt     = 1'b0;
      cs_nxt          = change_r;
      idx_nxt         = '0;
      payload_nxt     = e0_admin_pay;
      cur_intv_nxt    = e0_admin_intv;
      start_off_nxt   = '0;
      ent_vld_nxt     = 1'b0;
      cyc_vld_nxt     = 1'b0;
      su_nxt          = SU_SUM;
      next_pass_nxt   = 1'b0;
      cur_past_nxt    = 1'b0;
      ce_start        = 1'b1;
    end else if (cyc_hit && !cyc_swap_r && walking && cycle_clear && !cyc_block && !step) begin
      flush           = 1'b1;
      cycle_len_nxt   = OFF_W'(oper_cycle_r);
      cs_nxt          = cyc_edge_r;
      idx_nxt         = '0;
      payload_nxt     = e0_oper_pay;
      cur_intv_nxt    = e0_oper_intv;
      start_off_nxt   = '0;
      ent_vld_nxt     = 1'b0;
      cyc_vld_nxt     = 1'b0;
      su_nxt          = SU_SUM;
      next_pass_nxt   = 1'b0;
      cur_past_nxt    = 1'b0;
      ce_start        = 1'b1;
    end else if (ent_hit && walking && !ent_block && !step) begin
      flush           = 1'b1;
      idx_nxt         = idx_r + 1'b1;
      payload_nxt     = next_pay_r;
      cur_intv_nxt    = next_intv_r;
      start_off_nxt   = end_off_r;
      ent_vld_nxt     = 1'b0;
      su_nxt          = SU_SUM;
      next_pass_nxt   = 1'b0;
      cur_past_nxt    = next_pass_r;
      ce_hold         = 1'b1;
    end else begin

      // ---- entry setup --------------------------------------------------
      case (su_r)
        SU_SUM: begin
          sum_nxt = OFF_W'(fast_sum(SUM_W'(start_off_r), SUM_W'(cur_intv_r), 1'b0));
          su_nxt  = SU_CLIP;
        end
        SU_CLIP: begin
          end_off_nxt  = (sum_r >= cycle_len_r) ? cycle_len_r : sum_r;
          has_next_nxt = next_exists;
          if (next_exists) begin
            next_pay_nxt  = oper_rpay;
            next_intv_nxt = oper_rintv;
          end
          su_nxt = SU_ADD_LO;
        end
        SU_ADD_LO: begin
          su_lo_nxt = (HALF_W + 1)
              '(fast_sum(SUM_W'(cs_r[HALF_W-1:0]), SUM_W'(end_off_r[HALF_W-1:0]), 1'b0));
          su_nxt = SU_ADD_HI;
        end
        SU_ADD_HI: begin
          // The end offset never passes the cycle time, so the high half
          // takes only the carry.
          ent_edge_nxt = {
            su_lo_r[HALF_W] ? cs_hi_inc_r : cs_r[TIME_W-1:HALF_W], su_lo_r[HALF_W-1:0]
          };
          ent_vld_nxt = next_in_cycle_r;
          next_pass_nxt = !(((NUM_W'(idx_r) + NUM_W'(2)) < oper_len_r)
                            && (next_end_r < cycle_len_r));
          su_nxt = SU_IDLE;
        end
        SU_RECLIP: begin
          end_off_nxt = (sum_r >= cycle_len_r) ? cycle_len_r : sum_r;
          su_nxt      = SU_ADD_LO;
        end
        default: ;
      endcase

      // ---- cycle end and pending change ---------------------------------
      if (ce_load) begin
        cyc_edge_nxt = ce_edge;
        cyc_swap_nxt = ce_edge_swap;
        cyc_vld_nxt  = 1'b1;
      end
      cyc_flush = ce_flush;
      if (ce_refuse) begin
        pending_nxt = 1'b0;
      end
      // The extension changes only an entry that reaches the nominal cycle
      // end. Its end is clipped again against the new length, or, once the
      // unclipped end is ready, set at once: the entry then ends on its own
      // interval before the change, or holds until it.
      if (ce_extend) begin
        cycle_len_nxt  = OFF_W'(ce_extend_len);
        next_pass_nxt  = 1'b0;
        cur_past_nxt   = 1'b0;
        case (su_r)
          SU_CLIP, SU_RECLIP: begin
            if (sum_r >= cycle_len_r) begin
              su_nxt = SU_RECLIP;
            end
          end
          SU_ADD_LO: begin
            if (at_cycle_end) begin
              ent_vld_nxt = 1'b0;
              su_nxt      = SU_RECLIP;
            end
          end
          SU_ADD_HI, SU_IDLE: begin
            if (at_cycle_end) begin
              ent_edge_nxt = open_edge;
              ent_vld_nxt  = has_next_r && open_early;
              end_off_nxt  = sum_r;
              su_nxt       = SU_IDLE;
            end
          end
          default: ;
        endcase
      end
    end

    // ---- change time and restart results --------------------------------
    if (calc_start_load) begin
      cs_nxt = calc_start;
    end
    // A restart into the extension leaves the entry unclipped until the
    // placement of the change extends the cycle.
    if (calc_restart_done) begin
      cycle_len_nxt   = calc_restart_ext ? '1 : OFF_W'(oper_cycle_r);
      idx_nxt         = calc_restart_idx;
      payload_nxt     = calc_restart_pay;
      cur_intv_nxt    = calc_restart_intv;
      start_off_nxt   = calc_restart_off;
      su_nxt          = SU_SUM;
      next_pass_nxt   = 1'b0;
      cur_past_nxt    = 1'b0;
      ce_start        = 1'b1;
      mode_nxt        = MODE_ALIGN;
    end
    // A restart aims at a time ahead of its sample and keeps the gates closed
    // until that time comes.
    if (aim_reached) begin
      mode_nxt = MODE_RUN;
    end
    if (calc_pending_set) begin
      pending_nxt = 1'b1;
    end

    // A new pending change is placed against the running cycle.
    if (pending_nxt && !pending_r) begin
      if (mode_r == MODE_IDLE) begin
        cyc_edge_nxt = change_nxt;
        cyc_swap_nxt = 1'b1;
        cyc_vld_nxt  = 1'b1;
        cyc_flush    = 1'b1;
      end else begin
        ce_place = walking;
      end
    end

    // ---- change undone --------------------------------------------------
    // A step before the change is shown brings back the old list with the
    // change pending, as if it had not been made.
    if (revert) begin
      oper_base_nxt  = prev_base_r;
      oper_cycle_nxt = prev_cycle_r;
      oper_ext_nxt   = prev_ext_r;
      oper_len_nxt   = prev_len_r;
      pending_nxt    = 1'b1;
    end

    // ---- time step ------------------------------------------------------
    // The list restarts from its new position. The change time is kept, but
    // a change time still being computed is computed again. A change that
    // falls due while a restarted list catches up also restarts it, because
    // the walk from the change time could take longer than the restart.
    if ((step && !wait_first && (walking || mode_r == MODE_RESTART))
        || (step && now_swap) || (swap_event && mode_r == MODE_ALIGN)) begin
      restart        = 1'b1;
      mode_nxt       = MODE_RESTART;
      su_nxt         = SU_IDLE;
      ent_vld_nxt    = 1'b0;
      cyc_vld_nxt    = 1'b0;
      next_pass_nxt  = 1'b0;
      cur_past_nxt   = 1'b0;
      flush          = 1'b1;
    end
  end

  assign ce_abort = restart;

  // A step undoes a change that is made but not shown, unless this sample
  // shows it. The first list of a port that ran no list starts at the change
  // time whatever the time did before it, so a step before that time leaves
  // it waiting as it is.
  assign wait_first = step && swap_waiting && !swap_due && prev_idle_r;
  assign revert = step && swap_waiting && !swap_due && !prev_idle_r;

  always_ff @(posedge i_clk) begin
    if (swap_event) begin
      prev_base_r  <= oper_base_r;
      prev_cycle_r <= oper_cycle_r;
      prev_ext_r   <= oper_ext_r;
      prev_len_r   <= oper_len_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_idle_r <= 1'b0;
    end else if (swap_event) begin
      prev_idle_r <= (mode_r == MODE_IDLE);
    end
  end

  // --------------------------------------------------------------------------
  // Edge records
  // --------------------------------------------------------------------------
  // Every edge that an event passes gets its own record, in time order, so
  // that the display queue can group the edges by the samples of the time
  // itself. An entry that a change meets at or before its start never runs
  // and gets none. A restart writes none, and the queue drops its records.
  always_comb begin
    logic [1:0] lane;
    lane        = '0;
    rec_valid   = '0;
    rec_kind    = '0;
    rec_edge    = '0;
    rec_payload = '0;
    rec_idx     = '0;
    if (!restart) begin
      if (calc_restart_done) begin
        rec_valid[lane]   = 1'b1;
        rec_kind[lane]    = KIND_FOUND;
        rec_edge[lane]    = calc_restart_time;
        rec_payload[lane] = calc_restart_pay;
        rec_idx[lane]     = calc_restart_idx;
        lane              = lane + 1'b1;
      end
      if (aim_reached) begin
        rec_valid[lane]   = 1'b1;
        rec_kind[lane]    = KIND_OPEN;
        rec_edge[lane]    = aim_r;
        rec_payload[lane] = payload_r;
        rec_idx[lane]     = idx_r;
        lane              = lane + 1'b1;
      end
      if (walking && ent_hit && !step && (swap_event ? ent_early : !ent_block)) begin
        rec_valid[lane]   = 1'b1;
        rec_kind[lane]    = KIND_ENTRY;
        rec_edge[lane]    = ent_edge_r;
        rec_payload[lane] = next_pay_r;
        rec_idx[lane]     = idx_r + 1'b1;
        lane              = lane + 1'b1;
      end
      if (walking && cycle_clear && cyc_hit && !cyc_swap_r && !step
          && (swap_event ? cyc_early : !cyc_block)) begin
        rec_valid[lane]   = 1'b1;
        rec_kind[lane]    = KIND_CYCLE;
        rec_edge[lane]    = cyc_edge_r;
        rec_payload[lane] = e0_oper_pay;
        rec_idx[lane]     = '0;
        lane              = lane + 1'b1;
      end
      if (swap_event) begin
        rec_valid[lane]   = 1'b1;
        rec_kind[lane]    = KIND_SWAP;
        rec_edge[lane]    = change_r;
        rec_payload[lane] = e0_admin_pay;
        rec_idx[lane]     = '0;
      end
    end
  end

  // A restart or an undone change drops every record. A change made in the
  // cycle of a restart, or shown by the sample of the step, is given at once.
  assign show_flush = restart || revert;
  assign swap_made  = restart && (swap_event || (swap_waiting && !revert));

  rbt_gcl_show #(
      .PAYLOAD_W(PAYLOAD_W),
      .IDX_W    (IDX_W),
      .LANES    (LANES)
  ) u_show (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_time_ns         (i_time_ns),
      .i_rec_valid       (rec_valid),
      .i_rec_kind        (rec_kind),
      .i_rec_edge        (rec_edge),
      .i_rec_payload     (rec_payload),
      .i_rec_idx         (rec_idx),
      .i_found_lead_valid(calc_restart_lead_valid),
      .i_found_lead      (calc_restart_lead),
      .i_change_time     (change_r),
      .i_flush           (show_flush),
      .i_restart         (restart),
      .i_swap_made       (swap_made),
      .i_entry_end_valid (ent_vld_r && (mode_r == MODE_RUN)),
      .i_entry_end       (ent_edge_r),
      .i_cycle_end_valid (cyc_vld_r),
      .i_cycle_end       (cyc_edge_r),
      .i_cycle_end_swap  (cyc_swap_r),
      .o_idle            (show_idle),
      .o_restarting      (o_restarting),
      .o_payload         (show_payload),
      .o_entry_idx       (o_entry_idx),
      .o_entry_start     (o_entry_start),
      .o_lead_valid      (o_lead_valid),
      .o_lead_operation  (o_lead_operation),
      .o_swap            (show_swap),
      .o_swap_waiting    (swap_waiting),
      .o_swap_due        (swap_due),
      .o_entry_end_valid (o_entry_end_valid),
      .o_entry_end       (o_entry_end),
      .o_cycle_end_valid (o_cycle_end_valid),
      .o_cycle_end       (o_cycle_end),
      .o_cycle_end_swap  (o_cycle_end_swap)
  );

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r        <= MODE_INIT;
      su_r          <= SU_IDLE;
      oper_base_r   <= '0;
      oper_cycle_r  <= '0;
      oper_ext_r    <= '0;
      oper_len_r    <= '0;
      cycle_len_r   <= '0;
      pending_r     <= 1'b0;
      idx_r         <= '0;
      payload_r     <= '0;
      has_next_r    <= 1'b0;
      refused_r     <= 1'b0;
      ent_vld_r     <= 1'b0;
      cyc_vld_r     <= 1'b0;
      cyc_swap_r    <= 1'b0;
      next_pass_r   <= 1'b0;
      cur_past_r    <= 1'b0;
    end else begin
      mode_r        <= mode_nxt;
      su_r          <= su_nxt;
      oper_base_r   <= oper_base_nxt;
      oper_cycle_r  <= oper_cycle_nxt;
      oper_ext_r    <= oper_ext_nxt;
      oper_len_r    <= oper_len_nxt;
      cycle_len_r   <= cycle_len_nxt;
      pending_r     <= pending_nxt;
      idx_r         <= idx_nxt;
      payload_r     <= payload_nxt;
      has_next_r    <= has_next_nxt;
      refused_r     <= ce_refuse;
      ent_vld_r     <= ent_vld_nxt;
      cyc_vld_r     <= cyc_vld_nxt;
      cyc_swap_r    <= cyc_swap_nxt;
      next_pass_r   <= next_pass_nxt;
      cur_past_r    <= cur_past_nxt;
    end
  end

  // Datapath registers need no reset: every use is qualified by reset state.
  always_ff @(posedge i_clk) begin
    pend_base_r  <= pend_base_nxt;
    pend_cycle_r <= pend_cycle_nxt;
    pend_ext_r   <= pend_ext_nxt;
    pend_len_r   <= pend_len_nxt;
    cur_intv_r   <= cur_intv_nxt;
    next_pay_r   <= next_pay_nxt;
    next_intv_r  <= next_intv_nxt;
    start_off_r  <= start_off_nxt;
    end_off_r    <= end_off_nxt;
    sum_r        <= sum_nxt;
    cs_r         <= cs_nxt;
    cs_hi_inc_r  <= increment(cs_r[TIME_W-1:HALF_W]);
    ent_edge_r   <= ent_edge_nxt;
    cyc_edge_r   <= cyc_edge_nxt;
    su_lo_r      <= su_lo_nxt;
    if (calc_restart_done) begin
      aim_r <= calc_restart_time;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  // The list state seen outside is that of the display queue. The change
  // time and its calculation are those of the engine, and the oper
  // parameters are the old ones while a change waits to be shown.
  assign o_init_done = (mode_r != MODE_INIT);
  assign o_payload = show_idle ? i_idle_payload : show_payload;
  assign o_running = !show_idle;
  assign o_computing = calc_computing;
  assign o_pending = pending_r || swap_waiting;
  assign o_change_time = change_r;
  assign o_change_min = change_min;
  assign o_refused = refused_r;
  assign o_swap = show_swap;
  assign o_oper_base = swap_waiting ? prev_base_r : oper_base_r;
  assign o_oper_cycle = swap_waiting ? prev_cycle_r : oper_cycle_r;
  assign o_oper_ext = swap_waiting ? prev_ext_r : oper_ext_r;
  assign o_oper_len = swap_waiting ? prev_len_r : oper_len_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_refuse_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ce_refuse |-> pending_r && walking);
  a_next_in_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      su_r == SU_ADD_HI |-> next_in_cycle_r == (has_next_r && (end_off_r < cycle_len_r)));
  a_commit_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                    i_commit |-> !pending_r && !calc_computing);
  a_commit_params :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                      i_commit |-> i_admin_cycle != '0 && i_admin_len != '0
                                                   && 32'(i_admin_len) <= LEN);
  a_idx_in_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walking |-> NUM_W'(idx_r) < oper_len_r);
  a_swap_needs_pend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cyc_vld_r && cyc_swap_r |-> pending_r);
  a_end_in_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                    su_r == SU_ADD_LO |-> end_off_r <= cycle_len_r);
  a_records_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                       restart |-> rec_valid == '0);
  a_reload_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ce_load && !ce_flush && cyc_vld_r |-> ce_edge == cyc_edge_r && !ce_edge_swap);
  a_passed_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                    cur_past_r && su_r == SU_ADD_HI |-> !next_in_cycle_r);
  a_walk_in_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     su_r == SU_SUM |-> start_off_r <= cycle_len_r);
`endif

endmodule
