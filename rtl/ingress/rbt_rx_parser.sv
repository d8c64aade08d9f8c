// ============================================================================
// rbt_rx_parser.sv : receive parser, tag removal and word packing
// ============================================================================
module rbt_rx_parser
  import rbt_pkg::*;
  import rbt_ingress_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    // receive client
    input  logic              i_tvalid,
    output logic              o_tready,
    input  logic [AXIS_W-1:0] i_tdata,
    input  logic [KEEP_W-1:0] i_tkeep,
    input  logic              i_tlast,
    input  logic              i_tuser,

    // words into the buffer write FIFO
    output logic     o_wr_valid,
    input  logic     i_wr_ready,
    output wr_word_t o_wr_word,

    // port settings
    input logic [      VID_W-1:0]              i_default_vid,
    input logic [      PCP_W-1:0]              i_default_pcp,
    input logic [NUM_CLASSES-1:0][CLASS_W-1:0] i_pcp_map,

    // lookup key, header and end of frame to the frame context
    input  logic    i_key_ready,
    output logic    o_key_valid,
    output rx_hdr_t o_key,
    input  logic    i_hdr_ready,
    output logic    o_hdr_valid,
    output rx_hdr_t o_hdr,
    output logic    o_end_valid,
    output rx_end_t o_end
);

  localparam int unsigned BEAT_BYTES = KEEP_W;
  localparam int unsigned FILL_W = 4;
  localparam int unsigned TOTAL_W = 5;
  localparam int unsigned WIN_W = WORD_W + AXIS_W;
  localparam int unsigned NB_W = 4;

  // Beat position in the frame, saturating at BEAT_LATER
  typedef enum logic [1:0] {
    BEAT_DA    = 2'd0,
    BEAT_SA    = 2'd1,
    BEAT_TAG   = 2'd2,
    BEAT_LATER = 2'd3
  } beat_e;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic logic [NB_W-1:0] lead_ones(input logic [KEEP_W-1:0] keep);
    logic [NB_W-1:0] count;
    count = '0;
    for (int i = 0; i < KEEP_W; i++) begin
      if (keep[i] && (count == NB_W'(i))) begin
        count = NB_W'(i + 1);
      end
    end
    return count;
  endfunction

  function automatic logic [AXIS_W-1:0] byte_mask(input logic [NB_W-1:0] count);
    logic [AXIS_W-1:0] mask;
    for (int i = 0; i < BEAT_BYTES; i++) begin
      mask[8*i+:8] = (NB_W'(i) < count) ? 8'hFF : 8'h00;
    end
    return mask;
  endfunction

  function automatic logic [NB_W-1:0] sub_floor(input logic [NB_W-1:0] count,
                                                input logic [NB_W-1:0] cut);
    return (count > cut) ? count - cut : '0;
  endfunction

  function automatic logic [15:0] be16(input logic [AXIS_W-1:0] data, input int unsigned first);
    return {data[8*first+:8], data[8*(first+1)+:8]};
  endfunction

  // --------------------------------------------------------------------------
  // Input beat buffer
  // --------------------------------------------------------------------------
  // Two entries let tready come from flip-flops alone, so no path runs from
  // the write FIFO ready back to the receive client. The head is a register
  // of its own, and the keep and type field decode is done as a beat enters,
  // so the packing below starts from flip-flops.
  typedef struct packed {
    logic [AXIS_W-1:0] data;
    logic              last;
    logic              user;
    logic              keep_ok;
    logic [NB_W-1:0]   bytes;
    logic              ctag_at_4;
    logic              rtag_at_4;
    logic              rtag_at_0;
  } beat_t;

  beat_t              in_beat;
  beat_t              head_r;
  beat_t              spare_r;
  logic               head_valid_r;
  logic               spare_valid_r;
  logic               in_full;
  logic  [  NB_W-1:0] in_lead;
  logic               beat_valid;
  logic  [AXIS_W-1:0] beat_data;
  logic               beat_last;
  logic               beat_user;
  logic               consume;
  logic               take;

  assign o_tready = i_enable && !in_full;
  assign take     = i_tvalid && o_tready;

  always_comb begin
    in_lead           = lead_ones(i_tkeep);
    in_beat           = '0;
    in_beat.data      = i_tdata;
    in_beat.last      = i_tlast;
    in_beat.user      = i_tuser;
    in_beat.rtag_at_0 = (be16(i_tdata, 0) == ETYPE_RTAG);
    in_beat.ctag_at_4 = (be16(i_tdata, 4) == TPID_CTAG);
    in_beat.rtag_at_4 = (be16(i_tdata, 4) == ETYPE_RTAG);
    if (i_tlast) begin
      in_beat.keep_ok = (in_lead != '0) && (i_tkeep == KEEP_W'((9'h1 << in_lead) - 9'h1));
      in_beat.bytes   = (in_lead == '0) ? NB_W'(1) : in_lead;
    end else begin
      in_beat.keep_ok = (i_tkeep == '1);
      in_beat.bytes   = NB_W'(BEAT_BYTES);
    end
  end

  // Beats are taken only while the spare entry is free.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r  <= 1'b0;
      spare_valid_r <= 1'b0;
    end else begin
      if (consume) begin
        head_valid_r  <= spare_valid_r || take;
        spare_valid_r <= 1'b0;
      end else if (take) begin
        head_valid_r  <= 1'b1;
        spare_valid_r <= head_valid_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (consume) begin
      head_r <= spare_valid_r ? spare_r : in_beat;
    end else if (take && !head_valid_r) begin
      head_r <= in_beat;
    end
    if (take && head_valid_r && !consume) begin
      spare_r <= in_beat;
    end
  end

  assign in_full    = spare_valid_r;
  assign beat_valid = head_valid_r;
  assign beat_data  = head_r.data;
  assign beat_last  = head_r.last;
  assign beat_user  = head_r.user;

  // --------------------------------------------------------------------------
  // Frame state
  // --------------------------------------------------------------------------
  beat_e                   beat_r;
  logic                    hdr_sent_r;
  logic                    vlan_r;
  logic                    rtag_r;
  logic     [   MAC_W-1:0] da_r;
  logic     [        15:0] sa_hi_r;
  logic     [        31:0] sa_lo_r;
  logic     [        15:0] tci_r;
  logic     [RX_LEN_W-1:0] rx_len_r;
  logic     [RX_LEN_W-1:0] st_len_r;
  logic                    keep_err_r;
  logic     [  WORD_W-1:0] acc_r;
  logic     [  FILL_W-1:0] fill_r;
  logic     [ TOTAL_W-1:0] room_r;
  logic                    word_full;
  logic                    flush_r;
  logic                    wr_valid_r;
  wr_word_t                wr_word_r;
  logic                    key_valid_r;
  rx_hdr_t                 key_r;
  logic                    hdr_valid_r;
  rx_hdr_t                 hdr_r;
  logic                    end_valid_r;
  rx_end_t                 end_r;

  // --------------------------------------------------------------------------
  // Beat decode
  // --------------------------------------------------------------------------
  logic                    keep_ok;
  logic     [    NB_W-1:0] rx_bytes;
  logic                    tag_vlan;
  logic                    tag_rtag;
  logic                    inner_rtag;
  logic     [         2:0] skip;
  logic     [    NB_W-1:0] store_bytes;
  logic     [  AXIS_W-1:0] insert;
  logic     [   WIN_W-1:0] window;
  logic     [ TOTAL_W-1:0] total;
  logic                    hdr_now;
  logic                    hdr_block;
  logic                    key_now;
  logic                    key_block;
  logic     [   VID_W-1:0] tci_vid;
  logic     [   VID_W-1:0] key_vid;
  logic     [   PCP_W-1:0] key_pcp;
  logic                    out_free;
  logic     [  RX_LEN_W:0] rx_sum;
  logic     [  RX_LEN_W:0] st_sum;
  logic     [RX_LEN_W-1:0] rx_len_sat;
  logic     [RX_LEN_W-1:0] st_len_sat;
  logic                    keep_bad;
  rx_err_e                 err;
  logic     [        15:0] seq_now;
  logic                    vlan_now;
  logic     [        15:0] tci_now;
  logic     [   VID_W-1:0] vid_now;
  logic     [   PCP_W-1:0] pcp_now;

  assign keep_ok  = head_r.keep_ok;
  assign rx_bytes = head_r.bytes;

  // Tag recognition counts a type field only when both of its bytes arrived.
  always_comb begin
    tag_vlan = (beat_r == BEAT_SA) && (rx_bytes >= NB_W'(6)) && head_r.ctag_at_4;
    tag_rtag = (beat_r == BEAT_SA) && (rx_bytes >= NB_W'(6)) && head_r.rtag_at_4;
    inner_rtag = (beat_r == BEAT_TAG) && vlan_r && (rx_bytes >= NB_W'(2)) && head_r.rtag_at_0;
    skip = '0;
    store_bytes = rx_bytes;
    seq_now = '0;
    unique case (beat_r)
      BEAT_SA: begin
        if (tag_vlan || tag_rtag) begin
          store_bytes = (rx_bytes > NB_W'(4)) ? NB_W'(4) : rx_bytes;
        end
      end
      BEAT_TAG: begin
        if (inner_rtag) begin
          skip        = 3'd6;
          store_bytes = sub_floor(rx_bytes, NB_W'(6));
          seq_now     = be16(beat_data, 4);
        end else if (rtag_r) begin
          skip        = 3'd2;
          store_bytes = sub_floor(rx_bytes, NB_W'(2));
          seq_now     = be16(beat_data, 0);
        end
      end
      default: begin
      end
    endcase
  end

  // Realign and pack
  always_comb begin
    insert = (beat_data >> (8 * skip)) & byte_mask(store_bytes);
    window = {{AXIS_W{1'b0}}, acc_r} | (WIN_W'(insert) << (8 * fill_r));
    total  = TOTAL_W'(fill_r) + TOTAL_W'(store_bytes);
  end

  // The word fills when the stored bytes reach the room left in it, which
  // keeps the fill sum off the word select.
  assign word_full = (TOTAL_W'(store_bytes) >= room_r);

  // Header completes on the SA beat of an untagged frame, on the tag beat, or at tlast.
  always_comb begin
    hdr_now = !hdr_sent_r && (beat_last || (beat_r == BEAT_TAG) ||
              ((beat_r == BEAT_SA) && !tag_vlan && !tag_rtag));
  end

  // The lookup key of a tagged frame is complete on its SA beat, a beat
  // before the header, which still waits for an R-TAG behind the VLAN tag.
  always_comb begin
    key_now = !hdr_sent_r && !beat_last && (beat_r == BEAT_SA) && (tag_vlan || tag_rtag);
  end

  assign out_free = !wr_valid_r || i_wr_ready;
  assign hdr_block = hdr_valid_r || !i_hdr_ready;
  assign key_block = key_valid_r || !i_key_ready;
  assign consume   = beat_valid && out_free && !flush_r && !(hdr_now && hdr_block)
                   && !(key_now && key_block);

  // --------------------------------------------------------------------------
  // Header fields
  // --------------------------------------------------------------------------
  always_comb begin
    vlan_now = (beat_r == BEAT_TAG) && vlan_r;
    tci_now  = tci_r;
    vid_now  = i_default_vid;
    pcp_now  = i_default_pcp;
    if (vlan_now) begin
      pcp_now = tci_now[15:13];
      if (tci_now[VID_W-1:0] != '0) begin
        vid_now = tci_now[VID_W-1:0];
      end
    end
  end

  // VID and PCP as the header will give them
  always_comb begin
    tci_vid = {beat_data[51:48], beat_data[63:56]};
    key_vid = i_default_vid;
    key_pcp = i_default_pcp;
    if (tag_vlan) begin
      key_pcp = beat_data[55:53];
      if (tci_vid != '0) begin
        key_vid = tci_vid;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lengths and errors
  // --------------------------------------------------------------------------
  always_comb begin
    rx_sum     = {1'b0, rx_len_r} + (RX_LEN_W + 1)'(rx_bytes);
    st_sum     = {1'b0, st_len_r} + (RX_LEN_W + 1)'(store_bytes);
    rx_len_sat = rx_sum[RX_LEN_W] ? '1 : rx_sum[RX_LEN_W-1:0];
    st_len_sat = st_sum[RX_LEN_W] ? '1 : st_sum[RX_LEN_W-1:0];
    keep_bad   = keep_err_r || !keep_ok;
    if (keep_bad) begin
      err = RX_KEEP;
    end else if (beat_user) begin
      err = RX_FCS;
    end else if (rx_len_sat < RX_LEN_W'(MIN_RX_LEN)) begin
      err = RX_RUNT;
    end else if (st_len_sat > RX_LEN_W'(MAX_STORED_LEN)) begin
      err = RX_OVER;
    end else begin
      err = RX_OK;
    end
  end

  // --------------------------------------------------------------------------
  // Frame state update
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r     <= BEAT_DA;
      hdr_sent_r <= 1'b0;
      rx_len_r   <= '0;
      st_len_r   <= '0;
      keep_err_r <= 1'b0;
      acc_r      <= '0;
      fill_r     <= '0;
      room_r     <= TOTAL_W'(WORD_BYTES);
      flush_r    <= 1'b0;
    end else if (consume) begin
      if (beat_last) begin
        beat_r     <= BEAT_DA;
        hdr_sent_r <= 1'b0;
        rx_len_r   <= '0;
        st_len_r   <= '0;
        keep_err_r <= 1'b0;
      end else begin
        beat_r     <= (beat_r == BEAT_LATER) ? BEAT_LATER : beat_e'(beat_r + 2'd1);
        hdr_sent_r <= hdr_sent_r || hdr_now;
        rx_len_r   <= rx_len_sat;
        st_len_r   <= st_len_sat;
        keep_err_r <= keep_bad;
      end

      if (word_full) begin
        acc_r   <= WORD_W'(window[WIN_W-1:WORD_W]);
        fill_r  <= FILL_W'(total - TOTAL_W'(WORD_BYTES));
        room_r  <= TOTAL_W'(2 * WORD_BYTES) - total;
        flush_r <= beat_last && (total > TOTAL_W'(WORD_BYTES));
        if (beat_last && (total == TOTAL_W'(WORD_BYTES))) begin
          acc_r  <= '0;
          fill_r <= '0;
          room_r <= TOTAL_W'(WORD_BYTES);
        end
      end else if (beat_last) begin
        acc_r  <= '0;
        fill_r <= '0;
        room_r <= TOTAL_W'(WORD_BYTES);
      end else begin
        acc_r  <= window[WORD_W-1:0];
        fill_r <= FILL_W'(total);
        room_r <= TOTAL_W'(WORD_BYTES) - total;
      end
    end else if (flush_r && out_free) begin
      acc_r   <= '0;
      fill_r  <= '0;
      room_r  <= TOTAL_W'(WORD_BYTES);
      flush_r <= 1'b0;
    end
  end

  // Header capture
  always_ff @(posedge i_clk) begin
    if (consume) begin
      unique case (beat_r)
        BEAT_DA: begin
          da_r    <= {be16(beat_data, 0), be16(beat_data, 2), be16(beat_data, 4)};
          sa_hi_r <= be16(beat_data, 6);
        end
        BEAT_SA: begin
          sa_lo_r <= {be16(beat_data, 0), be16(beat_data, 2)};
          tci_r   <= be16(beat_data, 6);
          vlan_r  <= tag_vlan;
          rtag_r  <= tag_rtag;
        end
        default: begin
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Output word
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else if (consume && (word_full || beat_last)) begin
      wr_valid_r <= 1'b1;
    end else if (flush_r && out_free) begin
      wr_valid_r <= 1'b1;
    end else if (i_wr_ready) begin
      wr_valid_r <= 1'b0;
    end
  end

  // The word is loaded whenever the output is free, because it only counts
  // where wr_valid_r is set with it. The load then waits for no beat decode.
  always_ff @(posedge i_clk) begin
    if (out_free) begin
      if (flush_r) begin
        wr_word_r.data  <= acc_r;
        wr_word_r.last  <= 1'b1;
        wr_word_r.bytes <= WBYTES_W'(fill_r);
      end else begin
        wr_word_r.data  <= window[WORD_W-1:0];
        wr_word_r.last  <= beat_last && (total <= TOTAL_W'(WORD_BYTES));
        wr_word_r.bytes <= word_full ? WBYTES_W'(WORD_BYTES) : WBYTES_W'(total);
      end
    end
  end

  assign o_wr_valid = wr_valid_r;
  assign o_wr_word  = wr_word_r;

  // --------------------------------------------------------------------------
  // Header and end pulses
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_valid_r <= 1'b0;
      hdr_valid_r <= 1'b0;
      end_valid_r <= 1'b0;
    end else begin
      key_valid_r <= consume && key_now;
      hdr_valid_r <= consume && hdr_now;
      end_valid_r <= consume && beat_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (consume && key_now) begin
      key_r        <= '0;
      key_r.lookup <= 1'b1;
      key_r.da     <= da_r;
      key_r.sa     <= {sa_hi_r, be16(beat_data, 0), be16(beat_data, 2)};
      key_r.vid    <= key_vid;
      key_r.pcp    <= key_pcp;
      key_r.tclass <= i_pcp_map[key_pcp];
    end
  end

  assign o_key_valid = key_valid_r;
  assign o_key       = key_r;

  always_ff @(posedge i_clk) begin
    if (consume && hdr_now) begin
      hdr_r.lookup <= (beat_r == BEAT_TAG) || !beat_last;
      hdr_r.da <= da_r;
      hdr_r.sa <= (beat_r == BEAT_SA) ? {sa_hi_r, be16(
          beat_data, 0
      ), be16(
          beat_data, 2
      )} : {sa_hi_r, sa_lo_r};
      hdr_r.vid <= vid_now;
      hdr_r.pcp <= pcp_now;
      hdr_r.dei <= vlan_now && tci_now[12];
      hdr_r.tclass <= i_pcp_map[pcp_now];
      hdr_r.rtag <= inner_rtag || ((beat_r == BEAT_TAG) && rtag_r);
      hdr_r.seq <= seq_now;
    end
    if (consume && beat_last) begin
      end_r.length    <= (st_len_sat > RX_LEN_W'({LEN_W{1'b1}})) ? '1 : LEN_W'(st_len_sat);
      end_r.rx_length <= rx_len_sat;
      end_r.err       <= err;
    end
  end

  assign o_hdr_valid = hdr_valid_r;
  assign o_hdr       = hdr_r;
  assign o_end_valid = end_valid_r;
  assign o_end       = end_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_in_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_valid_r |-> head_valid_r);
  a_no_take_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !spare_valid_r);
  a_consume_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) consume |-> head_valid_r);
  a_no_accept_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |-> !o_tready);
  a_wr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid && !i_wr_ready |=> o_wr_valid && $stable(
      o_wr_word
  ));
  a_wr_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid |-> (o_wr_word.bytes != '0) && (o_wr_word.bytes <= WBYTES_W'(WORD_BYTES)));
  a_wr_full_unless_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid && !o_wr_word.last |-> o_wr_word.bytes == WBYTES_W'(WORD_BYTES));
  a_key_not_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_key_valid |-> i_key_ready);
  a_hdr_not_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hdr_valid |-> i_hdr_ready);
  a_flush_only_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_r |-> fill_r != '0);
  a_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(room_r) + 32'(fill_r) == WORD_BYTES);
`endif

endmodule
