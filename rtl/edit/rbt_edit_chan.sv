// ============================================================================
// rbt_edit_chan.sv : one transmit channel of the editor
// ============================================================================
module rbt_edit_chan
  import rbt_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH  = 4,
    parameter int unsigned START_WORDS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // reader words
    input  logic     i_rd_valid,
    output logic     o_rd_ready,
    input  rd_word_t i_rd_word,

    // egress port settings
    input logic                              i_untag_en,
    input logic [      VID_W-1:0]            i_untag_vid,
    input logic [NUM_CLASSES-1:0][PCP_W-1:0] i_pcp_map,

    // transmit client
    output logic              o_tvalid,
    input  logic              i_tready,
    output logic [AXIS_W-1:0] o_tdata,
    output logic [KEEP_W-1:0] o_tkeep,
    output logic              o_tlast,
    output logic              o_tuser,

    // frame finished, one cycle after its last beat is accepted
    output logic             o_done,
    output logic             o_done_abort,
    output logic [LEN_W-1:0] o_done_bytes
);

  localparam int unsigned HALF_BYTES = KEEP_W;
  localparam int unsigned CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned BEAT_W = 4;
  localparam int unsigned PAD_BEAT = (MIN_TX_LEN - 1) / HALF_BYTES;  // 7
  localparam int unsigned PAD_BYTES = MIN_TX_LEN - PAD_BEAT * HALF_BYTES;  // 4
  localparam int unsigned KCNT_W = 4;  // 0..8 bytes in a beat

  typedef logic [HALF_BYTES-1:0][7:0] half_t;

  typedef enum logic [2:0] {
    ST_HEAD0 = 3'd0,
    ST_HEAD1 = 3'd1,
    ST_HEAD2 = 3'd2,
    ST_BODY  = 3'd3,
    ST_FLUSH = 3'd4,
    ST_PAD   = 3'd5
  } state_e;

  // Body realignment in bytes: 0, 2, 4 or 6 (inserted bytes modulo 8).
  typedef enum logic [1:0] {
    SHIFT_0 = 2'd0,
    SHIFT_2 = 2'd1,
    SHIFT_4 = 2'd2,
    SHIFT_6 = 2'd3
  } shift_e;

  // Tag decisions ride on every word, and only the first word uses them.
  typedef struct packed {
    logic [WORD_BYTES-1:0][7:0] data;
    logic                       first;
    logic                       last;
    logic [WBYTES_W-1:0]        bytes;
    logic                       aborted;
    logic                       cut;
    logic                       vlan;
    logic                       rtag;
    logic [15:0]                tci;
    logic [SEQ_W-1:0]           seq;
  } edit_word_t;

  // --------------------------------------------------------------------------
  // Tag decision and input FIFO
  // --------------------------------------------------------------------------
  edit_word_t             in_word;
  edit_word_t             head;
  logic                   fifo_push;
  logic                   fifo_pop;
  logic                   fifo_full;
  logic                   fifo_empty;
  logic       [CNT_W-1:0] fifo_count;
  logic       [CNT_W-1:0] lasts_r;
  logic       [CNT_W-1:0] lasts_nxt;

  always_comb begin
    in_word         = '0;
    in_word.first   = i_rd_word.first;
    in_word.last    = i_rd_word.last;
    in_word.bytes   = i_rd_word.bytes;
    in_word.aborted = i_rd_word.abort;
    in_word.cut     = (i_rd_word.desc.length == '0);
    in_word.vlan    = !(i_untag_en && (i_rd_word.desc.vid == i_untag_vid));
    in_word.rtag    = i_rd_word.desc.seq_valid;
    in_word.tci     = {i_pcp_map[i_rd_word.desc.tclass], i_rd_word.desc.dei, i_rd_word.desc.vid};
    in_word.seq     = i_rd_word.desc.seq;

    // zero the bytes past the end so that padding and carries stay clean
    for (int b = 0; b < WORD_BYTES; b++) begin
      if (!i_rd_word.last || (WBYTES_W'(b) < i_rd_word.bytes)) begin
        in_word.data[b] = i_rd_word.data[8*b+:8];
      end
    end
  end

  assign o_rd_ready = !fifo_full;
  assign fifo_push  = i_rd_valid && !fifo_full;

  rbt_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH($bits(edit_word_t))
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (fifo_push),
      .i_data (in_word),
      .o_full (fifo_full),
      .i_pop  (fifo_pop),
      .o_data (head),
      .o_empty(fifo_empty),
      .o_count(fifo_count)
  );

  // last words waiting, so that a short frame may start
  always_comb begin
    lasts_nxt = lasts_r;
    if (fifo_push && in_word.last) begin
      lasts_nxt = lasts_nxt + 1'b1;
    end
    if (fifo_pop && head.last) begin
      lasts_nxt = lasts_nxt - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Beat engine
  // --------------------------------------------------------------------------
  state_e                   state_r;
  state_e                   state_nxt;
  logic                     half_r;
  logic                     half_nxt;
  shift_e                   shift_r;
  shift_e                   shift_nxt;
  half_t                    carry_r;
  half_t                    carry_nxt;
  logic   [KCNT_W-1:0]      flush_cnt_r;
  logic   [KCNT_W-1:0]      flush_cnt_nxt;
  logic   [BEAT_W-1:0]      beat_r;
  logic   [BEAT_W-1:0]      beat_nxt;
  logic                     abort_r;
  logic                     abort_nxt;
  logic   [ LEN_W-1:0]      sent_r;
  logic   [ LEN_W-1:0]      sent_nxt;

  logic                     out_valid_r;
  half_t                    out_data_r;
  logic   [KEEP_W-1:0]      out_keep_r;
  logic                     out_last_r;
  logic                     out_user_r;
  logic   [ LEN_W-1:0]      out_sent_r;
  logic   [KCNT_W-1:0]      out_count_r;

  logic                     out_free;
  logic                     start_ok;
  logic                     start_now;
  logic                     emit;
  half_t                    beat;
  logic   [KCNT_W-1:0]      beat_cnt;
  logic                     data_end;
  logic                     data_abort;
  logic                     beat_last;
  logic   [KCNT_W-1:0]      keep_cnt;
  logic   [       3:0][7:0] vlan_tag;
  logic   [       5:0][7:0] rtag_tag;
  half_t                    half_sel;
  logic   [KCNT_W-1:0]      half_cnt;
  logic                     half_final;
  logic   [KCNT_W-1:0]      shift_bytes;
  logic   [  KCNT_W:0]      body_total;
  half_t                    body_beat;
  half_t                    body_carry;

  function automatic logic [KEEP_W-1:0] keep_mask(input logic [KCNT_W-1:0] count);
    for (int b = 0; b < KEEP_W; b++) begin
      keep_mask[b] = (KCNT_W'(b) < count);
    end
  endfunction

  assign out_free  = !out_valid_r || i_tready;
  assign start_ok  = head.cut || (fifo_count >= CNT_W'(START_WORDS)) || (lasts_r != '0);

  // A cut-through word that finds the FIFO empty gives its first beat at
  // once. It is still pushed, because the next header beats come from it.
  assign start_now = fifo_empty && fifo_push && in_word.first && in_word.cut;

  // tag bytes in wire order
  always_comb begin
    vlan_tag[0] = TPID_CTAG[15:8];
    vlan_tag[1] = TPID_CTAG[7:0];
    vlan_tag[2] = head.tci[15:8];
    vlan_tag[3] = head.tci[7:0];
    rtag_tag    = '0;
    rtag_tag[0] = ETYPE_RTAG[15:8];
    rtag_tag[1] = ETYPE_RTAG[7:0];
    rtag_tag[4] = head.seq[15:8];
    rtag_tag[5] = head.seq[7:0];
  end

  // body half and its realignment
  always_comb begin
    half_sel   = half_r ? head.data[15:8] : head.data[7:0];
    half_final = head.last && (half_r || (head.bytes <= WBYTES_W'(HALF_BYTES)));
    if (!head.last) begin
      half_cnt = KCNT_W'(HALF_BYTES);
    end else if (half_r) begin
      half_cnt = KCNT_W'(head.bytes - WBYTES_W'(HALF_BYTES));
    end else begin
      half_cnt = half_final ? KCNT_W'(head.bytes) : KCNT_W'(HALF_BYTES);
    end

    unique case (shift_r)
      SHIFT_2: begin
        shift_bytes = KCNT_W'(2);
        body_beat   = {half_sel[5:0], carry_r[1:0]};
        body_carry  = {48'd0, half_sel[7:6]};
      end
      SHIFT_4: begin
        shift_bytes = KCNT_W'(4);
        body_beat   = {half_sel[3:0], carry_r[3:0]};
        body_carry  = {32'd0, half_sel[7:4]};
      end
      SHIFT_6: begin
        shift_bytes = KCNT_W'(6);
        body_beat   = {half_sel[1:0], carry_r[5:0]};
        body_carry  = {16'd0, half_sel[7:2]};
      end
      default: begin
        shift_bytes = '0;
        body_beat   = half_sel;
        body_carry  = '0;
      end
    endcase
    body_total = {1'b0, shift_bytes} + {1'b0, half_cnt};
  end

  // beat selection
  always_comb begin
    state_nxt     = state_r;
    half_nxt      = half_r;
    shift_nxt     = shift_r;
    carry_nxt     = carry_r;
    flush_cnt_nxt = flush_cnt_r;
    abort_nxt     = abort_r;
    fifo_pop      = 1'b0;
    emit          = 1'b0;
    beat          = '0;
    beat_cnt      = KCNT_W'(HALF_BYTES);
    data_end      = 1'b0;
    data_abort    = abort_r;

    unique case (state_r)
      // The beat is taken from the FIFO state alone, because it only counts
      // when emitted.
      ST_HEAD0: begin
        beat = fifo_empty ? in_word.data[7:0] : head.data[7:0];
        if ((!fifo_empty && start_ok) || start_now) begin
          emit      = 1'b1;
          state_nxt = ST_HEAD1;
        end
      end

      ST_HEAD1: begin
        emit = 1'b1;
        if (head.vlan) begin
          beat = {vlan_tag[3:0], head.data[11:8]};
        end else if (head.rtag) begin
          beat = {rtag_tag[3:0], head.data[11:8]};
        end else begin
          beat = head.data[15:8];
        end

        if (head.vlan && head.rtag) begin
          state_nxt = ST_HEAD2;
        end else begin
          fifo_pop  = 1'b1;
          half_nxt  = 1'b0;
          abort_nxt = head.aborted;
          if (head.vlan) begin
            shift_nxt = SHIFT_4;
            carry_nxt = {32'd0, head.data[15:12]};
          end else if (head.rtag) begin
            shift_nxt = SHIFT_6;
            carry_nxt = {16'd0, head.data[15:12], rtag_tag[5:4]};
          end else begin
            shift_nxt = SHIFT_0;
            carry_nxt = '0;
          end

          if (!head.last) begin
            state_nxt = ST_BODY;
          end else if (head.vlan || head.rtag) begin
            flush_cnt_nxt = head.vlan ? KCNT_W'(4) : KCNT_W'(6);
            state_nxt     = ST_FLUSH;
          end else begin
            data_end   = 1'b1;
            data_abort = head.aborted;
          end
        end
      end

      ST_HEAD2: begin
        emit      = 1'b1;
        beat      = {head.data[13:12], rtag_tag};
        fifo_pop  = 1'b1;
        half_nxt  = 1'b0;
        abort_nxt = head.aborted;
        shift_nxt = SHIFT_2;
        carry_nxt = {48'd0, head.data[15:14]};
        if (head.last) begin
          flush_cnt_nxt = KCNT_W'(2);
          state_nxt     = ST_FLUSH;
        end else begin
          state_nxt = ST_BODY;
        end
      end

      ST_BODY: begin
        if (!fifo_empty) begin
          emit      = 1'b1;
          beat      = body_beat;
          carry_nxt = body_carry;
          half_nxt  = !half_r;
          if (half_r || half_final) begin
            fifo_pop = 1'b1;
            half_nxt = 1'b0;
          end
          if (half_final) begin
            abort_nxt = head.aborted;
            if (body_total > (KCNT_W + 1)'(HALF_BYTES)) begin
              flush_cnt_nxt = KCNT_W'(body_total - (KCNT_W + 1)'(HALF_BYTES));
              state_nxt     = ST_FLUSH;
            end else begin
              beat_cnt   = KCNT_W'(body_total);
              data_end   = 1'b1;
              data_abort = head.aborted;
            end
          end
        end
      end

      ST_FLUSH: begin
        emit     = 1'b1;
        beat     = carry_r;
        beat_cnt = flush_cnt_r;
        data_end = 1'b1;
      end

      ST_PAD: begin
        emit = 1'b1;
      end

      default: begin
        state_nxt = ST_HEAD0;
      end
    endcase

    // end of data or padding
    beat_last = 1'b0;
    keep_cnt  = beat_cnt;
    if (data_end) begin
      if (beat_r < BEAT_W'(PAD_BEAT)) begin
        keep_cnt  = KCNT_W'(HALF_BYTES);
        abort_nxt = data_abort;
        state_nxt = ST_PAD;
      end else begin
        beat_last = 1'b1;
        if ((beat_r == BEAT_W'(PAD_BEAT)) && (beat_cnt < KCNT_W'(PAD_BYTES))) begin
          keep_cnt = KCNT_W'(PAD_BYTES);
        end
        state_nxt = ST_HEAD0;
      end
    end else if (state_r == ST_PAD) begin
      if (beat_r == BEAT_W'(PAD_BEAT)) begin
        beat_last = 1'b1;
        keep_cnt  = KCNT_W'(PAD_BYTES);
        state_nxt = ST_HEAD0;
      end
    end
    // A start changes only the state, so the rest of the frame state never
    // waits for the word that the reader presents.
    if (!(emit && out_free)) begin
      state_nxt = state_r;
    end
    if (!(emit && out_free && (state_r != ST_HEAD0))) begin
      half_nxt      = half_r;
      shift_nxt     = shift_r;
      carry_nxt     = carry_r;
      flush_cnt_nxt = flush_cnt_r;
      abort_nxt     = abort_r;
      fifo_pop      = 1'b0;
    end
  end

  // beat index and bytes sent in the frame
  always_comb begin
    beat_nxt = beat_r;
    sent_nxt = sent_r;
    if (emit && out_free) begin
      if (beat_last) begin
        beat_nxt = '0;
        sent_nxt = '0;
      end else begin
        beat_nxt = (beat_r == BEAT_W'(PAD_BEAT + 1)) ? beat_r : beat_r + 1'b1;
        sent_nxt = sent_r + LEN_W'(HALF_BYTES);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ST_HEAD0;
      half_r      <= 1'b0;
      shift_r     <= SHIFT_0;
      flush_cnt_r <= '0;
      beat_r      <= '0;
      abort_r     <= 1'b0;
      sent_r      <= '0;
      lasts_r     <= '0;
      out_valid_r <= 1'b0;
      out_keep_r  <= '0;
      out_last_r  <= 1'b0;
      out_user_r  <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      half_r      <= half_nxt;
      shift_r     <= shift_nxt;
      flush_cnt_r <= flush_cnt_nxt;
      beat_r      <= beat_nxt;
      abort_r     <= abort_nxt;
      sent_r      <= sent_nxt;
      lasts_r     <= lasts_nxt;
      if (out_free) begin
        out_keep_r <= keep_mask(keep_cnt);
      end
      if (out_free) begin
        out_valid_r <= emit;
        out_last_r  <= emit && beat_last;
        out_user_r  <= emit && beat_last && data_abort;
      end
    end
  end

  // Datapath registers carry no control meaning, so they are not reset.
  always_ff @(posedge i_clk) begin
    carry_r <= carry_nxt;
    // The beat registers load whenever the output is free, because they only
    // count where out_valid_r is set with them.
    if (out_free) begin
      out_data_r  <= beat;
      out_sent_r  <= sent_r;
      out_count_r <= keep_cnt;
    end
  end

  // Reset takes the beat away at once, as the MAC drops a frame cut by it.
  assign o_tvalid = out_valid_r && i_rst_n;
  assign o_tdata  = out_data_r;
  assign o_tkeep  = out_keep_r;
  assign o_tlast  = out_last_r;
  assign o_tuser  = out_user_r;

  // --------------------------------------------------------------------------
  // Frame completion
  // --------------------------------------------------------------------------
  logic             done_r;
  logic             done_abort_r;
  logic [LEN_W-1:0] done_bytes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r       <= 1'b0;
      done_abort_r <= 1'b0;
      done_bytes_r <= '0;
    end else begin
      done_r       <= out_valid_r && out_last_r && i_tready;
      done_abort_r <= out_user_r;
      done_bytes_r <= out_sent_r + LEN_W'(out_count_r);
    end
  end

  assign o_done       = done_r;
  assign o_done_abort = done_abort_r;
  assign o_done_bytes = done_bytes_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic in_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r <= 1'b0;
    end else if (o_tvalid && i_tready) begin
      in_frame_r <= !o_tlast;
    end
  end

  a_rd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid && !o_rd_ready |=> i_rd_valid && $stable(
      i_rd_word
  ));
  a_tx_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tvalid && !i_tready |=> o_tvalid && $stable(
      {o_tdata, o_tkeep, o_tlast, o_tuser}
  ));
  a_tx_no_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_frame_r |-> o_tvalid);
  a_tx_keep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tvalid |-> (o_tlast ? ((o_tkeep != '0) && ((o_tkeep & (o_tkeep + 1'b1)) == '0))
                            : (o_tkeep == '1)));
  a_tx_user_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tvalid && o_tuser |-> o_tlast);
  a_first_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_HEAD0) && !fifo_empty |-> head.first);
  a_no_first_in_body :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_BODY) && !fifo_empty |-> !head.first);
  // A started frame must find its next word in time; a cut-through reader
  // that falls behind its lead is a design fault.
  a_reader_dry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_BODY) && fifo_empty |-> out_valid_r && !i_tready);
  a_lasts_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lasts_r <= fifo_count);
`endif

endmodule
