// ============================================================================
// rbt_rx_frame.sv : per-port frame context and event queue
// ============================================================================
module rbt_rx_frame
  import rbt_pkg::*;
  import rbt_ingress_pkg::*;
#(
    parameter int unsigned PORT      = 0,
    parameter int unsigned EVT_DEPTH = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // from the parser
    input  logic                i_key_valid,
    input  rx_hdr_t             i_key,
    output logic                o_key_ready,
    input  logic                i_hdr_valid,
    input  rx_hdr_t             i_hdr,
    output logic                o_hdr_ready,
    input  logic                i_end_valid,
    input  logic    [LEN_W-1:0] i_end_length,
    input  logic                i_end_bad,

    // port settings
    input logic [  NUM_PORTS-1:0]                  i_default_mask,
    input logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0] i_express_map,
    input logic [NUM_CLASSES-1:0]                  i_express_any,

    // stream table lookup
    output logic                     o_lk_req,
    output logic                     o_lk_express,
    output logic         [MAC_W-1:0] o_lk_da,
    output logic         [MAC_W-1:0] o_lk_sa,
    output logic         [VID_W-1:0] o_lk_vid,
    input  logic                     i_lk_grant,
    input  logic                     i_res_valid,
    input  logic                     i_res_hit,
    input  stream_info_t             i_res_info,

    // event queue head
    output logic      o_evt_valid,
    output port_evt_t o_evt,
    input  logic      i_evt_pop
);

  localparam int unsigned EVT_W = $bits(port_evt_t);
  localparam int unsigned COUNT_W = $clog2(EVT_DEPTH + 1);

  // --------------------------------------------------------------------------
  // Context state
  // --------------------------------------------------------------------------
  logic                      ctx_valid_r;
  logic                      keyed_r;  // looked up from the early key
  logic                      hdr_have_r;
  logic                      res_held_r;  // result waits for the header
  logic                      lk_req_r;
  logic                      lk_wait_r;
  logic                      start_due_r;
  logic                      start_done_r;
  logic                      end_due_r;
  rx_hdr_t                   hdr_r;
  logic                      hit_r;
  logic      [ HANDLE_W-1:0] handle_r;
  logic      [NUM_PORTS-1:0] mask_r;
  logic                      express_r;
  logic      [    LEN_W-1:0] length_r;
  drop_e                     drop_r;

  logic                      queue_full;
  logic                      queue_empty;
  logic                      push_start;
  logic                      push_end;
  port_evt_t                 push_evt;
  port_evt_t                 head_evt;
  logic      [  COUNT_W-1:0] queue_count;

  // --------------------------------------------------------------------------
  // Identification result
  // --------------------------------------------------------------------------
  logic                      lk_new;
  logic      [    MAC_W-1:0] lk_da;
  logic      [    MAC_W-1:0] lk_sa;
  logic      [    VID_W-1:0] lk_vid;
  logic                      res_apply;
  logic                      res_now;
  logic                      res_hit;
  logic      [  CLASS_W-1:0] res_class;
  logic      [NUM_PORTS-1:0] res_mask;
  logic                      res_express;

  always_comb begin
    res_apply = i_res_valid || (i_hdr_valid && !i_hdr.lookup);
    res_hit = i_res_valid && i_res_hit;
    res_class = i_res_valid ? hdr_r.tclass : i_hdr.tclass;
    res_mask = res_hit ? i_res_info.mask : i_default_mask;
    res_mask[PORT] = 1'b0;
    res_express = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      res_express = res_express || (res_mask[p] && i_express_map[p][res_class]);
    end
  end

  // --------------------------------------------------------------------------
  // Context sequencing
  // --------------------------------------------------------------------------
  // A lookup result goes into the queue in its own cycle when the header is
  // in and there is room. A tagged frame is looked up from its early key, so
  // its result may come first and then waits for the header.
  assign res_now    = i_res_valid && hdr_have_r && !queue_full;
  assign push_start = (start_due_r && !queue_full) || res_now;
  assign push_end   = !start_due_r && start_done_r && end_due_r && !queue_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_valid_r  <= 1'b0;
      keyed_r      <= 1'b0;
      hdr_have_r   <= 1'b0;
      res_held_r   <= 1'b0;
      lk_req_r     <= 1'b0;
      lk_wait_r    <= 1'b0;
      start_due_r  <= 1'b0;
      start_done_r <= 1'b0;
      end_due_r    <= 1'b0;
    end else begin
      if (i_key_valid || i_hdr_valid) begin
        ctx_valid_r <= 1'b1;
      end else if (push_end) begin
        ctx_valid_r <= 1'b0;
      end

      if (i_key_valid) begin
        keyed_r <= 1'b1;
      end else if (push_end) begin
        keyed_r <= 1'b0;
      end

      if (i_hdr_valid) begin
        hdr_have_r <= 1'b1;
      end else if (push_end) begin
        hdr_have_r <= 1'b0;
      end

      if (lk_new) begin
        lk_req_r <= !i_lk_grant;
      end else if (i_lk_grant) begin
        lk_req_r <= 1'b0;
      end

      if (i_lk_grant) begin
        lk_wait_r <= 1'b1;
      end

      if (res_now) begin
        lk_wait_r    <= 1'b0;
        start_done_r <= 1'b1;
      end else if (i_res_valid && !hdr_have_r && !i_hdr_valid) begin
        lk_wait_r  <= 1'b0;
        res_held_r <= 1'b1;
      end else if (res_apply || (i_hdr_valid && res_held_r)) begin
        lk_wait_r   <= 1'b0;
        res_held_r  <= 1'b0;
        start_due_r <= 1'b1;
      end else if (push_start) begin
        start_due_r  <= 1'b0;
        start_done_r <= 1'b1;
      end

      if (i_end_valid) begin
        end_due_r <= 1'b1;
      end else if (push_end) begin
        end_due_r    <= 1'b0;
        start_done_r <= 1'b0;
      end
    end
  end

  // The early key holds the lookup fields until the header replaces it.
  always_ff @(posedge i_clk) begin
    if (i_key_valid) begin
      hdr_r <= i_key;
    end
    if (i_hdr_valid) begin
      hdr_r <= i_hdr;
    end
    if (res_apply) begin
      hit_r     <= res_hit;
      handle_r  <= res_hit ? i_res_info.handle : '0;
      mask_r    <= res_mask;
      express_r <= res_express;
    end
    if (i_end_valid) begin
      length_r <= i_end_length;
      drop_r   <= i_end_bad ? DROP_RX_ERR : DROP_NONE;
    end
  end

  // The lookup is asked for in the key or header cycle itself.
  assign o_key_ready = !ctx_valid_r;
  assign o_hdr_ready = !ctx_valid_r || (keyed_r && !hdr_have_r);
  assign lk_new      = i_key_valid || (i_hdr_valid && i_hdr.lookup && !keyed_r);
  assign lk_da       = i_key_valid ? i_key.da : i_hdr.da;
  assign lk_sa       = i_key_valid ? i_key.sa : i_hdr.sa;
  assign lk_vid      = i_key_valid ? i_key.vid : i_hdr.vid;
  assign o_lk_req    = lk_req_r || lk_new;
  assign o_lk_da     = lk_new ? lk_da : hdr_r.da;
  assign o_lk_sa     = lk_new ? lk_sa : hdr_r.sa;
  assign o_lk_vid    = lk_new ? lk_vid : hdr_r.vid;

  // Express hint before the mask is known: the class is express on some port
  logic hint_express;
  logic lk_express_r;

  // Each source looks up its own class, so the key valid selects one bit
  // instead of the class ahead of the table.
  assign hint_express = i_key_valid ? i_express_any[i_key.tclass] : i_express_any[i_hdr.tclass];

  always_ff @(posedge i_clk) begin
    if (lk_new) begin
      lk_express_r <= hint_express;
    end
  end

  assign o_lk_express = lk_new ? hint_express : lk_express_r;

  // --------------------------------------------------------------------------
  // Event queue
  // --------------------------------------------------------------------------
  always_comb begin
    push_evt            = '0;
    push_evt.express    = push_start && (res_now ? res_express : express_r);
    push_evt.evt.kind   = push_start ? EVT_START : EVT_END;
    push_evt.evt.port   = PORT_W'(PORT);
    push_evt.evt.hit    = res_now ? res_hit : hit_r;
    push_evt.evt.handle = res_now ? (res_hit ? i_res_info.handle : '0) : handle_r;
    push_evt.evt.mask   = res_now ? res_mask : mask_r;
    push_evt.evt.vid    = hdr_r.vid;
    push_evt.evt.pcp    = hdr_r.pcp;
    push_evt.evt.dei    = hdr_r.dei;
    push_evt.evt.tclass = hdr_r.tclass;
    push_evt.evt.rtag   = hdr_r.rtag;
    push_evt.evt.seq_in = hdr_r.seq;
    push_evt.evt.length = push_start ? '0 : length_r;
    push_evt.evt.drop   = push_start ? DROP_NONE : drop_r;
  end

  rbt_fifo #(
      .DEPTH(EVT_DEPTH),
      .WIDTH(EVT_W)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push_start || push_end),
      .i_data (push_evt),
      .o_full (queue_full),
      .i_pop  (i_evt_pop),
      .o_data (head_evt),
      .o_empty(queue_empty),
      .o_count(queue_count)
  );

  assign o_evt_valid = !queue_empty;
  assign o_evt       = head_evt;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_key_into_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_key_valid |-> !ctx_valid_r);
  a_hdr_into_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hdr_valid |-> !ctx_valid_r || (keyed_r && !hdr_have_r));
  a_keyed_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hdr_valid && keyed_r |-> i_hdr.lookup);
  a_end_after_hdr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_end_valid |-> (hdr_have_r || i_hdr_valid) && !end_due_r);
  a_held_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      res_held_r |-> keyed_r && !hdr_have_r && !start_due_r && !start_done_r);
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lk_grant |-> o_lk_req);
  a_result_awaited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res_valid |-> lk_wait_r && (!i_hdr_valid || keyed_r));
  a_lookup_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lk_req_r || lk_wait_r |-> hdr_r.lookup);
  a_pop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evt_pop |-> !queue_empty);
  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(push_start && push_end));
  a_start_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      res_apply |-> !start_due_r && !start_done_r);
  a_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(queue_count) <= EVT_DEPTH);
`endif

endmodule
