// ============================================================================
// rbt_sched_port.sv : gate list, guard band and selection of one port
// ============================================================================
module rbt_sched_port
  import rbt_pkg::*;
#(
    parameter bit          PREEMPT_EN   = 1'b1,
    parameter bit          FAST         = 1'b1,
    parameter int unsigned START_LAT_NS = 64
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [TIME_W-1:0] i_time_raw,
    input logic              i_time_step,

    // configuration
    input logic                                i_gate_enable,
    input logic [NUM_CLASSES-1:0]              i_admin_gates,
    input logic [     TIME_W-1:0]              i_admin_base,
    input logic [ INTERVAL_W-1:0]              i_admin_cycle,
    input logic [ INTERVAL_W-1:0]              i_admin_ext,
    input logic [   LIST_IDX_W:0]              i_admin_len,
    input logic [NUM_CLASSES-1:0]              i_express_map,
    input logic [NUM_CLASSES-1:0][  LEN_W-1:0] i_qmax_sdu,
    input logic [            1:0]              i_cbs_enable,
    input logic [            1:0][CLASS_W-1:0] i_cbs_class,
    input logic [            1:0][       31:0] i_cbs_idle,
    input logic [            1:0][       31:0] i_cbs_send,
    input logic [            1:0][       31:0] i_cbs_hi,
    input logic [            1:0][       31:0] i_cbs_lo,
    input logic                                i_untag_en,
    input logic [      VID_W-1:0]              i_untag_vid,

    // queues and channels, index 0 express and 1 preemptable
    input  head_t [NUM_CLASSES-1:0]              i_head,
    input  logic  [            1:0]              i_rd_busy,
    input  logic  [            1:0]              i_tx_done,
    output logic  [            1:0]              o_deq_valid,
    output logic  [            1:0]              o_deq_discard,
    output logic  [            1:0][CLASS_W-1:0] o_deq_class,
    output logic  [            1:0]              o_chan_idle,
    output logic  [NUM_CLASSES-1:0]              o_gate_state,
    output logic                                 o_mm_hold,

    // cut-through copies: stored length once ended, first word passed, and
    // the copy discarded without a beat
    input logic [1:0]            i_cut_len_valid,
    input logic [1:0][LEN_W-1:0] i_cut_len,
    input logic [1:0]            i_cut_started,
    input logic [1:0]            i_cut_drop,

    // list control
    input  logic                   i_analyze,
    output logic                   o_analyze_done,
    input  logic                   i_commit,
    input  logic                   i_mem_req,
    input  logic                   i_mem_write,
    input  bank_e                  i_mem_bank,
    input  logic  [LIST_IDX_W-1:0] i_mem_idx,
    input  logic  [           9:0] i_mem_wpayload,
    input  logic  [INTERVAL_W-1:0] i_mem_winterval,
    output logic                   o_mem_ready,
    output logic  [           9:0] o_mem_rpayload,
    output logic  [INTERVAL_W-1:0] o_mem_rinterval,

    // list state
    output logic                  o_init_done,
    output logic                  o_running,
    output logic                  o_restarting,
    output logic                  o_change_valid,
    output logic [    TIME_W-1:0] o_change_time,
    output logic [    TIME_W-1:0] o_change_min,
    output logic                  o_refused,
    output logic                  o_swap,
    output logic                  o_copying,
    output logic [    TIME_W-1:0] o_oper_base,
    output logic [INTERVAL_W-1:0] o_oper_cycle,
    output logic [INTERVAL_W-1:0] o_oper_ext,
    output logic [  LIST_IDX_W:0] o_oper_len,
    output logic [LIST_IDX_W-1:0] o_entry_idx,

    // summaries, bank 0 oper and 1 admin
    output logic [1:0][NUM_CLASSES-1:0][INTERVAL_W-1:0] o_closed_max,
    output logic [1:0][NUM_CLASSES-1:0][INTERVAL_W-1:0] o_open_min,
    output logic [1:0][NUM_CLASSES-1:0][INTERVAL_W-1:0] o_lead_closed,
    output logic [1:0][NUM_CLASSES-1:0][INTERVAL_W-1:0] o_trail_closed
);

  localparam int unsigned OCC_W = 24;
  localparam int unsigned SAT_W = 16;
  localparam int unsigned PAYLOAD_W = 10;
  localparam int unsigned AGE_W = 3;
  localparam int unsigned BYTES_W = LEN_W + 1;
  localparam int unsigned SETTLE_W = 4;
  localparam logic [AGE_W-1:0] AGE_MIN = AGE_W'(5);
  localparam logic [SETTLE_W-1:0] SETTLE = SETTLE_W'(11);
  localparam logic [OCC_W-1:0] START_UNITS = OCC_W'(START_LAT_NS * 60);
  localparam logic [BYTES_W-1:0] BOTH_TAGS = BYTES_W'(CTAG_BYTES + RTAG_BYTES);

  typedef enum logic [1:0] {
    OP_SET     = 2'd0,
    OP_HOLD    = 2'd1,
    OP_RELEASE = 2'd2
  } gate_op_e;

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------
  logic [  PAYLOAD_W-1:0]                  payload;
  logic                                    entry_start;
  logic                                    lead_valid;
  logic [            1:0]                  lead_op;
  logic                                    running;
  logic                                    restarting;
  logic                                    pending;
  logic                                    computing;
  // The payload scan serves the analyzer, which takes only the gates.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  PAYLOAD_W-1:0]                  scan_payload;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    swap;
  logic                                    entry_end_valid;
  logic [     TIME_W-1:0]                  entry_end;
  logic                                    cycle_end_valid;
  logic [     TIME_W-1:0]                  cycle_end;
  logic                                    cycle_end_swap;
  logic                                    scan_rd;
  logic [ LIST_IDX_W-1:0]                  scan_idx;
  logic [ INTERVAL_W-1:0]                  scan_interval;
  logic [ LIST_IDX_W-1:0]                  entry_idx;
  logic                                    after_we;
  logic [ LIST_IDX_W-1:0]                  after_idx;
  logic [NUM_CLASSES-1:0][      SAT_W-1:0] after_data;
  logic [NUM_CLASSES-1:0][      SAT_W-1:0] oper_lead_open;
  logic [NUM_CLASSES-1:0][      SAT_W-1:0] admin_lead_open;
  logic                                    analyzer_busy;

  logic [NUM_CLASSES-1:0]                  gates;
  logic [NUM_CLASSES-1:0]                  express;
  logic                                    hold_r;
  logic                                    hold;
  logic                                    hold_kept_r;
  logic [NUM_CLASSES-1:0][    BYTES_W-1:0] frame_bytes_r;
  logic [NUM_CLASSES-1:0][    BYTES_W-1:0] wire_bytes_r;
  logic [NUM_CLASSES-1:0][      OCC_W-1:0] wire_units_r;
  logic [NUM_CLASSES-1:0][      AGE_W-1:0] age_r;
  logic [NUM_CLASSES-1:0]                  stored;
  logic [NUM_CLASSES-1:0]                  stored_r;
  logic [NUM_CLASSES-1:0][      LEN_W-1:0] qmax_r;
  logic                                    untag_en_r;
  logic [      VID_W-1:0]                  untag_vid_r;
  logic [NUM_CLASSES-1:0]                  express_r;
  logic                                    gate_enable_r;
  logic [NUM_CLASSES-1:0]                  moved;
  logic [NUM_CLASSES-1:0]                  aged;
  logic [   SETTLE_W-1:0]                  settle_r;
  logic                                    list_moved;
  logic [            1:0]                  deq_d1_r;
  logic [            1:0]                  deq_d2_r;
  logic                                    occ_moved_express;
  logic                                    occ_moved_preempt;
  logic [            1:0]                  deq_cut;
  logic [            1:0]                  cbs_enable_r;
  logic [            1:0][    CLASS_W-1:0] cbs_class_r;
  logic [            1:0][NUM_CLASSES-1:0] cbs_mask_r;
  logic [            1:0]                  on_express_r;
  logic [            1:0]                  head_waiting_r;
  logic [            1:0][    BYTES_W-1:0] deq_tags_r;
  logic [            1:0]                  true_1_r;
  logic [            1:0][    BYTES_W-1:0] true_bytes_r;
  logic [            1:0]                  true_2_r;
  logic [            1:0][    BYTES_W-1:0] true_wire_r;
  logic [            1:0]                  true_3_r;
  logic [            1:0][      OCC_W-1:0] true_units_r;
  logic [NUM_CLASSES-1:0]                  guard_ok;
  logic [NUM_CLASSES-1:0]                  credit_ok;
  logic [NUM_CLASSES-1:0]                  just_deq;
  logic [NUM_CLASSES-1:0]                  ready;
  logic [            1:0][NUM_CLASSES-1:0] eligible;
  logic [NUM_CLASSES-1:0]                  checking;
  logic [            1:0][NUM_CLASSES-1:0] blocking;
  logic [            1:0]                  deq_valid;
  logic [            1:0]                  deq_discard;
  logic [            1:0]                  deq_send;
  logic [            1:0][    CLASS_W-1:0] deq_class;
  logic [NUM_CLASSES-1:0]                  oversize_r;
  logic [NUM_CLASSES-1:0]                  discard;
  logic [            1:0][NUM_CLASSES-1:0] dropping;
  logic [            1:0][      OCC_W-1:0] deq_units;
  logic [            1:0][      OCC_W-1:0] deq_wait;
  logic [            1:0][      OCC_W-1:0] occupancy;
  logic [            1:0]                  chan_idle;
  logic [            1:0]                  shaper_ok;

  // --------------------------------------------------------------------------
  // Gate control list
  // --------------------------------------------------------------------------
  rbt_gcl_engine #(
      .LEN      (LIST_LEN),
      .PAYLOAD_W(PAYLOAD_W)
  ) u_engine (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_time_ns        (i_time_raw),
      .i_time_step      (i_time_step),
      .i_admin_base     (i_admin_base),
      .i_admin_cycle    (i_admin_cycle),
      .i_admin_ext      (i_admin_ext),
      .i_admin_len      (i_admin_len),
      .i_idle_payload   ({OP_SET, i_admin_gates}),
      .i_commit         (i_commit),
      .i_mem_req        (i_mem_req),
      .i_mem_write      (i_mem_write),
      .i_mem_bank       (i_mem_bank),
      .i_mem_idx        (i_mem_idx),
      .i_mem_wpayload   (i_mem_wpayload),
      .i_mem_winterval  (i_mem_winterval),
      .o_mem_ready      (o_mem_ready),
      .o_mem_rpayload   (o_mem_rpayload),
      .o_mem_rinterval  (o_mem_rinterval),
      .i_scan_rd        (scan_rd),
      .i_scan_idx       (scan_idx),
      .o_scan_payload   (scan_payload),
      .o_scan_interval  (scan_interval),
      .o_init_done      (o_init_done),
      .o_payload        (payload),
      .o_entry_idx      (entry_idx),
      .o_entry_start    (entry_start),
      .o_lead_valid     (lead_valid),
      .o_lead_operation (lead_op),
      .o_running        (running),
      .o_restarting     (restarting),
      .o_computing      (computing),
      .o_pending        (pending),
      .o_change_time    (o_change_time),
      .o_change_min     (o_change_min),
      .o_refused        (o_refused),
      .o_swap           (swap),
      .o_copying        (o_copying),
      .o_oper_base      (o_oper_base),
      .o_oper_cycle     (o_oper_cycle),
      .o_oper_ext       (o_oper_ext),
      .o_oper_len       (o_oper_len),
      .o_entry_end_valid(entry_end_valid),
      .o_entry_end      (entry_end),
      .o_cycle_end_valid(cycle_end_valid),
      .o_cycle_end      (cycle_end),
      .o_cycle_end_swap (cycle_end_swap)
  );

  // --------------------------------------------------------------------------
  // List analyzer
  // --------------------------------------------------------------------------
  rbt_sched_analyzer #(
      .SAT_W(SAT_W)
  ) u_analyzer (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_start             (i_analyze),
      .i_len               (i_admin_len),
      .i_cycle             (i_admin_cycle),
      .i_swap              (swap),
      .o_busy              (analyzer_busy),
      .o_done              (o_analyze_done),
      .o_scan_rd           (scan_rd),
      .o_scan_idx          (scan_idx),
      .i_scan_gates        (scan_payload[NUM_CLASSES-1:0]),
      .i_scan_interval     (scan_interval),
      .o_after_we          (after_we),
      .o_after_idx         (after_idx),
      .o_after_data        (after_data),
      .o_admin_closed_max  (o_closed_max[BANK_ADMIN]),
      .o_admin_open_min    (o_open_min[BANK_ADMIN]),
      .o_admin_lead_closed (o_lead_closed[BANK_ADMIN]),
      .o_admin_trail_closed(o_trail_closed[BANK_ADMIN]),
      .o_admin_lead_open   (admin_lead_open),
      .o_oper_closed_max   (o_closed_max[BANK_OPER]),
      .o_oper_open_min     (o_open_min[BANK_OPER]),
      .o_oper_lead_closed  (o_lead_closed[BANK_OPER]),
      .o_oper_trail_closed (o_trail_closed[BANK_OPER]),
      .o_oper_lead_open    (oper_lead_open)
  );

  // --------------------------------------------------------------------------
  // Gate states and hold
  // --------------------------------------------------------------------------
  // A restarting list keeps every gate of the port closed.
  always_comb begin
    if (!i_gate_enable) begin
      gates = '1;
    end else if (restarting) begin
      gates = '0;
    end else begin
      gates = payload[NUM_CLASSES-1:0];
    end
    express = PREEMPT_EN ? i_express_map : '1;
  end

  // Hold follows the operation of the entry in the cycle the entry starts.
  // An entry that no sample fell in, or the operation that a restart found,
  // comes first as the lead.
  always_comb begin
    hold = hold_r;
    if (entry_start && lead_valid && lead_op == OP_HOLD) begin
      hold = 1'b1;
    end else if (entry_start && lead_valid && lead_op == OP_RELEASE) begin
      hold = 1'b0;
    end
    if (entry_start && payload[PAYLOAD_W-1:NUM_CLASSES] == OP_HOLD) begin
      hold = 1'b1;
    end else if (entry_start && payload[PAYLOAD_W-1:NUM_CLASSES] == OP_RELEASE) begin
      hold = 1'b0;
    end
  end

  // The output keeps its value while the list restarts, through the swaps
  // and walks of that time, and shows the hold of the list when the gates
  // open again.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r      <= 1'b0;
      hold_kept_r <= 1'b0;
    end else begin
      hold_r <= hold;
      if (!restarting) begin
        hold_kept_r <= hold;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Wire time of each head, in units of 1/60 ns
  // --------------------------------------------------------------------------
  function automatic logic [OCC_W-1:0] units_of(input logic [BYTES_W-1:0] wire_bytes);
    if (FAST) begin
      return (OCC_W'(wire_bytes) << 5) + (OCC_W'(wire_bytes) << 4);
    end
    return (OCC_W'(wire_bytes) << 9) - (OCC_W'(wire_bytes) << 5);
  endfunction

  function automatic logic [BYTES_W-1:0] tag_bytes(input logic [VID_W-1:0] vid,
                                                   input logic seq_valid);
    logic vlan_tag;
    vlan_tag = !(i_untag_en && vid == i_untag_vid);
    return (vlan_tag ? BYTES_W'(CTAG_BYTES) : '0) + (seq_valid ? BYTES_W'(RTAG_BYTES) : '0);
  endfunction

  // A stored head is timed at its length. An empty queue and a cut-through
  // head are timed at the class limit with both tags, which is configuration
  // alone, so the guard result is ready before a cut-through head arrives.
  // Once its frame has ended, a cut-through head is timed as a stored one,
  // unless it is longer than the class limit and will be cut there.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      stored[c] = i_head[c].valid
                && (!i_head[c].cut || (i_head[c].ended && i_head[c].length <= i_qmax_sdu[c]));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      frame_bytes_r[c] <= stored[c] ? BYTES_W'(i_head[c].length) + tag_bytes(
          i_head[c].vid, i_head[c].seq_valid
      ) : BYTES_W'(i_qmax_sdu[c]) + BOTH_TAGS;
      wire_bytes_r[c]  <= ((frame_bytes_r[c] > BYTES_W'(MIN_TX_LEN)) ? frame_bytes_r[c] : BYTES_W'(MIN_TX_LEN))
                          + BYTES_W'(WIRE_OVERHEAD);
      wire_units_r[c] <= units_of(wire_bytes_r[c]);
    end
  end

  // --------------------------------------------------------------------------
  // Head age
  // --------------------------------------------------------------------------
  // The guard result trails its wire time by AGE_MIN cycles. The age counts
  // from the last change of what the wire time is computed from, so a
  // cut-through head that arrives in an empty queue is not made to wait.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      just_deq[c] = (deq_valid[0] && deq_class[0] == CLASS_W'(c))
                  || (deq_valid[1] && deq_class[1] == CLASS_W'(c));
      moved[c] = (stored[c] != stored_r[c]) || (i_qmax_sdu[c] != qmax_r[c])
               || (i_untag_en != untag_en_r) || (i_untag_vid != untag_vid_r)
               || (express != express_r);
      aged[c] = (age_r[c] == AGE_MIN) && !moved[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r       <= '0;
      stored_r    <= '0;
      qmax_r      <= '0;
      untag_en_r  <= 1'b0;
      untag_vid_r <= '0;
      express_r   <= '0;
    end else begin
      stored_r    <= stored;
      qmax_r      <= i_qmax_sdu;
      untag_en_r  <= i_untag_en;
      untag_vid_r <= i_untag_vid;
      express_r   <= express;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (moved[c]) begin
          age_r[c] <= AGE_W'(1);
        end else if (age_r[c] != AGE_MIN) begin
          age_r[c] <= age_r[c] + 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Guard invalidation
  // --------------------------------------------------------------------------
  // A gate edge, list swap, time step or restart changes the open time left
  // before the guard pipeline has seen it, and a dequeue raises the
  // occupancy two cycles before the guard result follows. No head is taken
  // in those windows.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r      <= '0;
      gate_enable_r <= 1'b0;
      deq_d1_r      <= '0;
      deq_d2_r      <= '0;
    end else begin
      gate_enable_r <= i_gate_enable;
      deq_d1_r      <= deq_valid;
      deq_d2_r      <= deq_d1_r;
      if (entry_start || swap || i_time_step || restarting || (i_gate_enable && !gate_enable_r)) begin
        settle_r <= SETTLE;
      end else if (settle_r != '0) begin
        settle_r <= settle_r - 1'b1;
      end
    end
  end

  assign list_moved = i_gate_enable && ((settle_r != '0) || entry_start || swap || i_time_step);
  assign occ_moved_express = deq_d1_r[0] || deq_d2_r[0];
  assign occ_moved_preempt = occ_moved_express || deq_d1_r[1] || deq_d2_r[1];

  // --------------------------------------------------------------------------
  // True wire time of a cut-through copy
  // --------------------------------------------------------------------------
  // The tags of the copy are taken at its dequeue, and its stored length
  // arrives from the reader once the frame has ended.
  for (genvar ch = 0; ch < 2; ch++) begin : g_true
    assign deq_cut[ch] = i_head[deq_class[ch]].cut;

    always_ff @(posedge i_clk) begin
      if (deq_valid[ch]) begin
        deq_tags_r[ch] <= tag_bytes(i_head[deq_class[ch]].vid, i_head[deq_class[ch]].seq_valid);
      end
      true_bytes_r[ch] <= BYTES_W'(i_cut_len[ch]) + deq_tags_r[ch];
      true_wire_r[ch]  <= ((true_bytes_r[ch] > BYTES_W'(MIN_TX_LEN)) ? true_bytes_r[ch]
                                                                     : BYTES_W'(MIN_TX_LEN))
                          + BYTES_W'(WIRE_OVERHEAD);
      true_units_r[ch] <= units_of(true_wire_r[ch]);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        true_1_r[ch] <= 1'b0;
        true_2_r[ch] <= 1'b0;
        true_3_r[ch] <= 1'b0;
      end else begin
        true_1_r[ch] <= i_cut_len_valid[ch];
        true_2_r[ch] <= true_1_r[ch];
        true_3_r[ch] <= true_2_r[ch];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Guard band
  // --------------------------------------------------------------------------
  rbt_sched_guard #(
      .SAT_W(SAT_W),
      .OCC_W(OCC_W)
  ) u_guard (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_time_ns        (i_time_raw),
      .i_gate_enable    (i_gate_enable),
      .i_running        (running),
      .i_entry_idx      (entry_idx),
      .i_entry_start    (entry_start),
      .i_entry_end_valid(entry_end_valid),
      .i_entry_end      (entry_end),
      .i_cycle_end_valid(cycle_end_valid),
      .i_cycle_end      (cycle_end),
      .i_cycle_end_swap (cycle_end_swap),
      .i_swap           (swap),
      .i_oper_lead_open (oper_lead_open),
      .i_admin_lead_open(admin_lead_open),
      .i_change_valid   (pending),
      .i_change_time    (o_change_time),
      .i_computing      (computing),
      .i_after_we       (after_we),
      .i_after_idx      (after_idx),
      .i_after_data     (after_data),
      .i_express        (express),
      .i_start_units    (START_UNITS),
      .i_occ_express    (occupancy[0]),
      .i_occ_preempt    (occupancy[1]),
      .i_wire_units     (wire_units_r),
      .o_guard_ok       (guard_ok)
  );

  // --------------------------------------------------------------------------
  // Credit-based shapers
  // --------------------------------------------------------------------------
  // The class, channel and waiting head of each shaper are registered, so a
  // shaper follows a change of its class or of EXPRESS_MAP one cycle late and
  // sees a new head one cycle after it arrives.
  for (genvar s = 0; s < 2; s++) begin : g_cbs
    logic               shaped_deq;
    logic [CLASS_W-1:0] cls;
    logic               on_express;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cbs_enable_r[s] <= 1'b0;
        cbs_class_r[s]  <= '0;
        cbs_mask_r[s]   <= '0;
        on_express_r[s] <= 1'b0;
      end else begin
        cbs_enable_r[s] <= i_cbs_enable[s];
        cbs_class_r[s]  <= i_cbs_class[s];
        cbs_mask_r[s]   <= i_cbs_enable[s] ? (NUM_CLASSES'(1) << i_cbs_class[s]) : '0;
        on_express_r[s] <= express[i_cbs_class[s]];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        head_waiting_r[s] <= 1'b0;
      end else begin
        head_waiting_r[s] <= i_head[cbs_class_r[s]].valid;
      end
    end

    assign cls = cbs_class_r[s];
    assign on_express = on_express_r[s];
    assign shaped_deq = on_express ? (deq_send[0] && deq_class[0] == cls)
                                   : (deq_send[1] && deq_class[1] == cls);

    rbt_sched_cbs #(
        .OCC_W(OCC_W)
    ) u_cbs (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_enable    (cbs_enable_r[s]),
        .i_idle_slope(i_cbs_idle[s]),
        .i_send_slope(i_cbs_send[s]),
        .i_hi_credit (i_cbs_hi[s]),
        .i_lo_credit (i_cbs_lo[s]),
        .i_gate_open (gates[cls]),
        .i_waiting   (head_waiting_r[s]),
        .i_deq       (shaped_deq),
        .i_deq_wait  (on_express ? deq_wait[0] : deq_wait[1]),
        .i_deq_units (on_express ? deq_units[0] : deq_units[1]),
        .o_credit_ok (shaper_ok[s]),
        .i_chan_deq  (on_express ? deq_send[0] : deq_send[1]),
        .i_deq_cut   (on_express ? deq_cut[0] : deq_cut[1]),
        .i_true_valid(on_express ? true_3_r[0] : true_3_r[1]),
        .i_true_units(on_express ? true_units_r[0] : true_units_r[1])
    );
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      credit_ok[c] = 1'b1;
      for (int s = 0; s < 2; s++) begin
        if (cbs_mask_r[s][c] && !shaper_ok[s]) begin
          credit_ok[c] = 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stored heads above QMAX_SDU
  // --------------------------------------------------------------------------
  // The flag is registered from the head and the limit, and it is used only
  // once the head has aged, which covers a change of either. A cut-through
  // head is never flagged, even once its length is known, because its copy
  // stops at QMAX_SDU in the reader.
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      oversize_r[c] <= i_head[c].valid && !i_head[c].cut && (i_head[c].length > i_qmax_sdu[c]);
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      discard[c] = i_head[c].valid && !i_head[c].cut && aged[c] && !just_deq[c] && oversize_r[c];
    end
  end

  // --------------------------------------------------------------------------
  // Selection per channel
  // --------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      ready[c] = i_head[c].valid && aged[c] && !just_deq[c] && !list_moved
               && !(express[c] ? occ_moved_express : occ_moved_preempt)
               && gates[c] && guard_ok[c] && credit_ok[c] && !oversize_r[c];
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      checking[c] = i_head[c].valid && !aged[c] && gates[c];
    end
    eligible[0] = ready & express;
    eligible[1] = PREEMPT_EN ? (ready & ~express) : '0;
    blocking[0] = checking & express;
    blocking[1] = checking & ~express;
    dropping[0] = discard & express;
    dropping[1] = PREEMPT_EN ? (discard & ~express) : '0;
  end

  for (genvar ch = 0; ch < 2; ch++) begin : g_chan
    rbt_sched_chan #(
        .OCC_W(OCC_W)
    ) u_chan (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_eligible   (eligible[ch]),
        .i_blocking   (blocking[ch]),
        .i_discard    (dropping[ch]),
        .i_wire_units (wire_units_r),
        .i_start_units(START_UNITS),
        .i_rd_busy    (i_rd_busy[ch]),
        .i_tx_done    (i_tx_done[ch]),
        .o_deq_valid  (deq_valid[ch]),
        .o_deq_discard(deq_discard[ch]),
        .o_deq_send   (deq_send[ch]),
        .o_deq_class  (deq_class[ch]),
        .o_deq_units  (deq_units[ch]),
        .o_deq_wait   (deq_wait[ch]),
        .o_occupancy  (occupancy[ch]),
        .o_idle       (chan_idle[ch]),
        .i_deq_cut    (deq_cut[ch]),
        .i_true_valid (true_3_r[ch]),
        .i_true_units (true_units_r[ch]),
        .i_started    (i_cut_started[ch]),
        .i_dropped    (i_cut_drop[ch])
    );
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign o_deq_valid    = deq_valid;
  assign o_deq_discard  = deq_discard;
  assign o_deq_class    = deq_class;
  assign o_chan_idle    = chan_idle;
  assign o_gate_state   = gates;
  assign o_mm_hold      = PREEMPT_EN && i_gate_enable && (restarting ? hold_kept_r : hold);
  assign o_running      = running;
  assign o_restarting   = restarting;
  assign o_change_valid = pending;
  assign o_swap         = swap;
  assign o_entry_idx    = entry_idx;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_deq_head_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                      deq_valid[0] |-> i_head[deq_class[0]].valid);
  a_deq_one_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                      deq_valid[0] && deq_valid[1] |-> deq_class[0] != deq_class[1]);
  a_discard_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                      deq_discard[0] |-> !i_head[deq_class[0]].cut && oversize_r[deq_class[0]]);
  a_discard_stored_pre :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                      deq_discard[1] |-> !i_head[deq_class[1]].cut && oversize_r[deq_class[1]]);
  a_deq_pre_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                      deq_valid[1] |-> i_head[deq_class[1]].valid && !express[deq_class[1]]);
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_check
    a_head_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) stored_r[c] && stored[c] |-> $stable(
        i_head[c]
    ));
  end
  a_analyze_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) analyzer_busy |-> !swap);
`endif

endmodule
