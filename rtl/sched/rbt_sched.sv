// ============================================================================
// rbt_sched.sv : gate lists, shapers and transmission selection
// ============================================================================
module rbt_sched
  import rbt_pkg::*;
#(
    parameter bit PREEMPT_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // time base
    input  logic [TIME_W-1:0] i_time_ns,
    output logic [TIME_W-1:0] o_time_ns,
    output logic              o_time_step,

    // queues and readers
    input  head_t [  NUM_QUEUES-1:0]              i_head,
    output logic  [NUM_CHANNELS-1:0]              o_deq_valid,
    output logic  [NUM_CHANNELS-1:0]              o_deq_discard,
    output logic  [NUM_CHANNELS-1:0][CLASS_W-1:0] o_deq_class,
    input  logic  [NUM_CHANNELS-1:0]              i_rd_busy,
    input  logic  [NUM_CHANNELS-1:0]              i_tx_done,
    output logic  [NUM_CHANNELS-1:0]              o_chan_idle,
    input  logic  [NUM_CHANNELS-1:0]              i_cut_len_valid,
    input  logic  [NUM_CHANNELS-1:0][  LEN_W-1:0] i_cut_len,
    input  logic  [NUM_CHANNELS-1:0]              i_cut_started,
    input  logic  [NUM_CHANNELS-1:0]              i_cut_drop,

    // port configuration shared with other units
    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]            o_express_map,
    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][LEN_W-1:0] o_qmax_sdu,
    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]            o_shaped_map,
    input  logic [NUM_PORTS-1:0]                             i_untag_en,
    input  logic [NUM_PORTS-1:0][      VID_W-1:0]            i_untag_vid,

    // MAC merge and monitors
    output logic [NUM_PORTS-1:0]                  o_mm_hold,
    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] o_gate_state,

    // admission: list summaries, swap approval, shaper lock
    input  logic                        i_sum_req,
    input  logic      [     PORT_W-1:0] i_sum_port,
    input  bank_e                       i_sum_bank,
    output list_sum_t [NUM_CLASSES-1:0] o_sum,
    output logic                        o_swap_req,
    output logic      [     PORT_W-1:0] o_swap_port,
    input  logic                        i_swap_ack,
    input  logic      [     PORT_W-1:0] i_swap_ack_port,
    input  logic                        i_swap_ok,
    input  logic      [  NUM_PORTS-1:0] i_port_reserved,

    output logic     o_init_done,
    input  cfg_req_t i_cfg_req,
    output cfg_rsp_t o_cfg_rsp,
    output logic     o_irq_swap
);

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------
  logic  [    TIME_W-1:0]                                                   time_ns;
  logic                                                                     time_step;
  logic  [          31:0]                                                   step_thresh;
  logic  [          31:0]                                                   step_count;

  logic  [ NUM_PORTS-1:0]                                                   gate_enable;
  logic  [ NUM_PORTS-1:0][NUM_CLASSES-1:0]                                  admin_gates;
  logic  [ NUM_PORTS-1:0][     TIME_W-1:0]                                  admin_base;
  logic  [ NUM_PORTS-1:0][ INTERVAL_W-1:0]                                  admin_cycle;
  logic  [ NUM_PORTS-1:0][ INTERVAL_W-1:0]                                  admin_ext;
  logic  [ NUM_PORTS-1:0][   LIST_IDX_W:0]                                  admin_len;
  logic  [ NUM_PORTS-1:0][NUM_CLASSES-1:0]                                  express_map;
  logic  [ NUM_PORTS-1:0][            1:0]                                  cbs_enable;
  logic  [ NUM_PORTS-1:0][            1:0][    CLASS_W-1:0]                 cbs_class;
  logic  [ NUM_PORTS-1:0][            1:0][           31:0]                 cbs_idle;
  logic  [ NUM_PORTS-1:0][            1:0][           31:0]                 cbs_send;
  logic  [ NUM_PORTS-1:0][            1:0][           31:0]                 cbs_hi;
  logic  [ NUM_PORTS-1:0][            1:0][           31:0]                 cbs_lo;

  logic  [ NUM_PORTS-1:0][            1:0]                                  sdu_drop;

  logic  [ NUM_PORTS-1:0]                                                   mem_req;
  logic                                                                     mem_write;
  bank_e                                                                    mem_bank;
  logic  [LIST_IDX_W-1:0]                                                   mem_idx;
  logic  [           9:0]                                                   mem_wpayload;
  logic  [INTERVAL_W-1:0]                                                   mem_winterval;
  logic  [ NUM_PORTS-1:0]                                                   mem_ready;
  logic  [ NUM_PORTS-1:0][            9:0]                                  mem_rpayload;
  logic  [ NUM_PORTS-1:0][ INTERVAL_W-1:0]                                  mem_rinterval;

  logic  [ NUM_PORTS-1:0]                                                   port_init_done;
  logic  [ NUM_PORTS-1:0]                                                   running;
  logic  [ NUM_PORTS-1:0]                                                   restarting;
  logic  [ NUM_PORTS-1:0]                                                   copying;
  logic  [ NUM_PORTS-1:0]                                                   change_valid;
  logic  [ NUM_PORTS-1:0]                                                   swap;
  logic  [ NUM_PORTS-1:0][     TIME_W-1:0]                                  change_time;
  logic  [ NUM_PORTS-1:0][     TIME_W-1:0]                                  change_min;
  logic  [ NUM_PORTS-1:0]                                                   refused;
  logic  [ NUM_PORTS-1:0][     TIME_W-1:0]                                  oper_base;
  logic  [ NUM_PORTS-1:0][ INTERVAL_W-1:0]                                  oper_cycle;
  logic  [ NUM_PORTS-1:0][ INTERVAL_W-1:0]                                  oper_ext;
  logic  [ NUM_PORTS-1:0][   LIST_IDX_W:0]                                  oper_len;
  logic  [ NUM_PORTS-1:0][ LIST_IDX_W-1:0]                                  entry_idx;
  logic  [ NUM_PORTS-1:0][            1:0][NUM_CLASSES-1:0][INTERVAL_W-1:0] closed_max;
  logic  [ NUM_PORTS-1:0][            1:0][NUM_CLASSES-1:0][INTERVAL_W-1:0] open_min;
  logic  [ NUM_PORTS-1:0][            1:0][NUM_CLASSES-1:0][INTERVAL_W-1:0] lead_closed;
  logic  [ NUM_PORTS-1:0][            1:0][NUM_CLASSES-1:0][INTERVAL_W-1:0] trail_closed;
  logic  [ NUM_PORTS-1:0]                                                   analyze;
  logic  [ NUM_PORTS-1:0]                                                   analyze_done;
  logic  [ NUM_PORTS-1:0]                                                   commit;
  logic  [ NUM_PORTS-1:0]                                                   admin_valid;

  // --------------------------------------------------------------------------
  // Time base
  // --------------------------------------------------------------------------
  rbt_sched_time u_time (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_time_ns    (i_time_ns),
      .i_step_thresh(step_thresh),
      .o_time_ns    (time_ns),
      .o_time_step  (time_step),
      .o_step_count (step_count)
  );

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  rbt_sched_regs u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_done    (o_init_done),
      .i_cfg_req      (i_cfg_req),
      .o_cfg_rsp      (o_cfg_rsp),
      .i_time_ns      (time_ns),
      .i_step_count   (step_count),
      .o_step_thresh  (step_thresh),
      .o_gate_enable  (gate_enable),
      .o_admin_gates  (admin_gates),
      .o_admin_base   (admin_base),
      .o_admin_cycle  (admin_cycle),
      .o_admin_ext    (admin_ext),
      .o_admin_len    (admin_len),
      .o_express_map  (express_map),
      .o_qmax_sdu     (o_qmax_sdu),
      .o_cbs_enable   (cbs_enable),
      .o_cbs_class    (cbs_class),
      .o_cbs_idle     (cbs_idle),
      .o_cbs_send     (cbs_send),
      .o_cbs_hi       (cbs_hi),
      .o_cbs_lo       (cbs_lo),
      .i_port_reserved(i_port_reserved),
      .i_sdu_drop     (sdu_drop),
      .o_mem_req      (mem_req),
      .o_mem_write    (mem_write),
      .o_mem_bank     (mem_bank),
      .o_mem_idx      (mem_idx),
      .o_mem_wpayload (mem_wpayload),
      .o_mem_winterval(mem_winterval),
      .i_mem_ready    (mem_ready),
      .i_mem_rpayload (mem_rpayload),
      .i_mem_rinterval(mem_rinterval),
      .i_running      (running),
      .i_restarting   (restarting),
      .i_copying      (copying),
      .i_change_valid (change_valid),
      .i_swap         (swap),
      .i_change_time  (change_time),
      .i_change_min   (change_min),
      .i_refused      (refused),
      .i_oper_base    (oper_base),
      .i_oper_cycle   (oper_cycle),
      .i_oper_ext     (oper_ext),
      .i_oper_len     (oper_len),
      .i_entry_idx    (entry_idx),
      .i_gate_state   (o_gate_state),
      .i_closed_max   (closed_max),
      .i_open_min     (open_min),
      .i_lead_closed  (lead_closed),
      .i_trail_closed (trail_closed),
      .o_analyze      (analyze),
      .i_analyze_done (analyze_done),
      .o_commit       (commit),
      .o_admin_valid  (admin_valid),
      .o_swap_req     (o_swap_req),
      .o_swap_port    (o_swap_port),
      .i_swap_ack     (i_swap_ack),
      .i_swap_ack_port(i_swap_ack_port),
      .i_swap_ok      (i_swap_ok),
      .o_irq_swap     (o_irq_swap)
  );

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [1:0] rd_busy;
    logic [1:0] tx_done;
    logic [1:0] deq_valid;
    logic [1:0] deq_discard;
    logic [1:0][CLASS_W-1:0] deq_class;
    logic [1:0] chan_idle;
    logic [1:0] cut_len_valid;
    logic [1:0][LEN_W-1:0] cut_len;
    logic [1:0] cut_started;
    logic [1:0] cut_drop;

    assign rd_busy = {i_rd_busy[NUM_PORTS+p], i_rd_busy[p]};
    assign tx_done = {i_tx_done[NUM_PORTS+p], i_tx_done[p]};
    assign cut_len_valid = {i_cut_len_valid[NUM_PORTS+p], i_cut_len_valid[p]};
    assign cut_len = {i_cut_len[NUM_PORTS+p], i_cut_len[p]};
    assign cut_started = {i_cut_started[NUM_PORTS+p], i_cut_started[p]};
    assign cut_drop = {i_cut_drop[NUM_PORTS+p], i_cut_drop[p]};

    rbt_sched_port #(
        .PREEMPT_EN(PREEMPT_EN),
        .FAST      (p < NUM_FAST_PORTS)
    ) u_port (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_time_raw     (i_time_ns),
        .i_time_step    (time_step),
        .i_gate_enable  (gate_enable[p]),
        .i_admin_gates  (admin_gates[p]),
        .i_admin_base   (admin_base[p]),
        .i_admin_cycle  (admin_cycle[p]),
        .i_admin_ext    (admin_ext[p]),
        .i_admin_len    (admin_len[p]),
        .i_express_map  (express_map[p]),
        .i_qmax_sdu     (o_qmax_sdu[p]),
        .i_cbs_enable   (cbs_enable[p]),
        .i_cbs_class    (cbs_class[p]),
        .i_cbs_idle     (cbs_idle[p]),
        .i_cbs_send     (cbs_send[p]),
        .i_cbs_hi       (cbs_hi[p]),
        .i_cbs_lo       (cbs_lo[p]),
        .i_untag_en     (i_untag_en[p]),
        .i_untag_vid    (i_untag_vid[p]),
        .i_head         (i_head[p*NUM_CLASSES+:NUM_CLASSES]),
        .i_rd_busy      (rd_busy),
        .i_tx_done      (tx_done),
        .o_deq_valid    (deq_valid),
        .o_deq_discard  (deq_discard),
        .o_deq_class    (deq_class),
        .o_chan_idle    (chan_idle),
        .o_gate_state   (o_gate_state[p]),
        .o_mm_hold      (o_mm_hold[p]),
        .i_cut_len_valid(cut_len_valid),
        .i_cut_len      (cut_len),
        .i_cut_started  (cut_started),
        .i_cut_drop     (cut_drop),
        .i_analyze      (analyze[p]),
        .o_analyze_done (analyze_done[p]),
        .i_commit       (commit[p]),
        .i_mem_req      (mem_req[p]),
        .i_mem_write    (mem_write),
        .i_mem_bank     (mem_bank),
        .i_mem_idx      (mem_idx),
        .i_mem_wpayload (mem_wpayload),
        .i_mem_winterval(mem_winterval),
        .o_mem_ready    (mem_ready[p]),
        .o_mem_rpayload (mem_rpayload[p]),
        .o_mem_rinterval(mem_rinterval[p]),
        .o_init_done    (port_init_done[p]),
        .o_running      (running[p]),
        .o_restarting   (restarting[p]),
        .o_change_valid (change_valid[p]),
        .o_change_time  (change_time[p]),
        .o_change_min   (change_min[p]),
        .o_refused      (refused[p]),
        .o_swap         (swap[p]),
        .o_copying      (copying[p]),
        .o_oper_base    (oper_base[p]),
        .o_oper_cycle   (oper_cycle[p]),
        .o_oper_ext     (oper_ext[p]),
        .o_oper_len     (oper_len[p]),
        .o_entry_idx    (entry_idx[p]),
        .o_closed_max   (closed_max[p]),
        .o_open_min     (open_min[p]),
        .o_lead_closed  (lead_closed[p]),
        .o_trail_closed (trail_closed[p])
    );

    assign o_deq_valid[p]             = deq_valid[0];
    assign o_deq_valid[NUM_PORTS+p]   = deq_valid[1];
    assign o_deq_discard[p]           = deq_discard[0];
    assign o_deq_discard[NUM_PORTS+p] = deq_discard[1];
    assign sdu_drop[p]                = deq_discard;
    assign o_deq_class[p]             = deq_class[0];
    assign o_deq_class[NUM_PORTS+p]   = deq_class[1];
    assign o_chan_idle[p]             = chan_idle[0];
    assign o_chan_idle[NUM_PORTS+p]   = chan_idle[1];
  end

  // --------------------------------------------------------------------------
  // Shared port settings and list summaries
  // --------------------------------------------------------------------------
  rbt_sched_sum #(
      .PREEMPT_EN(PREEMPT_EN)
  ) u_sum (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_express_map   (express_map),
      .i_cbs_enable    (cbs_enable),
      .i_cbs_class     (cbs_class),
      .o_express_map   (o_express_map),
      .o_shaped_map    (o_shaped_map),
      .i_port_init_done(port_init_done),
      .o_init_done     (o_init_done),
      .i_running       (running),
      .i_admin_valid   (admin_valid),
      .i_gate_enable   (gate_enable),
      .i_oper_cycle    (oper_cycle),
      .i_oper_ext      (oper_ext),
      .i_admin_cycle   (admin_cycle),
      .i_admin_ext     (admin_ext),
      .i_closed_max    (closed_max),
      .i_open_min      (open_min),
      .i_lead_closed   (lead_closed),
      .i_trail_closed  (trail_closed),
      .i_sum_req       (i_sum_req),
      .i_sum_port      (i_sum_port),
      .i_sum_bank      (i_sum_bank),
      .o_sum           (o_sum)
  );

  assign o_time_ns   = time_ns;
  assign o_time_step = time_step;

`ifndef SYNTHESIS
  a_swap_req_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_swap_req |=> !o_swap_req);
`endif

endmodule
