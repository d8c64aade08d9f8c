// ============================================================================
// rbt_top.sv : eight-port time-sensitive bridge
// ============================================================================
module rbt_top
  import rbt_pkg::*;
#(
    parameter bit FRER_EN    = 1'b1,
    parameter bit PREEMPT_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [TIME_W-1:0] i_time_ns,

    // receive
    input  logic [NUM_PORTS-1:0]             i_rx_tvalid,
    output logic [NUM_PORTS-1:0]             o_rx_tready,
    input  logic [NUM_PORTS-1:0][AXIS_W-1:0] i_rx_tdata,
    input  logic [NUM_PORTS-1:0][KEEP_W-1:0] i_rx_tkeep,
    input  logic [NUM_PORTS-1:0]             i_rx_tlast,
    input  logic [NUM_PORTS-1:0]             i_rx_tuser,

    // express transmit
    output logic [NUM_PORTS-1:0]             o_txe_tvalid,
    input  logic [NUM_PORTS-1:0]             i_txe_tready,
    output logic [NUM_PORTS-1:0][AXIS_W-1:0] o_txe_tdata,
    output logic [NUM_PORTS-1:0][KEEP_W-1:0] o_txe_tkeep,
    output logic [NUM_PORTS-1:0]             o_txe_tlast,
    output logic [NUM_PORTS-1:0]             o_txe_tuser,

    // preemptable transmit
    output logic [NUM_PORTS-1:0]             o_txp_tvalid,
    input  logic [NUM_PORTS-1:0]             i_txp_tready,
    output logic [NUM_PORTS-1:0][AXIS_W-1:0] o_txp_tdata,
    output logic [NUM_PORTS-1:0][KEEP_W-1:0] o_txp_tkeep,
    output logic [NUM_PORTS-1:0]             o_txp_tlast,
    output logic [NUM_PORTS-1:0]             o_txp_tuser,

    output logic [NUM_PORTS-1:0]                  o_mm_hold,
    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] o_gate_state,

    // AXI4-Lite
    input  logic        i_axil_awvalid,
    output logic        o_axil_awready,
    input  logic [31:0] i_axil_awaddr,
    input  logic        i_axil_wvalid,
    output logic        o_axil_wready,
    input  logic [31:0] i_axil_wdata,
    input  logic [ 3:0] i_axil_wstrb,
    output logic        o_axil_bvalid,
    input  logic        i_axil_bready,
    output logic [ 1:0] o_axil_bresp,
    input  logic        i_axil_arvalid,
    output logic        o_axil_arready,
    input  logic [31:0] i_axil_araddr,
    output logic        o_axil_rvalid,
    input  logic        i_axil_rready,
    output logic [31:0] o_axil_rdata,
    output logic [ 1:0] o_axil_rresp,

    output logic o_irq
);

  // --------------------------------------------------------------------------
  // Interconnect
  // --------------------------------------------------------------------------
  localparam int unsigned NUM_IRQ = 5;

  cfg_req_t  [   NUM_UNITS-1:0]                             cfg_req;
  cfg_rsp_t  [   NUM_UNITS-1:0]                             cfg_rsp;
  logic      [     NUM_IRQ-1:0]                             irq_event;

  logic                                                     init_done;
  logic                                                     ingress_init_done;
  logic                                                     psfp_init_done;
  logic                                                     frer_init_done;
  logic                                                     buffer_init_done;
  logic                                                     sched_init_done;
  logic                                                     edit_init_done;
  logic                                                     admit_init_done;

  logic      [   NUM_PORTS-1:0]                             wr_valid;
  logic      [   NUM_PORTS-1:0]                             wr_ready;
  wr_word_t  [   NUM_PORTS-1:0]                             wr_word;

  logic                                                     ingress_evt_valid;
  evt_t                                                     ingress_evt;
  logic                                                     mid_evt_valid;
  evt_t                                                     mid_evt;
  logic                                                     psfp_evt_valid;
  evt_t                                                     psfp_evt;
  logic                                                     adm_evt_valid;
  evt_t                                                     adm_evt;
  logic                                                     enq_evt_valid;
  evt_t                                                     enq_evt;
  logic                                                     rel_rd_valid;
  logic      [      CELL_W-1:0]                             rel_rd_frame;

  logic                                                     sel_valid;
  logic      [    HANDLE_W-1:0]                             sel_handle;
  logic                                                     sel_recovery;
  logic      [   NUM_PORTS-1:0]                             sel_admitted;

  logic      [      TIME_W-1:0]                             time_ns;
  logic                                                     time_step;

  head_t     [  NUM_QUEUES-1:0]                             head;
  logic      [NUM_CHANNELS-1:0]                             deq_valid;
  logic      [NUM_CHANNELS-1:0]                             deq_discard;
  logic      [NUM_CHANNELS-1:0][    CLASS_W-1:0]            deq_class;
  logic      [NUM_CHANNELS-1:0]                             rd_busy;
  logic      [NUM_CHANNELS-1:0]                             chan_idle;
  logic      [NUM_CHANNELS-1:0]                             tx_done;
  logic      [NUM_CHANNELS-1:0]                             cut_len_valid;
  logic      [NUM_CHANNELS-1:0][      LEN_W-1:0]            cut_len;
  logic      [NUM_CHANNELS-1:0]                             cut_started;
  logic      [NUM_CHANNELS-1:0]                             cut_drop;

  logic      [NUM_CHANNELS-1:0]                             rd_valid;
  logic      [NUM_CHANNELS-1:0]                             rd_ready;
  rd_word_t  [NUM_CHANNELS-1:0]                             rd_word;

  logic      [   NUM_PORTS-1:0][NUM_CLASSES-1:0]            express_map;
  logic      [   NUM_PORTS-1:0][NUM_CLASSES-1:0][LEN_W-1:0] qmax_sdu;
  logic      [   NUM_PORTS-1:0][NUM_CLASSES-1:0]            shaped_map;
  logic      [   NUM_PORTS-1:0]                             untag_en;
  logic      [   NUM_PORTS-1:0][      VID_W-1:0]            untag_vid;

  logic                                                     flip;
  logic                                                     flip_pending;
  logic                                                     table_busy;
  logic                                                     table_restore;
  logic      [   NUM_PORTS-1:0][NUM_CLASSES-1:0]            reserved_classes;
  logic      [   NUM_PORTS-1:0][    CLASS_W-1:0]            be_class;
  logic                                                     sum_req;
  logic      [      PORT_W-1:0]                             sum_port;
  bank_e                                                    sum_bank;
  list_sum_t [ NUM_CLASSES-1:0]                             sum;
  logic                                                     swap_req;
  logic      [      PORT_W-1:0]                             swap_port;
  logic                                                     swap_ack;
  logic      [      PORT_W-1:0]                             swap_ack_port;
  logic                                                     swap_ok;
  logic      [   NUM_PORTS-1:0]                             port_reserved;

  // --------------------------------------------------------------------------
  // Initialization join and START select
  // --------------------------------------------------------------------------
  rbt_top_join u_init_join (
      .i_unit_init_done({
        admit_init_done,
        edit_init_done,
        sched_init_done,
        buffer_init_done,
        frer_init_done,
        psfp_init_done,
        ingress_init_done
      }),
      .o_init_done(init_done),
      .i_evt_valid(ingress_evt_valid),
      .i_evt_kind(ingress_evt.kind),
      .o_sel_valid(sel_valid)
  );

  // --------------------------------------------------------------------------
  // Receive and identification
  // --------------------------------------------------------------------------
  rbt_ingress u_ingress (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rx_tvalid    (i_rx_tvalid),
      .o_rx_tready    (o_rx_tready),
      .i_rx_tdata     (i_rx_tdata),
      .i_rx_tkeep     (i_rx_tkeep),
      .i_rx_tlast     (i_rx_tlast),
      .i_rx_tuser     (i_rx_tuser),
      .i_init_done    (init_done),
      .o_init_done    (ingress_init_done),
      .o_wr_valid     (wr_valid),
      .i_wr_ready     (wr_ready),
      .o_wr_word      (wr_word),
      .o_evt_valid    (ingress_evt_valid),
      .o_evt          (ingress_evt),
      .i_express_map  (express_map),
      .i_flip         (flip),
      .i_flip_pending (flip_pending),
      .i_table_restore(table_restore),
      .o_table_busy   (table_busy),
      .i_cfg_req      (cfg_req[UNIT_INGRESS]),
      .o_cfg_rsp      (cfg_rsp[UNIT_INGRESS]),
      .o_irq_table    (irq_event[0])
  );

  assign sel_handle = ingress_evt.handle;

  // --------------------------------------------------------------------------
  // Filtering and policing
  // --------------------------------------------------------------------------
  rbt_psfp u_psfp (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_time_raw (i_time_ns),
      .i_time_ns  (time_ns),
      .i_time_step(time_step),
      .i_evt_valid(ingress_evt_valid),
      .i_evt      (ingress_evt),
      .o_mid_valid(mid_evt_valid),
      .o_mid_evt  (mid_evt),
      .o_evt_valid(psfp_evt_valid),
      .o_evt      (psfp_evt),
      .o_init_done(psfp_init_done),
      .i_cfg_req  (cfg_req[UNIT_PSFP]),
      .o_cfg_rsp  (cfg_rsp[UNIT_PSFP]),
      .o_irq_gate (irq_event[1])
  );

  // --------------------------------------------------------------------------
  // Replication and elimination
  // --------------------------------------------------------------------------
  if (FRER_EN) begin : g_frer
    rbt_frer u_frer (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_entry_valid  (ingress_evt_valid),
        .i_entry        (ingress_evt),
        .i_evt_valid    (adm_evt_valid),
        .i_evt          (adm_evt),
        .i_metered_valid(psfp_evt_valid),
        .i_metered      (psfp_evt),
        .o_evt_valid    (enq_evt_valid),
        .o_evt          (enq_evt),
        .o_rel_rd_valid (rel_rd_valid),
        .o_rel_rd_frame (rel_rd_frame),
        .i_sel_valid    (sel_valid),
        .i_sel_handle   (sel_handle),
        .o_sel_recovery (sel_recovery),
        .o_init_done    (frer_init_done),
        .i_cfg_req      (cfg_req[UNIT_FRER]),
        .o_cfg_rsp      (cfg_rsp[UNIT_FRER]),
        .o_irq_frer     (irq_event[2])
    );
  end else begin : g_no_frer
    rbt_evt_join u_join (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_evt_valid    (adm_evt_valid),
        .i_evt          (adm_evt),
        .i_metered_valid(psfp_evt_valid),
        .i_metered      (psfp_evt),
        .o_evt_valid    (enq_evt_valid),
        .o_evt          (enq_evt)
    );
    assign sel_recovery       = 1'b0;
    assign rel_rd_valid       = 1'b0;
    assign rel_rd_frame       = '0;
    assign frer_init_done     = 1'b1;
    assign irq_event[2]       = 1'b0;
    assign cfg_rsp[UNIT_FRER] = '{ready: cfg_req[UNIT_FRER].valid, err: 1'b1, rdata: '0};
  end

  // --------------------------------------------------------------------------
  // Buffer
  // --------------------------------------------------------------------------
  rbt_buffer u_buffer (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_wr_valid        (wr_valid),
      .o_wr_ready        (wr_ready),
      .i_wr_word         (wr_word),
      .i_adm_evt_valid   (mid_evt_valid),
      .i_adm_evt         (mid_evt),
      .o_adm_evt_valid   (adm_evt_valid),
      .o_adm_evt         (adm_evt),
      .i_sel_recovery    (sel_recovery),
      .i_sel_admitted    (sel_admitted),
      .i_enq_evt_valid   (enq_evt_valid),
      .i_enq_evt         (enq_evt),
      .i_rel_rd_valid    (rel_rd_valid),
      .i_rel_rd_frame    (rel_rd_frame),
      .i_express_map     (express_map),
      .i_chan_idle       (chan_idle),
      .i_qmax_sdu        (qmax_sdu),
      .o_head            (head),
      .i_deq_valid       (deq_valid),
      .i_deq_discard     (deq_discard),
      .i_deq_class       (deq_class),
      .o_rd_busy         (rd_busy),
      .o_cut_len_valid   (cut_len_valid),
      .o_cut_len         (cut_len),
      .o_cut_started     (cut_started),
      .o_cut_drop        (cut_drop),
      .o_rd_valid        (rd_valid),
      .i_rd_ready        (rd_ready),
      .o_rd_word         (rd_word),
      .o_reserved_classes(reserved_classes),
      .o_be_class        (be_class),
      .i_port_reserved   (port_reserved),
      .o_init_done       (buffer_init_done),
      .i_cfg_req         (cfg_req[UNIT_BUFFER]),
      .o_cfg_rsp         (cfg_rsp[UNIT_BUFFER])
  );

  // --------------------------------------------------------------------------
  // Scheduler
  // --------------------------------------------------------------------------
  rbt_sched #(
      .PREEMPT_EN(PREEMPT_EN)
  ) u_sched (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_time_ns      (i_time_ns),
      .o_time_ns      (time_ns),
      .o_time_step    (time_step),
      .i_head         (head),
      .o_deq_valid    (deq_valid),
      .o_deq_discard  (deq_discard),
      .o_deq_class    (deq_class),
      .i_rd_busy      (rd_busy),
      .i_tx_done      (tx_done),
      .o_chan_idle    (chan_idle),
      .i_cut_len_valid(cut_len_valid),
      .i_cut_len      (cut_len),
      .i_cut_started  (cut_started),
      .i_cut_drop     (cut_drop),
      .o_express_map  (express_map),
      .o_qmax_sdu     (qmax_sdu),
      .o_shaped_map   (shaped_map),
      .i_untag_en     (untag_en),
      .i_untag_vid    (untag_vid),
      .o_mm_hold      (o_mm_hold),
      .o_gate_state   (o_gate_state),
      .i_sum_req      (sum_req),
      .i_sum_port     (sum_port),
      .i_sum_bank     (sum_bank),
      .o_sum          (sum),
      .o_swap_req     (swap_req),
      .o_swap_port    (swap_port),
      .i_swap_ack     (swap_ack),
      .i_swap_ack_port(swap_ack_port),
      .i_swap_ok      (swap_ok),
      .i_port_reserved(port_reserved),
      .o_init_done    (sched_init_done),
      .i_cfg_req      (cfg_req[UNIT_SCHED]),
      .o_cfg_rsp      (cfg_rsp[UNIT_SCHED]),
      .o_irq_swap     (irq_event[3])
  );

  // --------------------------------------------------------------------------
  // Editor
  // --------------------------------------------------------------------------
  rbt_edit #(
      .PREEMPT_EN(PREEMPT_EN)
  ) u_edit (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rd_valid  (rd_valid),
      .o_rd_ready  (rd_ready),
      .i_rd_word   (rd_word),
      .o_txe_tvalid(o_txe_tvalid),
      .i_txe_tready(i_txe_tready),
      .o_txe_tdata (o_txe_tdata),
      .o_txe_tkeep (o_txe_tkeep),
      .o_txe_tlast (o_txe_tlast),
      .o_txe_tuser (o_txe_tuser),
      .o_txp_tvalid(o_txp_tvalid),
      .i_txp_tready(i_txp_tready),
      .o_txp_tdata (o_txp_tdata),
      .o_txp_tkeep (o_txp_tkeep),
      .o_txp_tlast (o_txp_tlast),
      .o_txp_tuser (o_txp_tuser),
      .o_tx_done   (tx_done),
      .o_untag_en  (untag_en),
      .o_untag_vid (untag_vid),
      .o_init_done (edit_init_done),
      .i_cfg_req   (cfg_req[UNIT_EDIT]),
      .o_cfg_rsp   (cfg_rsp[UNIT_EDIT])
  );

  // --------------------------------------------------------------------------
  // Admission
  // --------------------------------------------------------------------------
  rbt_admit #(
      .PREEMPT_EN(PREEMPT_EN)
  ) u_admit (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_sel_valid       (sel_valid),
      .i_sel_handle      (sel_handle),
      .o_sel_admitted    (sel_admitted),
      .o_flip            (flip),
      .o_flip_pending    (flip_pending),
      .o_table_restore   (table_restore),
      .i_table_busy      (table_busy),
      .o_sum_req         (sum_req),
      .o_sum_port        (sum_port),
      .o_sum_bank        (sum_bank),
      .i_sum             (sum),
      .i_swap_req        (swap_req),
      .i_swap_port       (swap_port),
      .o_swap_ack        (swap_ack),
      .o_swap_ack_port   (swap_ack_port),
      .o_swap_ok         (swap_ok),
      .o_port_reserved   (port_reserved),
      .i_express_map     (express_map),
      .i_qmax_sdu        (qmax_sdu),
      .i_shaped_map      (shaped_map),
      .i_reserved_classes(reserved_classes),
      .i_be_class        (be_class),
      .o_init_done       (admit_init_done),
      .i_cfg_req         (cfg_req[UNIT_ADMIT]),
      .o_cfg_rsp         (cfg_rsp[UNIT_ADMIT]),
      .o_irq_admit       (irq_event[4])
  );

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  rbt_regs #(
      .FRER_EN   (FRER_EN),
      .PREEMPT_EN(PREEMPT_EN),
      .NUM_IRQ   (NUM_IRQ)
  ) u_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_cfg_req     (cfg_req),
      .i_cfg_rsp     (cfg_rsp),
      .i_init_done   (init_done),
      .i_irq_event   (irq_event),
      .o_irq         (o_irq)
  );

  // Window 0 is served inside rbt_regs, so its request lane goes nowhere.
  assign cfg_rsp[UNIT_GLOBAL] = '0;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_global_req;
  assign unused_global_req = ^cfg_req[UNIT_GLOBAL];
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // Assertions between units
  // ==========================================================================
`ifndef SYNTHESIS
  // Every stage above takes one event per cycle and passes it on after a
  // fixed latency. The count of events inside a stage is checked against a
  // bound above the latency of every stage, so that the checks hold however
  // the stages are retimed. A duplicate shows as a count that falls below
  // zero, and a lost event as a count left over once the stage has seen no
  // input for longer than the bound.
  localparam int unsigned EVT_STAGES = 3;
  localparam int unsigned EVT_FLIGHT_MAX = 24;
  localparam int unsigned EVT_FLIGHT_W = $clog2(EVT_FLIGHT_MAX + 2);

  typedef enum logic [1:0] {
    EVT_IF_INGRESS,
    EVT_IF_FILTERED,
    EVT_IF_ADMIT,
    EVT_IF_ENQUEUE
  } evt_if_e;

  logic [    EVT_STAGES:0]                   evt_if_valid;
  evt_t [    EVT_STAGES:0]                   evt_if;
  logic [    EVT_STAGES:0]                   evt_if_frame;
  logic [  EVT_STAGES-1:0][EVT_FLIGHT_W-1:0] evt_flight_r;
  logic [  EVT_STAGES-1:0][EVT_FLIGHT_W-1:0] evt_quiet_r;
  logic [    EVT_STAGES:0][   NUM_PORTS-1:0] evt_open_r;
  logic [   NUM_UNITS-1:0]                   unit_done;
  logic [   NUM_UNITS-1:0]                   unit_done_r;
  logic                                      init_done_r;
  logic [NUM_CHANNELS-1:0]                   rd_busy_r;

  assign evt_if_valid = {enq_evt_valid, adm_evt_valid, mid_evt_valid, ingress_evt_valid};
  assign evt_if       = {enq_evt, adm_evt, mid_evt, ingress_evt};

  // Releases of held frames carry no START or END and are not counted.
  always_comb begin
    for (int i = 0; i <= EVT_STAGES; i++) begin
      evt_if_frame[i] = evt_if_valid[i] && (evt_if[i].kind != EVT_RELEASE);
    end
  end

  assign unit_done = {
    admit_init_done,
    edit_init_done,
    sched_init_done,
    buffer_init_done,
    frer_init_done,
    psfp_init_done,
    ingress_init_done,
    1'b1
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_flight_r <= '0;
      evt_quiet_r  <= '0;
      evt_open_r   <= '0;
      unit_done_r  <= '0;
      init_done_r  <= 1'b0;
      rd_busy_r    <= '0;
    end else begin
      for (int i = 0; i < EVT_STAGES; i++) begin
        evt_flight_r[i] <= evt_flight_r[i] + EVT_FLIGHT_W'(evt_if_frame[i])
                         - EVT_FLIGHT_W'(evt_if_frame[i+1]);
        if (evt_if_frame[i]) begin
          evt_quiet_r[i] <= '0;
        end else if (32'(evt_quiet_r[i]) <= EVT_FLIGHT_MAX) begin
          evt_quiet_r[i] <= evt_quiet_r[i] + 1'b1;
        end
      end
      for (int i = 0; i <= EVT_STAGES; i++) begin
        if (evt_if_frame[i]) begin
          evt_open_r[i][evt_if[i].port] <= (evt_if[i].kind == EVT_START);
        end
      end
      unit_done_r <= unit_done;
      init_done_r <= init_done;
      rd_busy_r   <= rd_busy;
    end
  end

  // ---- event interfaces ----------------------------------------------------
  for (genvar i = 0; i <= EVT_STAGES; i++) begin : g_evt_if
    a_evt_kind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        evt_if_valid[i] |-> evt_if[i].kind == EVT_START || evt_if[i].kind == EVT_END
                            || (evt_if[i].kind == EVT_RELEASE && i == int'(EVT_IF_ENQUEUE)));
    a_evt_start_end :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        evt_if_frame[i] |-> evt_open_r[i][evt_if[i].port] == (evt_if[i].kind == EVT_END));
  end

  for (genvar i = 0; i < EVT_STAGES; i++) begin : g_evt_stage
    a_evt_no_duplicate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        evt_if_frame[i+1] && !evt_if_frame[i] |-> evt_flight_r[i] != '0);
    a_evt_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(evt_flight_r[i]) <= EVT_FLIGHT_MAX);
    a_evt_no_loss :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(evt_quiet_r[i]) > EVT_FLIGHT_MAX |-> evt_flight_r[i] == '0);
  end

  // ---- dequeues and readers ------------------------------------------------
  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_deq
    localparam int unsigned PORT = ch % NUM_PORTS;

    a_deq_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        deq_valid[ch] |-> !rd_busy[ch] && head[PORT*NUM_CLASSES+int'(deq_class[ch])].valid);
    a_deq_answered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) deq_valid[ch] |=> rd_busy[ch]);
    a_reader_dequeued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rd_busy[ch] && !rd_busy_r[ch] |-> $past(
        deq_valid[ch]
    ));
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_deq_port
    a_deq_one_channel :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(deq_valid[p] && deq_valid[NUM_PORTS+p] && deq_class[p] == deq_class[NUM_PORTS+p]));
  end

  // ---- initialization ------------------------------------------------------
  a_init_done_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(init_done_r && !init_done));
  a_unit_done_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (unit_done_r & ~unit_done) == '0);

  // ---- register bus --------------------------------------------------------
  for (genvar u = 1; u < NUM_UNITS; u++) begin : g_cfg
    a_cfg_ready_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        cfg_rsp[u].ready |-> cfg_req[u].valid && unit_done[u]);
    a_cfg_one_cycle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cfg_rsp[u].ready |=> !cfg_rsp[u].ready);
    a_cfg_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        cfg_req[u].valid && !cfg_rsp[u].ready |=> cfg_req[u].valid && $stable(
        cfg_req[u]
    ));
  end
`endif

endmodule
