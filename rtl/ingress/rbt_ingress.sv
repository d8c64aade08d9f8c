// ============================================================================
// rbt_ingress.sv : port parsers and stream identification
// ============================================================================
module rbt_ingress
  import rbt_pkg::*;
  import rbt_ingress_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // receive clients
    input  logic [NUM_PORTS-1:0]             i_rx_tvalid,
    output logic [NUM_PORTS-1:0]             o_rx_tready,
    input  logic [NUM_PORTS-1:0][AXIS_W-1:0] i_rx_tdata,
    input  logic [NUM_PORTS-1:0][KEEP_W-1:0] i_rx_tkeep,
    input  logic [NUM_PORTS-1:0]             i_rx_tlast,
    input  logic [NUM_PORTS-1:0]             i_rx_tuser,

    // every unit finished its initialization sweep
    input  logic i_init_done,
    output logic o_init_done,

    // words into the buffer write FIFOs
    output logic     [NUM_PORTS-1:0] o_wr_valid,
    input  logic     [NUM_PORTS-1:0] i_wr_ready,
    output wr_word_t [NUM_PORTS-1:0] o_wr_word,

    // frame events into the pipeline
    output logic o_evt_valid,
    output evt_t o_evt,

    // express classes per egress port, for event priority
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] i_express_map,

    // stream table flip from admission
    input  logic i_flip,
    input  logic i_flip_pending,
    input  logic i_table_restore,
    output logic o_table_busy,

    // register access
    input  cfg_req_t i_cfg_req,
    output cfg_rsp_t o_cfg_rsp,
    output logic     o_irq_table
);

  // --------------------------------------------------------------------------
  // Interconnect
  // --------------------------------------------------------------------------
  logic          [  NUM_PORTS-1:0][      VID_W-1:0]              default_vid;
  logic          [  NUM_PORTS-1:0][      PCP_W-1:0]              default_pcp;
  logic          [  NUM_PORTS-1:0][  NUM_PORTS-1:0]              default_mask;
  logic          [  NUM_PORTS-1:0][NUM_CLASSES-1:0][CLASS_W-1:0] pcp_map;
  logic          [  NUM_PORTS-1:0][NUM_CLASSES-1:0]              express_map_r;
  logic          [NUM_CLASSES-1:0]                               express_any_r;

  logic          [  NUM_PORTS-1:0]                               key_valid;
  rx_hdr_t       [  NUM_PORTS-1:0]                               key;
  logic          [  NUM_PORTS-1:0]                               key_ready;
  logic          [  NUM_PORTS-1:0]                               hdr_valid;
  rx_hdr_t       [  NUM_PORTS-1:0]                               hdr;
  logic          [  NUM_PORTS-1:0]                               hdr_ready;
  logic          [  NUM_PORTS-1:0]                               end_valid;
  rx_end_t       [  NUM_PORTS-1:0]                               rx_end;

  logic          [  NUM_PORTS-1:0]                               lk_req;
  logic          [  NUM_PORTS-1:0]                               lk_express;
  logic          [  NUM_PORTS-1:0][      MAC_W-1:0]              lk_da;
  logic          [  NUM_PORTS-1:0][      MAC_W-1:0]              lk_sa;
  logic          [  NUM_PORTS-1:0][      VID_W-1:0]              lk_vid;
  logic                                                          lk_pick_valid;
  logic          [  NUM_PORTS-1:0]                               lk_pick;
  logic          [     PORT_W-1:0]                               lk_pick_port;
  logic                                                          lk_ready;
  logic                                                          res_valid;
  logic          [     PORT_W-1:0]                               res_port;
  logic                                                          res_hit;
  stream_info_t                                                  res_info;

  logic          [  NUM_PORTS-1:0]                               evt_valid;
  port_evt_t     [  NUM_PORTS-1:0]                               evt_head;
  logic          [  NUM_PORTS-1:0]                               evt_express;
  logic                                                          evt_pick_valid;
  logic          [  NUM_PORTS-1:0]                               evt_pick;
  logic                                                          evt_valid_r;
  evt_t                                                          evt_r;
  evt_t                                                          evt_pick_head;
  logic          [      MAC_W-1:0]                               pick_da;
  logic          [      MAC_W-1:0]                               pick_sa;
  logic          [      VID_W-1:0]                               pick_vid;

  logic                                                          cmd_valid;
  logic                                                          cmd_ready;
  table_cmd_e                                                    cmd;
  stream_key_t                                                   cmd_key;
  stream_info_t                                                  cmd_info;
  logic                                                          cmd_done;
  logic                                                          cmd_err;
  table_result_e                                                 cmd_result;
  stream_info_t                                                  cmd_read_info;
  logic                                                          copying;
  logic          [KEY_COUNT_W-1:0]                               count_active;
  logic          [KEY_COUNT_W-1:0]                               count_shadow;
  logic                                                          table_init_done;

  // --------------------------------------------------------------------------
  // Express classes
  // --------------------------------------------------------------------------
  // The map only orders lookups and events, so it is taken a cycle late,
  // with the classes that are express on some port formed ahead.
  always_ff @(posedge i_clk) begin
    express_map_r <= i_express_map;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic any;
      any = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        any = any || i_express_map[p][c];
      end
      express_any_r[c] <= any;
    end
  end

  // --------------------------------------------------------------------------
  // Port parsers and frame contexts
  // --------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    rbt_rx_parser u_parser (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_enable     (i_init_done),
        .i_tvalid     (i_rx_tvalid[p]),
        .o_tready     (o_rx_tready[p]),
        .i_tdata      (i_rx_tdata[p]),
        .i_tkeep      (i_rx_tkeep[p]),
        .i_tlast      (i_rx_tlast[p]),
        .i_tuser      (i_rx_tuser[p]),
        .o_wr_valid   (o_wr_valid[p]),
        .i_wr_ready   (i_wr_ready[p]),
        .o_wr_word    (o_wr_word[p]),
        .i_default_vid(default_vid[p]),
        .i_default_pcp(default_pcp[p]),
        .i_pcp_map    (pcp_map[p]),
        .i_key_ready  (key_ready[p]),
        .o_key_valid  (key_valid[p]),
        .o_key        (key[p]),
        .i_hdr_ready  (hdr_ready[p]),
        .o_hdr_valid  (hdr_valid[p]),
        .o_hdr        (hdr[p]),
        .o_end_valid  (end_valid[p]),
        .o_end        (rx_end[p])
    );

    rbt_rx_frame #(
        .PORT(p)
    ) u_frame (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_key_valid   (key_valid[p]),
        .i_key         (key[p]),
        .o_key_ready   (key_ready[p]),
        .i_hdr_valid   (hdr_valid[p]),
        .i_hdr         (hdr[p]),
        .o_hdr_ready   (hdr_ready[p]),
        .i_end_valid   (end_valid[p]),
        .i_end_length  (rx_end[p].length),
        .i_end_bad     (rx_end[p].err != RX_OK),
        .i_default_mask(default_mask[p]),
        .i_express_map (express_map_r),
        .i_express_any (express_any_r),
        .o_lk_req      (lk_req[p]),
        .o_lk_express  (lk_express[p]),
        .o_lk_da       (lk_da[p]),
        .o_lk_sa       (lk_sa[p]),
        .o_lk_vid      (lk_vid[p]),
        .i_lk_grant    (lk_pick[p] && lk_ready),
        .i_res_valid   (res_valid && (res_port == PORT_W'(p))),
        .i_res_hit     (res_hit),
        .i_res_info    (res_info),
        .o_evt_valid   (evt_valid[p]),
        .o_evt         (evt_head[p]),
        .i_evt_pop     (evt_pick[p])
    );

    assign evt_express[p] = evt_head[p].express;
  end

  // --------------------------------------------------------------------------
  // Lookup arbiter
  // --------------------------------------------------------------------------
  rbt_rr_arbiter #(
      .N(NUM_PORTS)
  ) u_lookup_arb (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (lk_req),
      .i_prio  (lk_express),
      .i_accept(lk_ready),
      .o_valid (lk_pick_valid),
      .o_grant (lk_pick),
      .o_index (lk_pick_port)
  );

  // The key is selected by the one-hot grant, which spares the index
  // decode on the way into the table.
  always_comb begin
    pick_da  = '0;
    pick_sa  = '0;
    pick_vid = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      pick_da  = pick_da | ({MAC_W{lk_pick[p]}} & lk_da[p]);
      pick_sa  = pick_sa | ({MAC_W{lk_pick[p]}} & lk_sa[p]);
      pick_vid = pick_vid | ({VID_W{lk_pick[p]}} & lk_vid[p]);
    end
  end

  // --------------------------------------------------------------------------
  // Stream table
  // --------------------------------------------------------------------------
  rbt_stream_table u_table (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_init_done   (table_init_done),
      .i_lk_valid    (lk_pick_valid),
      .o_lk_ready    (lk_ready),
      .i_lk_port     (lk_pick_port),
      .i_lk_da       (pick_da),
      .i_lk_sa       (pick_sa),
      .i_lk_vid      (pick_vid),
      .o_res_valid   (res_valid),
      .o_res_port    (res_port),
      .o_res_hit     (res_hit),
      .o_res_info    (res_info),
      .i_flip        (i_flip),
      .i_restore     (i_table_restore),
      .i_flip_pending(i_flip_pending),
      .o_busy        (o_table_busy),
      .o_copying     (copying),
      .i_cmd_valid   (cmd_valid),
      .o_cmd_ready   (cmd_ready),
      .i_cmd         (cmd),
      .i_cmd_key     (cmd_key),
      .i_cmd_info    (cmd_info),
      .o_cmd_done    (cmd_done),
      .o_cmd_err     (cmd_err),
      .o_cmd_result  (cmd_result),
      .o_cmd_info    (cmd_read_info),
      .o_count_active(count_active),
      .o_count_shadow(count_shadow)
  );

  assign o_init_done = table_init_done;

  // Shadow restore after a refused flipping request. Admission raises it once
  // this unit has the port for it.

  // --------------------------------------------------------------------------
  // Event entry arbiter
  // --------------------------------------------------------------------------
  // The END of a port never follows the START of that port in the next
  // cycle, because filtering reads the frame record of the START one stage
  // after the START writes it.
  logic [NUM_PORTS-1:0] evt_ready;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      evt_ready[p] = evt_valid[p]
                  && !((evt_head[p].evt.kind == EVT_END) && evt_valid_r
                       && (evt_r.kind == EVT_START) && (evt_r.port == PORT_W'(p)));
    end
  end

  // The index is left open, because the grant selects the event.
  // verilator lint_off PINCONNECTEMPTY
  rbt_rr_arbiter #(
      .N(NUM_PORTS)
  ) u_event_arb (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (evt_ready),
      .i_prio  (evt_express),
      .i_accept(1'b1),
      .o_valid (evt_pick_valid),
      .o_grant (evt_pick),
      .o_index ()
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_valid_r <= 1'b0;
    end else begin
      evt_valid_r <= evt_pick_valid;
    end
  end

  // The event is taken by the one-hot grant and loaded every cycle, because
  // it only counts where evt_valid_r is set with it.
  always_comb begin
    evt_pick_head = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      evt_pick_head = evt_pick_head | ({$bits(evt_t) {evt_pick[p]}} & evt_head[p].evt);
    end
  end

  always_ff @(posedge i_clk) begin
    evt_r <= evt_pick_head;
  end

  assign o_evt_valid = evt_valid_r;
  assign o_evt       = evt_r;

  // --------------------------------------------------------------------------
  // Registers and counters
  // --------------------------------------------------------------------------
  rbt_ingress_regs u_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_init_done   (table_init_done),
      .i_cfg_req     (i_cfg_req),
      .o_cfg_rsp     (o_cfg_rsp),
      .o_irq_table   (o_irq_table),
      .o_default_vid (default_vid),
      .o_default_pcp (default_pcp),
      .o_default_mask(default_mask),
      .o_pcp_map     (pcp_map),
      .i_end_valid   (end_valid),
      .i_end         (rx_end),
      .o_cmd_valid   (cmd_valid),
      .i_cmd_ready   (cmd_ready),
      .o_cmd         (cmd),
      .o_cmd_key     (cmd_key),
      .o_cmd_info    (cmd_info),
      .i_cmd_done    (cmd_done),
      .i_cmd_err     (cmd_err),
      .i_cmd_result  (cmd_result),
      .i_cmd_info    (cmd_read_info),
      .i_copying     (copying),
      .i_count_active(count_active),
      .i_count_shadow(count_shadow)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [NUM_PORTS-1:0] open_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_frame_r <= '0;
    end else if (o_evt_valid) begin
      open_frame_r[o_evt.port] <= (o_evt.kind == EVT_START);
    end
  end

  a_start_before_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_evt_valid |-> (o_evt.kind == EVT_START) != open_frame_r[o_evt.port]);
  a_event_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_evt_valid |-> o_evt.kind inside {EVT_START, EVT_END});
  a_mask_excludes_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_evt_valid |-> !o_evt.mask[o_evt.port]);
  a_end_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_evt_valid && (o_evt.kind == EVT_START) |=> !(o_evt_valid && (o_evt.kind == EVT_END)
      && (o_evt.port == $past(
      o_evt.port
  ))));
  a_no_rx_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |-> o_rx_tready == '0);
  a_init_done_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_init_done |=> o_init_done);
`endif

endmodule
