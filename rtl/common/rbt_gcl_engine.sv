// ============================================================================
// rbt_gcl_engine.sv : gate control list with admin and oper banks
// ============================================================================
module rbt_gcl_engine
  import rbt_pkg::*;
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
    output logic                  o_running,
    output logic                  o_restarting,
    output logic                  o_computing,
    output logic                  o_pending,
    output logic [    TIME_W-1:0] o_change_time,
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

  localparam int unsigned HALF_W = TIME_W / 2;
  localparam int unsigned ENTRY_W = PAYLOAD_W + INTERVAL_W;
  localparam int unsigned OFF_W = INTERVAL_W + 2;

  typedef enum logic [1:0] {
    MODE_INIT,
    MODE_IDLE,
    MODE_RUN,
    MODE_RESTART
  } mode_e;

  typedef enum logic [4:0] {
    CALC_IDLE,
    CALC_RS_SUB,
    CALC_RS_SUB_HI,
    CALC_RS_DIV_GO,
    CALC_RS_DIV,
    CALC_RS_POS,
    CALC_RS_CS_LO,
    CALC_RS_CS_HI,
    CALC_RS_WALK_RD,
    CALC_RS_WALK_ADD,
    CALC_RS_WALK_CMP,
    CALC_CH_SUB,
    CALC_CH_SUB_HI,
    CALC_CH_DIV_GO,
    CALC_CH_DIV,
    CALC_CH_BACK_LO,
    CALC_CH_BACK_HI,
    CALC_CH_FWD_LO,
    CALC_CH_FWD_HI
  } calc_e;

  typedef enum logic [2:0] {
    SU_IDLE,
    SU_SUM,
    SU_CLIP,
    SU_ADD_LO,
    SU_ADD_HI
  } su_e;

  typedef enum logic [2:0] {
    CE_IDLE,
    CE_ADD_LO,
    CE_ADD_HI,
    CE_SUB_LO,
    CE_SUB_HI,
    CE_DECIDE
  } ce_e;

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------
  mode_e                  mode_r;
  mode_e                  mode_nxt;
  calc_e                  calc_r;
  calc_e                  calc_nxt;
  su_e                    su_r;
  su_e                    su_nxt;
  ce_e                    ce_r;
  ce_e                    ce_nxt;

  // lists
  logic                   oper_bank_r;
  logic                   oper_bank_nxt;
  logic  [     IDX_W-1:0] init_idx_r;
  logic  [     IDX_W-1:0] init_idx_nxt;
  logic  [ PAYLOAD_W-1:0] e0_oper_pay_r;
  logic  [ PAYLOAD_W-1:0] e0_oper_pay_nxt;
  logic  [INTERVAL_W-1:0] e0_oper_intv_r;
  logic  [INTERVAL_W-1:0] e0_oper_intv_nxt;
  logic  [ PAYLOAD_W-1:0] e0_admin_pay_r;
  logic  [ PAYLOAD_W-1:0] e0_admin_pay_nxt;
  logic  [INTERVAL_W-1:0] e0_admin_intv_r;
  logic  [INTERVAL_W-1:0] e0_admin_intv_nxt;

  // oper and pending parameters
  logic  [    TIME_W-1:0] oper_base_r;
  logic  [    TIME_W-1:0] oper_base_nxt;
  logic  [INTERVAL_W-1:0] oper_cycle_r;
  logic  [INTERVAL_W-1:0] oper_cycle_nxt;
  logic  [INTERVAL_W-1:0] oper_ext_r;
  logic  [INTERVAL_W-1:0] oper_ext_nxt;
  logic  [     NUM_W-1:0] oper_len_r;
  logic  [     NUM_W-1:0] oper_len_nxt;
  logic  [  INTERVAL_W:0] oper_reach_r;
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
  logic  [    TIME_W-1:0] change_r;
  logic  [    TIME_W-1:0] change_nxt;
  logic                   ch_req_r;
  logic                   ch_req_nxt;
  logic                   rs_req_r;
  logic                   rs_req_nxt;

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
  logic  [    HALF_W-1:0] cs_hi_inc_r;

  // free-running arithmetic
  logic  [    TIME_W-1:0] base_sel_r;
  logic  [    TIME_W-1:0] now_q_r;
  logic  [    TIME_W-1:0] now_a_r;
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
  logic  [      HALF_W:0] ce_add_r;
  logic  [      HALF_W:0] ce_sub_r;
  logic  [    TIME_W-1:0] cs_nxt;
  logic                   entry_start_r;
  logic                   entry_start_nxt;
  logic                   swap_r;
  logic                   swap_nxt;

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
  logic  [    TIME_W-1:0] cyc_norm_r;
  logic  [    TIME_W-1:0] cyc_norm_nxt;
  logic                   ent_hi_gt_r;
  logic                   ent_hi_eq_r;
  logic                   ent_lo_ge_r;
  logic                   ent_cmp_vld_r;
  logic                   cyc_hi_gt_r;
  logic                   cyc_hi_eq_r;
  logic                   cyc_lo_ge_r;
  logic                   cyc_cmp_vld_r;
  logic                   flush;
  logic                   cyc_flush;
  logic                   ent_hit;
  logic                   cyc_hit;

  // split arithmetic
  logic  [    TIME_W-1:0] snap_r;
  logic  [    TIME_W-1:0] snap_nxt;
  logic                   neg_r;
  logic                   neg_nxt;
  logic  [INTERVAL_W-1:0] pos_r;
  logic  [INTERVAL_W-1:0] pos_nxt;
  logic  [INTERVAL_W-1:0] wrap_pos_r;
  logic                   next_in_cycle_r;
  logic                   rem_zero_r;
  logic  [    TIME_W-1:0] delta_r;
  logic  [    TIME_W-1:0] delta_nxt;
  logic                   delta_neg_r;
  logic                   delta_neg_nxt;
  logic  [      HALF_W:0] su_lo_r;
  logic  [      HALF_W:0] su_lo_nxt;

  // restart walk
  logic  [     IDX_W-1:0] walk_idx_r;
  logic  [     IDX_W-1:0] walk_idx_nxt;
  logic  [     OFF_W-1:0] walk_acc_r;
  logic  [     OFF_W-1:0] walk_acc_nxt;
  logic  [     OFF_W-1:0] walk_sum_r;
  logic  [     OFF_W-1:0] walk_sum_nxt;
  logic  [ PAYLOAD_W-1:0] walk_pay_r;
  logic  [ PAYLOAD_W-1:0] walk_pay_nxt;
  logic  [INTERVAL_W-1:0] walk_intv_r;
  logic  [INTERVAL_W-1:0] walk_intv_nxt;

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

  // copy of the new oper list into the admin bank after a change
  logic                   copy_r;
  logic                   copy_nxt;
  logic  [     IDX_W-1:0] copy_idx_r;
  logic  [     IDX_W-1:0] copy_idx_nxt;
  logic                   copy_wr_r;
  logic                   copy_wr_nxt;
  logic  [     IDX_W-1:0] copy_wr_idx_r;
  logic  [     IDX_W-1:0] copy_wr_idx_nxt;
  logic                   copy_rd;

  // memory access
  logic                   mem_busy_r;
  logic                   mem_busy_nxt;
  logic                   mem_ready_r;
  logic                   mem_ready_nxt;
  logic                   mem_rd_bank_r;
  logic                   mem_rd_bank_nxt;
  logic                   mem_grant;
  logic                   mem_phys;
  logic                   scan_phys_r;

  // RAM ports, physical banks 0 and 1
  logic  [           1:0] ram_we;
  logic  [     IDX_W-1:0] ram_waddr         [2];
  logic  [   ENTRY_W-1:0] ram_wdata         [2];
  logic  [           1:0] ram_re;
  logic  [     IDX_W-1:0] ram_raddr         [2];
  logic  [   ENTRY_W-1:0] ram_rdata         [2];

  // walker reads of the oper bank
  logic                   walk_rd;
  logic  [     IDX_W-1:0] walk_rd_idx;
  logic  [   ENTRY_W-1:0] oper_rdata;
  logic  [ PAYLOAD_W-1:0] oper_rpay;
  logic  [INTERVAL_W-1:0] oper_rintv;
  logic                   admin_phys;

  logic                   next_exists;
  logic                   at_last;

  // Carries come from prefix ANDs, which keeps the increment of the high half
  // shallow.
  function automatic logic [HALF_W-1:0] increment(input logic [HALF_W-1:0] value);
    logic [HALF_W-1:0] carry;
    carry[0] = 1'b1;
    for (int i = 1; i < HALF_W; i++) begin
      carry[i] = &(value | ~((HALF_W'(1) << i) - 1'b1));
    end
    return value ^ carry;
  endfunction

  function automatic logic [HALF_W-1:0] decrement(input logic [HALF_W-1:0] value);
    logic [HALF_W-1:0] borrow;
    borrow[0] = 1'b1;
    for (int i = 1; i < HALF_W; i++) begin
      borrow[i] = ~|(value & ((HALF_W'(1) << i) - 1'b1));
    end
    return value ^ borrow;
  endfunction

  // --------------------------------------------------------------------------
  // Free-running arithmetic
  // --------------------------------------------------------------------------
  // Every sum below is computed each cycle from registers, and the sequencers
  // wait for the stage they need. No adder sits behind a state decode.
  always_ff @(posedge i_clk) begin
    if (calc_r == CALC_IDLE) begin
      base_sel_r <= rs_req_r ? oper_base_r : pend_base_r;
    end
    now_q_r <= i_time_ns;
    now_a_r <= now_q_r;
    dlo_a_r <= {1'b0, now_q_r[HALF_W-1:0]} - {1'b0, base_sel_r[HALF_W-1:0]};
    alo_a_r <= {1'b0, base_sel_r[HALF_W-1:0]} - {1'b0, now_q_r[HALF_W-1:0]};
    snap_b_r <= now_a_r;
    {neg_b_r, dhi_b_r} <= {1'b0, now_a_r[TIME_W-1:HALF_W]} - {1'b0, base_sel_r[TIME_W-1:HALF_W]}
                          - (HALF_W + 1)'(dlo_a_r[HALF_W]);
    ahi_b_r <= base_sel_r[TIME_W-1:HALF_W] - now_a_r[TIME_W-1:HALF_W] - HALF_W'(alo_a_r[HALF_W]);
    dlo_b_r <= dlo_a_r[HALF_W-1:0];
    alo_b_r <= alo_a_r[HALF_W-1:0];
    snap_hi_dec_r <= decrement(snap_r[TIME_W-1:HALF_W]);
    cs_back_r <= {1'b0, snap_r[HALF_W-1:0]} - {1'b0, pos_r};
    ch_back_r <= {1'b0, snap_r[HALF_W-1:0]} - {1'b0, div_remainder};
    wrap_pos_r <= oper_cycle_r - div_remainder;
    next_in_cycle_r <= has_next_r && (end_off_r < OFF_W'(oper_cycle_r));
    rem_zero_r <= (div_remainder == '0);
    ch_fwd_r <= {1'b0, change_r[HALF_W-1:0]} + {1'b0, pend_cycle_r};
    change_hi_inc_r <= increment(change_r[TIME_W-1:HALF_W]);
    ce_add_r <= {1'b0, cs_r[HALF_W-1:0]} + {1'b0, oper_cycle_r};
    ce_sub_r <= {1'b0, change_r[HALF_W-1:0]} - {1'b0, cs_r[HALF_W-1:0]};
  end

  // --------------------------------------------------------------------------
  // Edge compare, split over two cycles
  // --------------------------------------------------------------------------
  // Stage one compares the raw time against the edge registers, stage two
  // combines the halves. An event flushes stage one because it compared
  // against edges that the event retires.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ent_cmp_vld_r <= 1'b0;
      cyc_cmp_vld_r <= 1'b0;
      ent_hi_gt_r   <= 1'b0;
      ent_hi_eq_r   <= 1'b0;
      ent_lo_ge_r   <= 1'b0;
      cyc_hi_gt_r   <= 1'b0;
      cyc_hi_eq_r   <= 1'b0;
      cyc_lo_ge_r   <= 1'b0;
    end else begin
      ent_cmp_vld_r <= ent_vld_r && !flush && ent_vld_nxt;
      cyc_cmp_vld_r <= cyc_vld_r && !flush && !cyc_flush && cyc_vld_nxt;
      ent_hi_gt_r   <= i_time_ns[TIME_W-1:HALF_W] > ent_edge_r[TIME_W-1:HALF_W];
      ent_hi_eq_r   <= i_time_ns[TIME_W-1:HALF_W] == ent_edge_r[TIME_W-1:HALF_W];
      ent_lo_ge_r   <= i_time_ns[HALF_W-1:0] >= ent_edge_r[HALF_W-1:0];
      cyc_hi_gt_r   <= i_time_ns[TIME_W-1:HALF_W] > cyc_edge_r[TIME_W-1:HALF_W];
      cyc_hi_eq_r   <= i_time_ns[TIME_W-1:HALF_W] == cyc_edge_r[TIME_W-1:HALF_W];
      cyc_lo_ge_r   <= i_time_ns[HALF_W-1:0] >= cyc_edge_r[HALF_W-1:0];
    end
  end

  assign ent_hit = ent_cmp_vld_r && ent_vld_r && (ent_hi_gt_r || (ent_hi_eq_r && ent_lo_ge_r));
  assign cyc_hit = cyc_cmp_vld_r && cyc_vld_r && (cyc_hi_gt_r || (cyc_hi_eq_r && cyc_lo_ge_r));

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
  // RAM banks
  // --------------------------------------------------------------------------
  for (genvar b = 0; b < 2; b++) begin : g_bank
    rbt_ram_1r1w #(
        .DEPTH(LEN),
        .WIDTH(ENTRY_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (ram_we[b]),
        .i_wr_addr(ram_waddr[b]),
        .i_wr_data(ram_wdata[b]),
        .i_rd_en  (ram_re[b]),
        .i_rd_addr(ram_raddr[b]),
        .o_rd_data(ram_rdata[b])
    );
  end

  assign admin_phys = !oper_bank_r;
  assign oper_rdata = ram_rdata[oper_bank_r];
  assign oper_rpay  = oper_rdata[ENTRY_W-1:INTERVAL_W];
  assign oper_rintv = oper_rdata[INTERVAL_W-1:0];
  assign mem_phys   = (i_mem_bank == BANK_OPER) ? oper_bank_r : admin_phys;

  // Port use: the walker owns the oper read port when it needs it, then the
  // copy, then register reads. The scan owns the admin read port, and the
  // copy owns the admin write port.
  always_comb begin
    copy_rd   = copy_r && !walk_rd;
    mem_grant = 1'b0;
    if (i_mem_req && !mem_busy_r && !mem_ready_r && mode_r != MODE_INIT) begin
      if (i_mem_write) begin
        mem_grant = (i_mem_bank == BANK_ADMIN) && !copy_r && !copy_wr_r;
      end else if (i_mem_bank == BANK_OPER) begin
        mem_grant = !walk_rd && !copy_rd;
      end else begin
        mem_grant = !i_scan_rd;
      end
    end

    for (int b = 0; b < 2; b++) begin
      ram_we[b]    = 1'b0;
      ram_waddr[b] = i_mem_idx;
      ram_wdata[b] = {i_mem_wpayload, i_mem_winterval};
      ram_re[b]    = 1'b0;
      ram_raddr[b] = i_mem_idx;
    end

    // writes
    if (mode_r == MODE_INIT) begin
      for (int b = 0; b < 2; b++) begin
        ram_we[b]    = 1'b1;
        ram_waddr[b] = init_idx_r;
        ram_wdata[b] = '0;
      end
    end else if (copy_wr_r) begin
      ram_we[admin_phys]    = 1'b1;
      ram_waddr[admin_phys] = copy_wr_idx_r;
      ram_wdata[admin_phys] = oper_rdata;
    end else if (mem_grant && i_mem_write) begin
      ram_we[admin_phys] = 1'b1;
    end

    // oper read port
    if (walk_rd) begin
      ram_re[oper_bank_r]    = 1'b1;
      ram_raddr[oper_bank_r] = walk_rd_idx;
    end else if (copy_rd) begin
      ram_re[oper_bank_r]    = 1'b1;
      ram_raddr[oper_bank_r] = copy_idx_r;
    end else if (mem_grant && !i_mem_write && i_mem_bank == BANK_OPER) begin
      ram_re[oper_bank_r] = 1'b1;
    end

    // admin read port
    if (i_scan_rd) begin
      ram_re[admin_phys]    = 1'b1;
      ram_raddr[admin_phys] = i_scan_idx;
    end else if (mem_grant && !i_mem_write && i_mem_bank == BANK_ADMIN) begin
      ram_re[admin_phys] = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Walker reads
  // --------------------------------------------------------------------------
  assign next_exists = (NUM_W'(idx_r) + 1'b1) < oper_len_r;
  assign at_last     = (NUM_W'(walk_idx_r) + 1'b1) >= oper_len_r;

  always_comb begin
    walk_rd     = 1'b0;
    walk_rd_idx = idx_r + 1'b1;
    if (su_r == SU_SUM && next_exists) begin
      walk_rd = 1'b1;
    end
    if (calc_r == CALC_RS_WALK_RD) begin
      walk_rd     = 1'b1;
      walk_rd_idx = walk_idx_r;
    end
  end

  // --------------------------------------------------------------------------
  // Main control
  // --------------------------------------------------------------------------
  always_comb begin
    mode_nxt          = mode_r;
    calc_nxt          = calc_r;
    su_nxt            = su_r;
    ce_nxt            = ce_r;
    oper_bank_nxt     = oper_bank_r;
    init_idx_nxt      = init_idx_r;
    e0_oper_pay_nxt   = e0_oper_pay_r;
    e0_oper_intv_nxt  = e0_oper_intv_r;
    e0_admin_pay_nxt  = e0_admin_pay_r;
    e0_admin_intv_nxt = e0_admin_intv_r;
    oper_base_nxt     = oper_base_r;
    oper_cycle_nxt    = oper_cycle_r;
    oper_ext_nxt      = oper_ext_r;
    oper_len_nxt      = oper_len_r;
    pend_base_nxt     = pend_base_r;
    pend_cycle_nxt    = pend_cycle_r;
    pend_ext_nxt      = pend_ext_r;
    pend_len_nxt      = pend_len_r;
    pending_nxt       = pending_r;
    change_nxt        = change_r;
    ch_req_nxt        = ch_req_r;
    rs_req_nxt        = rs_req_r;
    idx_nxt           = idx_r;
    payload_nxt       = payload_r;
    cur_intv_nxt      = cur_intv_r;
    next_pay_nxt      = next_pay_r;
    next_intv_nxt     = next_intv_r;
    has_next_nxt      = has_next_r;
    start_off_nxt     = start_off_r;
    end_off_nxt       = end_off_r;
    sum_nxt           = sum_r;
    cs_nxt            = cs_r;
    entry_start_nxt   = 1'b0;
    swap_nxt          = 1'b0;
    ent_edge_nxt      = ent_edge_r;
    ent_vld_nxt       = ent_vld_r;
    cyc_edge_nxt      = cyc_edge_r;
    cyc_vld_nxt       = cyc_vld_r;
    cyc_swap_nxt      = cyc_swap_r;
    cyc_norm_nxt      = cyc_norm_r;
    snap_nxt          = snap_r;
    neg_nxt           = neg_r;
    pos_nxt           = pos_r;
    delta_nxt         = delta_r;
    delta_neg_nxt     = delta_neg_r;
    su_lo_nxt         = su_lo_r;
    walk_idx_nxt      = walk_idx_r;
    walk_acc_nxt      = walk_acc_r;
    walk_sum_nxt      = walk_sum_r;
    walk_pay_nxt      = walk_pay_r;
    walk_intv_nxt     = walk_intv_r;
    copy_nxt          = copy_r;
    copy_idx_nxt      = copy_idx_r;
    copy_wr_nxt       = copy_rd;
    copy_wr_idx_nxt   = copy_idx_r;
    mem_busy_nxt      = mem_grant;
    mem_ready_nxt     = mem_busy_r;
    mem_rd_bank_nxt   = mem_grant ? mem_phys : mem_rd_bank_r;
    div_start         = 1'b0;
    div_dividend      = neg_b_r ? {ahi_b_r, alo_b_r} : {dhi_b_r, dlo_b_r};
    div_divisor       = oper_cycle_r;
    flush             = 1'b0;
    cyc_flush         = 1'b0;

    // ---- initialization sweep -------------------------------------------
    if (mode_r == MODE_INIT) begin
      init_idx_nxt = init_idx_r + 1'b1;
      if (32'(init_idx_r) == LEN - 1) begin
        mode_nxt = MODE_IDLE;
      end
    end

    // ---- admin entry 0 shadow -------------------------------------------
    if (mem_grant && i_mem_write && i_mem_idx == '0) begin
      e0_admin_pay_nxt  = i_mem_wpayload;
      e0_admin_intv_nxt = i_mem_winterval;
    end

    // ---- copy after a change --------------------------------------------
    if (copy_rd) begin
      copy_idx_nxt = copy_idx_r + 1'b1;
      if (32'(copy_idx_r) == LEN - 1) begin
        copy_nxt = 1'b0;
      end
    end

    // ---- requests -------------------------------------------------------
    if (i_commit) begin
      pend_base_nxt  = i_admin_base;
      pend_cycle_nxt = i_admin_cycle;
      pend_ext_nxt   = i_admin_ext;
      pend_len_nxt   = i_admin_len;
      ch_req_nxt     = 1'b1;
    end

    // ---- events ---------------------------------------------------------
    if (cyc_hit && cyc_swap_r && (mode_r == MODE_RUN || mode_r == MODE_IDLE)) begin
      flush            = 1'b1;
      mode_nxt         = MODE_RUN;
      oper_bank_nxt    = !oper_bank_r;
      oper_base_nxt    = pend_base_r;
      oper_cycle_nxt   = pend_cycle_r;
      oper_ext_nxt     = pend_ext_r;
      oper_len_nxt     = pend_len_r;
      e0_oper_pay_nxt  = e0_admin_pay_r;
      e0_oper_intv_nxt = e0_admin_intv_r;
      pending_nxt      = 1'b0;
      swap_nxt         = 1'b1;
      copy_nxt         = 1'b1;
      copy_idx_nxt     = '0;
      cs_nxt           = cyc_edge_r;
      idx_nxt          = '0;
      payload_nxt      = e0_admin_pay_r;
      cur_intv_nxt     = e0_admin_intv_r;
      start_off_nxt    = '0;
      entry_start_nxt  = 1'b1;
      ent_vld_nxt      = 1'b0;
      cyc_vld_nxt      = 1'b0;
      su_nxt           = SU_SUM;
      ce_nxt           = CE_ADD_LO;
    end else if (cyc_hit && mode_r == MODE_RUN) begin
      flush           = 1'b1;
      cs_nxt          = cyc_edge_r;
      idx_nxt         = '0;
      payload_nxt     = e0_oper_pay_r;
      cur_intv_nxt    = e0_oper_intv_r;
      start_off_nxt   = '0;
      entry_start_nxt = 1'b1;
      ent_vld_nxt     = 1'b0;
      cyc_vld_nxt     = 1'b0;
      su_nxt          = SU_SUM;
      ce_nxt          = CE_ADD_LO;
    end else if (ent_hit && mode_r == MODE_RUN) begin
      flush           = 1'b1;
      idx_nxt         = idx_r + 1'b1;
      payload_nxt     = next_pay_r;
      cur_intv_nxt    = next_intv_r;
      start_off_nxt   = end_off_r;
      entry_start_nxt = 1'b1;
      ent_vld_nxt     = 1'b0;
      su_nxt          = SU_SUM;
    end else begin

      // ---- entry setup --------------------------------------------------
      case (su_r)
        SU_SUM: begin
          sum_nxt = start_off_r + OFF_W'(cur_intv_r);
          su_nxt  = SU_CLIP;
        end
        SU_CLIP: begin
          end_off_nxt  = (sum_r >= OFF_W'(oper_cycle_r)) ? OFF_W'(oper_cycle_r) : sum_r;
          has_next_nxt = next_exists;
          if (next_exists) begin
            next_pay_nxt  = oper_rpay;
            next_intv_nxt = oper_rintv;
          end
          su_nxt = SU_ADD_LO;
        end
        SU_ADD_LO: begin
          su_lo_nxt = {1'b0, cs_r[HALF_W-1:0]} + {1'b0, end_off_r[HALF_W-1:0]};
          su_nxt    = SU_ADD_HI;
        end
        SU_ADD_HI: begin
          // The end offset never passes the cycle time, so the high half
          // takes only the carry.
          ent_edge_nxt = {
            su_lo_r[HALF_W] ? cs_hi_inc_r : cs_r[TIME_W-1:HALF_W], su_lo_r[HALF_W-1:0]
          };
          ent_vld_nxt = next_in_cycle_r;
          su_nxt = SU_IDLE;
        end
        default: ;
      endcase

      // ---- cycle end and pending change ---------------------------------
      case (ce_r)
        CE_ADD_LO: begin
          ce_nxt = CE_ADD_HI;
        end
        CE_ADD_HI: begin
          cyc_norm_nxt = {
            ce_add_r[HALF_W] ? cs_hi_inc_r : cs_r[TIME_W-1:HALF_W], ce_add_r[HALF_W-1:0]
          };
          if (pending_r) begin
            ce_nxt = CE_SUB_LO;
          end else begin
            cyc_edge_nxt = cyc_norm_nxt;
            cyc_swap_nxt = 1'b0;
            cyc_vld_nxt  = 1'b1;
            ce_nxt       = CE_IDLE;
          end
        end
        CE_SUB_LO: begin
          ce_nxt = CE_SUB_HI;
        end
        CE_SUB_HI: begin
          {delta_neg_nxt, delta_nxt[TIME_W-1:HALF_W]} =
              {1'b0, change_r[TIME_W-1:HALF_W]} - {1'b0, cs_r[TIME_W-1:HALF_W]}
              - (HALF_W + 1)'(ce_sub_r[HALF_W]);
          delta_nxt[HALF_W-1:0] = ce_sub_r[HALF_W-1:0];
          ce_nxt = CE_DECIDE;
        end
        CE_DECIDE: begin
          // The change cuts this cycle short, or extends it when the next
          // cycle would start less than the extension before the change.
          cyc_vld_nxt = 1'b1;
          cyc_flush   = 1'b1;
          if (delta_neg_r || (delta_r[TIME_W-1:HALF_W] == '0
                              && {1'b0, delta_r[HALF_W-1:0]} <= oper_reach_r)) begin
            cyc_edge_nxt = change_r;
            cyc_swap_nxt = 1'b1;
          end else begin
            cyc_edge_nxt = cyc_norm_r;
            cyc_swap_nxt = 1'b0;
          end
          ce_nxt = CE_IDLE;
        end
        default: ;
      endcase
    end

    // ---- change time and restart ----------------------------------------
    case (calc_r)
      CALC_IDLE: begin
        if (rs_req_r) begin
          calc_nxt = CALC_RS_SUB;
        end else if (ch_req_r && !pending_r) begin
          calc_nxt = CALC_CH_SUB;
        end
      end

      // restart: position = (now - base) mod cycle
      CALC_RS_SUB: begin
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
        cs_nxt = {
          cs_back_r[HALF_W] ? snap_hi_dec_r : snap_r[TIME_W-1:HALF_W], cs_back_r[HALF_W-1:0]
        };
        walk_idx_nxt = '0;
        walk_acc_nxt = '0;
        calc_nxt = CALC_RS_WALK_RD;
      end
      CALC_RS_WALK_RD: begin
        calc_nxt = CALC_RS_WALK_ADD;
      end
      CALC_RS_WALK_ADD: begin
        walk_sum_nxt  = walk_acc_r + OFF_W'(oper_rintv);
        walk_pay_nxt  = oper_rpay;
        walk_intv_nxt = oper_rintv;
        calc_nxt      = CALC_RS_WALK_CMP;
      end
      CALC_RS_WALK_CMP: begin
        if (walk_sum_r > OFF_W'(pos_r) || at_last || walk_sum_r >= OFF_W'(oper_cycle_r)) begin
          idx_nxt         = walk_idx_r;
          payload_nxt     = walk_pay_r;
          cur_intv_nxt    = walk_intv_r;
          start_off_nxt   = walk_acc_r;
          entry_start_nxt = 1'b1;
          su_nxt          = SU_SUM;
          ce_nxt          = CE_ADD_LO;
          mode_nxt        = MODE_RUN;
          rs_req_nxt      = 1'b0;
          calc_nxt        = CALC_IDLE;
        end else begin
          walk_idx_nxt = walk_idx_r + 1'b1;
          walk_acc_nxt = walk_sum_r;
          calc_nxt     = CALC_RS_WALK_RD;
        end
      end

      // change time: base if in the future, else the next cycle boundary
      CALC_CH_SUB: begin
        calc_nxt = CALC_CH_SUB_HI;
      end
      CALC_CH_SUB_HI: begin
        calc_nxt = CALC_CH_DIV_GO;
      end
      CALC_CH_DIV_GO: begin
        snap_nxt = snap_b_r;
        if (neg_b_r || {dhi_b_r, dlo_b_r} == '0) begin
          change_nxt  = pend_base_r;
          pending_nxt = 1'b1;
          ch_req_nxt  = 1'b0;
          calc_nxt    = CALC_IDLE;
        end else begin
          div_divisor = pend_cycle_r;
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
          pending_nxt = 1'b1;
          ch_req_nxt  = 1'b0;
          calc_nxt    = CALC_IDLE;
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
        pending_nxt = 1'b1;
        ch_req_nxt = 1'b0;
        calc_nxt = CALC_IDLE;
      end
      default: calc_nxt = CALC_IDLE;
    endcase

    // A new pending change is placed against the running cycle.
    if (pending_nxt && !pending_r) begin
      if (mode_r == MODE_IDLE) begin
        cyc_edge_nxt = change_nxt;
        cyc_swap_nxt = 1'b1;
        cyc_vld_nxt  = 1'b1;
      end else if (mode_r == MODE_RUN && ce_nxt == CE_IDLE) begin
        ce_nxt = CE_SUB_LO;
      end
    end

    // ---- time step ------------------------------------------------------
    // The list restarts from its new position. The change time is kept, but
    // a change time still being computed is computed again.
    if (i_time_step && mode_r != MODE_INIT) begin
      if (calc_r != CALC_IDLE && !(calc_nxt == CALC_IDLE && pending_nxt)) begin
        calc_nxt = CALC_IDLE;
      end
      if (mode_nxt == MODE_RUN || mode_nxt == MODE_RESTART) begin
        mode_nxt    = MODE_RESTART;
        rs_req_nxt  = 1'b1;
        calc_nxt    = CALC_IDLE;
        su_nxt      = SU_IDLE;
        ce_nxt      = CE_IDLE;
        ent_vld_nxt = 1'b0;
        cyc_vld_nxt = 1'b0;
        flush       = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r          <= MODE_INIT;
      calc_r          <= CALC_IDLE;
      su_r            <= SU_IDLE;
      ce_r            <= CE_IDLE;
      oper_bank_r     <= 1'b0;
      init_idx_r      <= '0;
      e0_oper_pay_r   <= '0;
      e0_oper_intv_r  <= '0;
      e0_admin_pay_r  <= '0;
      e0_admin_intv_r <= '0;
      oper_base_r     <= '0;
      oper_cycle_r    <= '0;
      oper_ext_r      <= '0;
      oper_len_r      <= '0;
      oper_reach_r    <= '0;
      pending_r       <= 1'b0;
      change_r        <= '0;
      ch_req_r        <= 1'b0;
      rs_req_r        <= 1'b0;
      idx_r           <= '0;
      payload_r       <= '0;
      has_next_r      <= 1'b0;
      entry_start_r   <= 1'b0;
      swap_r          <= 1'b0;
      ent_vld_r       <= 1'b0;
      cyc_vld_r       <= 1'b0;
      cyc_swap_r      <= 1'b0;
      copy_r          <= 1'b0;
      copy_idx_r      <= '0;
      copy_wr_r       <= 1'b0;
      mem_busy_r      <= 1'b0;
      mem_ready_r     <= 1'b0;
    end else begin
      mode_r          <= mode_nxt;
      calc_r          <= calc_nxt;
      su_r            <= su_nxt;
      ce_r            <= ce_nxt;
      oper_bank_r     <= oper_bank_nxt;
      init_idx_r      <= init_idx_nxt;
      e0_oper_pay_r   <= e0_oper_pay_nxt;
      e0_oper_intv_r  <= e0_oper_intv_nxt;
      e0_admin_pay_r  <= e0_admin_pay_nxt;
      e0_admin_intv_r <= e0_admin_intv_nxt;
      oper_base_r     <= oper_base_nxt;
      oper_cycle_r    <= oper_cycle_nxt;
      oper_ext_r      <= oper_ext_nxt;
      oper_len_r      <= oper_len_nxt;
      oper_reach_r    <= {1'b0, oper_cycle_r} + {1'b0, oper_ext_r};
      pending_r       <= pending_nxt;
      change_r        <= change_nxt;
      ch_req_r        <= ch_req_nxt;
      rs_req_r        <= rs_req_nxt;
      idx_r           <= idx_nxt;
      payload_r       <= payload_nxt;
      has_next_r      <= has_next_nxt;
      entry_start_r   <= entry_start_nxt;
      swap_r          <= swap_nxt;
      ent_vld_r       <= ent_vld_nxt;
      cyc_vld_r       <= cyc_vld_nxt;
      cyc_swap_r      <= cyc_swap_nxt;
      copy_r          <= copy_nxt;
      copy_idx_r      <= copy_idx_nxt;
      copy_wr_r       <= copy_wr_nxt;
      mem_busy_r      <= mem_busy_nxt;
      mem_ready_r     <= mem_ready_nxt;
    end
  end

  // Datapath registers need no reset: every use is qualified by reset state.
  always_ff @(posedge i_clk) begin
    pend_base_r   <= pend_base_nxt;
    pend_cycle_r  <= pend_cycle_nxt;
    pend_ext_r    <= pend_ext_nxt;
    pend_len_r    <= pend_len_nxt;
    cur_intv_r    <= cur_intv_nxt;
    next_pay_r    <= next_pay_nxt;
    next_intv_r   <= next_intv_nxt;
    start_off_r   <= start_off_nxt;
    end_off_r     <= end_off_nxt;
    sum_r         <= sum_nxt;
    cs_r          <= cs_nxt;
    cs_hi_inc_r   <= increment(cs_r[TIME_W-1:HALF_W]);
    ent_edge_r    <= ent_edge_nxt;
    cyc_edge_r    <= cyc_edge_nxt;
    cyc_norm_r    <= cyc_norm_nxt;
    snap_r        <= snap_nxt;
    neg_r         <= neg_nxt;
    pos_r         <= pos_nxt;
    delta_r       <= delta_nxt;
    delta_neg_r   <= delta_neg_nxt;
    su_lo_r       <= su_lo_nxt;
    walk_idx_r    <= walk_idx_nxt;
    walk_acc_r    <= walk_acc_nxt;
    walk_sum_r    <= walk_sum_nxt;
    walk_pay_r    <= walk_pay_nxt;
    walk_intv_r   <= walk_intv_nxt;
    copy_wr_idx_r <= copy_wr_idx_nxt;
    mem_rd_bank_r <= mem_rd_bank_nxt;
    scan_phys_r   <= admin_phys;
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign o_init_done = (mode_r != MODE_INIT);
  assign o_payload = (mode_r == MODE_RUN || mode_r == MODE_RESTART) ? payload_r : i_idle_payload;
  assign o_entry_idx = idx_r;
  assign o_entry_start = entry_start_r;
  assign o_running = (mode_r == MODE_RUN || mode_r == MODE_RESTART);
  assign o_restarting = (mode_r == MODE_RESTART);
  assign o_computing = ch_req_r;
  assign o_pending = pending_r;
  assign o_change_time = change_r;
  assign o_swap = swap_r;
  assign o_copying = copy_r || copy_wr_r;
  assign o_oper_base = oper_base_r;
  assign o_oper_cycle = oper_cycle_r;
  assign o_oper_ext = oper_ext_r;
  assign o_oper_len = oper_len_r;
  assign o_mem_ready = mem_ready_r;
  assign o_mem_rpayload = ram_rdata[mem_rd_bank_r][ENTRY_W-1:INTERVAL_W];
  assign o_mem_rinterval = ram_rdata[mem_rd_bank_r][INTERVAL_W-1:0];
  assign o_scan_payload = ram_rdata[scan_phys_r][ENTRY_W-1:INTERVAL_W];
  assign o_scan_interval = ram_rdata[scan_phys_r][INTERVAL_W-1:0];
  assign o_entry_end_valid = ent_vld_r && (mode_r == MODE_RUN);
  assign o_entry_end = ent_edge_r;
  assign o_cycle_end_valid = cyc_vld_r;
  assign o_cycle_end = cyc_edge_r;
  assign o_cycle_end_swap = cyc_swap_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_next_in_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      su_r == SU_ADD_HI |-> next_in_cycle_r == (has_next_r && (end_off_r < OFF_W'(oper_cycle_r))));
  a_wrap_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      calc_r == CALC_RS_POS
      |-> wrap_pos_r == oper_cycle_r - div_remainder && rem_zero_r == (div_remainder == '0));
  a_mem_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mem_busy_r |-> i_mem_req);
  a_no_oper_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                      i_mem_req && i_mem_write |-> i_mem_bank == BANK_ADMIN);
  a_commit_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> !pending_r && !ch_req_r);
  a_commit_params :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                      i_commit |-> i_admin_cycle != '0 && i_admin_len != '0
                                                   && 32'(i_admin_len) <= LEN);
  a_idx_in_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                      mode_r == MODE_RUN |-> NUM_W'(idx_r) < oper_len_r);
  a_swap_needs_pend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cyc_vld_r && cyc_swap_r |-> pending_r);
  a_end_in_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                    su_r == SU_ADD_LO |-> end_off_r <= OFF_W'(oper_cycle_r));
  a_walk_in_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     su_r == SU_SUM |-> start_off_r <= OFF_W'(oper_cycle_r));
`endif

endmodule
