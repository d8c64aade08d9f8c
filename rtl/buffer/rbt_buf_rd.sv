// ============================================================================
// rbt_buf_rd.sv : egress reader of one transmit channel
// ============================================================================
module rbt_buf_rd
  import rbt_pkg::*;
  import rbt_buf_pkg::*;
#(
    parameter bit FAST = 1'b0  // the channel sends at 10 Gb/s
) (
    input logic i_clk,
    input logic i_rst_n,

    // dequeue from the scheduler, or a copy to free without a beat
    input  logic               i_deq_valid,
    input  logic               i_deq_discard,
    input  logic [CLASS_W-1:0] i_deq_class,
    input  logic [ CELL_W-1:0] i_deq_frame,
    input  logic [ NODE_W-1:0] i_deq_node,
    output logic               o_busy,

    // descriptor lookup, answered one cycle after the grant
    output logic               o_desc_req,
    output logic  [CELL_W-1:0] o_desc_frame,
    input  logic               i_desc_grant,
    input  logic               i_desc_valid,
    input  desc_t              i_desc,
    input  logic               i_desc_written,

    // link lookup, answered two cycles after the grant
    output logic              o_link_req,
    output logic [CELL_W-1:0] o_link_cell,
    input  logic              i_link_grant,
    input  logic              i_link_valid,
    input  logic [CELL_W-1:0] i_link_next,

    // line reads
    output logic                   o_rd_req,
    output logic                   o_rd_first,
    output logic                   o_rd_urgent,
    output logic                   o_rd_first_nxt,   // o_rd_first of the next cycle
    output logic                   o_rd_urgent_nxt,  // o_rd_urgent of the next cycle
    output logic [LINE_ADDR_W-1:0] o_rd_addr,
    input  logic                   i_rd_grant,
    input  logic                   i_ret_valid,
    input  logic [     LINE_W-1:0] i_ret_data,

    // writer progress per ingress port and class limits of this port
    input progress_t [  NUM_PORTS-1:0]            i_prog,
    input logic      [  NUM_PORTS-1:0]            i_prog_line,
    input logic      [  NUM_PORTS-1:0]            i_drop_nxt,
    input logic      [NUM_CLASSES-1:0][LEN_W-1:0] i_qmax_sdu,

    // copy finished
    output logic  o_done_req,
    output done_t o_done,
    input  logic  i_done_grant,

    // cut-through copy: stored length once ended, first word passed, and
    // the copy discarded without a beat
    output logic             o_cut_len_valid,
    output logic [LEN_W-1:0] o_cut_len,
    output logic             o_cut_started,
    output logic             o_cut_drop,

    // editor
    output logic     o_rd_valid,
    input  logic     i_rd_ready,
    output rd_word_t o_rd_word
);

  localparam int unsigned LINE_DEPTH = 4;
  localparam int unsigned URGENT_LINES = 3;
  localparam int unsigned START_LINES = FAST ? 4 : 3;
  localparam int unsigned CUT_START_LINES = 2;
  localparam int unsigned UPPER_BIT = $clog2(WORD_BYTES);  // byte offset bit of the upper word
  localparam int unsigned LCNT_W = 3;
  localparam int unsigned META_W = 1 + 1 + 1 + WBYTES_W + 1 + 1;
  localparam int unsigned EDESC_W = $bits(edit_desc_t);
  localparam int unsigned LINE_BITS = $bits(rd_line_t);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LOOKUP,
    ST_DESC,
    ST_OPEN,
    ST_READ,
    ST_ABORT,
    ST_DRAIN,
    ST_DONE
  } state_e;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  state_e                         state_r;
  logic       [       CELL_W-1:0] frame_r;
  logic       [       NODE_W-1:0] node_r;
  logic       [      CLASS_W-1:0] class_r;
  // verilator lint_off UNUSEDSIGNAL
  // Handle, mask and demotion fields of the descriptor are not needed here.
  desc_t                          desc_r;
  desc_t                          open_desc;
  // verilator lint_on UNUSEDSIGNAL
  logic       [       CELL_W-1:0] cell_r;
  logic                           need_link_r;
  logic                           link_wait_r;
  logic       [FRAME_LINES_W-1:0] line_r;  // next line to read
  logic       [FRAME_LINES_W-1:0] lines_r;  // lines of a stored frame
  logic                           first_r;  // no line pushed yet
  logic                           len_sent_r;
  logic       [       LCNT_W-1:0] whole_r;  // frames whose last line is buffered

  progress_t                      prog;
  logic       [        LEN_W-1:0] qmax;
  logic       [        LEN_W-1:0] qmax_r;
  logic       [FRAME_LINES_W-1:0] avail_r;  // lines written, not yet read
  logic       [FRAME_LINES_W-1:0] open_lines;
  logic       [    NUM_PORTS-1:0] port_sel_r;  // desc_r.port, one-hot
  logic                           desc_load;
  logic                           done_r;
  logic                           fits_r;
  logic                           past_sdu;
  logic                           end_ok_req;
  logic                           over_sdu_req;
  logic       [       LCNT_W-1:0] held_r;  // lines in flight and buffered
  logic       [       LCNT_W-1:0] held_base;
  logic       [FRAME_LINES_W-1:0] avail_base;
  logic       [FRAME_LINES_W-1:0] avail_nxt;
  logic       [FRAME_LINES_W-1:0] avail_hold;
  logic                           link_ok_r;  // !desc_r.cut or avail_r not 0
  logic                           drop_r;  // prog.ended and prog.drop
  logic       [    NUM_PORTS-1:0] port_sel_nxt;
  logic                           cut_nxt;
  logic                           urgent_nxt;
  logic                           first_nxt;
  logic                           urgent_r;
  logic                           first_r_tier;
  logic                           abort_push;
  logic       [        LEN_W-1:0] line_start;
  logic       [        LEN_W-1:0] total_bytes;
  logic       [        LEN_W-1:0] tail_bytes;
  logic                           is_last;
  logic                           may_read;
  logic                           over_sdu;
  logic                           credit_ok;
  logic                           open_now;
  logic                           cut_stop;

  // QMAX_SDU stop inside a line
  logic       [FRAME_LINES_W-1:0] stop_line_r;
  logic                           stop_inside_r;
  logic                           hold_line;
  logic                           hold_out_r;
  logic                           hold_end;
  logic                           stop_word_r;

  // in-flight and buffered lines
  logic                           meta_empty;
  logic       [       META_W-1:0] meta_in;
  logic       [       META_W-1:0] meta_out;
  logic       [       LCNT_W-1:0] meta_count;
  logic                           line_push;
  rd_line_t                       line_in;
  logic                           line_full;
  logic                           line_empty;
  logic                           line_pop;
  logic       [    LINE_BITS-1:0] line_bits;
  rd_line_t                       line_head;
  logic       [       LCNT_W-1:0] line_count;
  logic                           edesc_push;
  logic                           edesc_full;
  logic                           edesc_empty;
  logic                           edesc_pop;
  edit_desc_t                     edesc_in;
  logic       [      EDESC_W-1:0] edesc_bits;

  always_comb begin
    prog = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      prog = prog | (port_sel_r[p] ? i_prog[p] : '0);
    end
  end

  assign qmax        = qmax_r;
  assign line_start  = {line_r, 5'b0};
  assign total_bytes = desc_r.cut ? prog.bytes : desc_r.length;
  assign tail_bytes  = total_bytes - line_start;
  assign credit_ok   = 32'(held_r) < LINE_DEPTH;

  // A cut-through copy starts two lines behind the writer, which is the lead
  // that keeps the editor fed, and never passes it. Its last line is read
  // as soon as it is written, and only its last word waits for the END
  // verdict, so that an abort can still be marked on it.
  always_comb begin
    if (desc_r.cut) begin
      is_last = prog.done && ((line_r + 1'b1) == prog.lines);
      may_read = (line_r != '0) ? (avail_r != '0)
               : ((avail_r >= FRAME_LINES_W'(2)) || ((avail_r != '0) && done_r));
      // A line that would pass QMAX_SDU is not sent unless it ends the frame.
      // Line L ends past byte q exactly when L is at least q / 32, which
      // avoids an add ahead of the read slot.
      past_sdu = (line_r >= qmax[LEN_W-1-:FRAME_LINES_W]);
      over_sdu = (line_r < prog.lines) && past_sdu && !(is_last && (prog.bytes <= qmax));
    end else begin
      is_last  = ((line_r + 1'b1) == lines_r);
      may_read = 1'b1;
      past_sdu = 1'b0;
      over_sdu = 1'b0;
    end
  end

  // The request works from registers alone, apart from the END verdict. It
  // counts the lines ahead of the reader instead of comparing with the
  // writer, and takes the writer's done flag and byte check from the cycle
  // before, which at worst holds a line back for one cycle. The abort still
  // uses over_sdu.
  assign end_ok_req = done_r && fits_r && (avail_r == FRAME_LINES_W'(1));
  assign over_sdu_req = (avail_r != '0) && past_sdu && !end_ok_req;

  assign o_rd_req    = (state_r == ST_READ) && !need_link_r && credit_ok && may_read
                     && !(desc_r.cut && (drop_r || over_sdu_req));
  // Read slot tiers. A 1 Gb/s cut-through reader stays urgent only until it
  // holds its lead, because the copies of a 10 Gb/s frame flooded to several
  // 1 Gb/s ports would otherwise fill their line FIFOs at the writer's rate
  // and take every slot from a stored 10 Gb/s frame. Stored frames share the
  // last tier, so that a 10 Gb/s reader never starves a 1 Gb/s one. A 10 Gb/s
  // stored reader still joins the urgent tier below URGENT_LINES lines,
  // because a burst of 1 Gb/s copies in that tier and a round of the last
  // tier can each outlast its line FIFO. The tiers are registered from the
  // next line count, so that the arbiters start from registers.
  function automatic logic urgent_at(input logic cut, input logic [LCNT_W-1:0] held);
    return cut ? (FAST || (32'(held) < CUT_START_LINES)) : (FAST && (32'(held) < URGENT_LINES));
  endfunction

  assign o_rd_first = first_r_tier;
  assign o_rd_urgent = urgent_r;
  assign o_rd_addr = {cell_r, line_r[LINE_SEL_W-1:0]};

  // The next cell of a cut-through frame is linked once the writer has
  // started it.
  assign o_link_req = (state_r == ST_READ) && need_link_r && !link_wait_r && link_ok_r;
  assign o_link_cell = cell_r;

  // The descriptor is asked for in the dequeue cycle itself. A copy that the
  // scheduler discards needs none, and goes straight to its release.
  assign o_desc_req = (state_r == ST_LOOKUP) || ((state_r == ST_IDLE) && i_deq_valid && !i_deq_discard);
  assign o_desc_frame = (state_r == ST_IDLE) ? i_deq_frame : frame_r;

  // A copy opens as its descriptor arrives, or later if the editor still
  // holds two descriptors.
  assign open_desc = (state_r == ST_DESC) ? i_desc : desc_r;
  assign open_now  = !edesc_full && ((state_r == ST_OPEN)
                  || ((state_r == ST_DESC) && i_desc_valid && (i_desc.cut || i_desc_written)));

  // The length of a cut-through copy goes to the scheduler once: the stored
  // length when the frame has ended and every line was read, or else the
  // bytes let go when the copy is cut off. Those are the lines read, plus
  // the abort word unless the last line read ends the copy.
  assign cut_stop = (state_r == ST_READ) && !i_rd_grant && desc_r.cut && !need_link_r
                  && ((prog.ended && prog.drop) || over_sdu);
  assign o_cut_len_valid = desc_r.cut && !len_sent_r
                         && (((state_r == ST_READ) && prog.ended && prog.done && !prog.drop)
                             || ((state_r == ST_DRAIN) && prog.ended) || cut_stop);
  assign o_cut_len = !cut_stop ? prog.bytes
                   : hold_out_r ? line_start : line_start + LEN_W'(WORD_BYTES);

  assign o_done_req = (state_r == ST_DONE);
  assign o_done = '{frame: frame_r, node: node_r, tclass: class_r};
  assign o_busy = (state_r != ST_IDLE);

  // It settles well ahead of its first use in a copy.
  always_ff @(posedge i_clk) begin
    qmax_r <= i_qmax_sdu[class_r];
  end

  // When QMAX_SDU mod 32 is below 16, the copy of a longer frame must end on
  // the upper word of the last line below the limit. That line is read as
  // usual, and its upper word waits until the next line shows whether the
  // frame runs past QMAX_SDU. The line index is taken from qmax_r a cycle
  // ahead, so the grant only compares it.
  always_ff @(posedge i_clk) begin
    stop_line_r   <= qmax[LEN_W-1-:FRAME_LINES_W] - 1'b1;
    stop_inside_r <= !qmax[UPPER_BIT] && (qmax[LEN_W-1-:FRAME_LINES_W] != '0);
  end

  assign hold_line = desc_r.cut && stop_inside_r && (line_r == stop_line_r) && !is_last;

  assign open_lines = i_prog[open_desc.port].lines;

  assign desc_load = (state_r == ST_DESC) && i_desc_valid;
  assign cut_nxt = desc_load ? i_desc.cut : desc_r.cut;
  assign port_sel_nxt = desc_load ? (NUM_PORTS'(1) << i_desc.port) : port_sel_r;
  assign held_base = held_r + LCNT_W'(abort_push) - LCNT_W'(line_pop);
  assign avail_base = avail_r + FRAME_LINES_W'((port_sel_r & i_prog_line) != '0);
  // A grant never meets an open, so the grant picks last.
  assign avail_hold = open_now ? open_lines + FRAME_LINES_W'(i_prog_line[open_desc.port]) : avail_base;
  assign avail_nxt = i_rd_grant ? avail_base - 1'b1 : avail_hold;
  assign urgent_nxt = i_rd_grant ? urgent_at(
      cut_nxt, held_base + 1'b1
  ) : urgent_at(
      cut_nxt, held_base
  );
  assign first_nxt = cut_nxt && FAST;

  // The slot arbiter sets its order from the tiers of the next cycle.
  assign o_rd_urgent_nxt = i_rst_n ? urgent_nxt : FAST;
  assign o_rd_first_nxt = i_rst_n && first_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_sel_r   <= NUM_PORTS'(1);
      done_r       <= 1'b0;
      drop_r       <= 1'b0;
      fits_r       <= 1'b0;
      held_r       <= '0;
      avail_r      <= '0;
      link_ok_r    <= 1'b1;
      urgent_r     <= FAST;
      first_r_tier <= 1'b0;
    end else begin
      if (desc_load) begin
        port_sel_r <= NUM_PORTS'(1) << i_desc.port;
      end
      done_r <= prog.done && !desc_load;
      drop_r <= (port_sel_nxt & i_drop_nxt) != '0;
      fits_r <= (prog.bytes <= qmax);
      held_r <= i_rd_grant ? held_base + 1'b1 : held_base;
      urgent_r <= urgent_nxt;
      first_r_tier <= first_nxt;
      avail_r <= avail_nxt;
      link_ok_r <= i_rd_grant ? (!cut_nxt || (avail_base != FRAME_LINES_W'(1)))
                             : (!cut_nxt || (avail_hold != '0));
    end
  end

  // metadata of a granted line
  assign meta_in = {
    is_last && (tail_bytes > LEN_W'(WORD_BYTES)) || !is_last,
    first_r,
    is_last,
    hold_line,
    is_last ? WBYTES_W'((tail_bytes > LEN_W'(WORD_BYTES))
                                       ? tail_bytes - LEN_W'(WORD_BYTES) : tail_bytes)
                            : WBYTES_W'(WORD_BYTES),
    is_last && desc_r.cut && prog.drop
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ST_IDLE;
      frame_r     <= '0;
      node_r      <= '0;
      class_r     <= '0;
      desc_r      <= '0;
      cell_r      <= '0;
      need_link_r <= 1'b0;
      link_wait_r <= 1'b0;
      line_r      <= '0;
      lines_r     <= '0;
      first_r     <= 1'b0;
      len_sent_r  <= 1'b0;
    end else begin
      if (o_cut_len_valid) begin
        len_sent_r <= 1'b1;
      end

      case (state_r)
        ST_IDLE: begin
          if (i_deq_valid) begin
            if (i_deq_discard) begin
              state_r <= ST_DONE;
            end else begin
              state_r <= i_desc_grant ? ST_DESC : ST_LOOKUP;
            end
            frame_r <= i_deq_frame;
            node_r  <= i_deq_node;
            class_r <= i_deq_class;
          end
        end

        ST_LOOKUP: begin
          if (i_desc_grant) begin
            state_r <= ST_DESC;
          end
        end

        // A stored frame may still be in its writer; ask again until written.
        ST_DESC: begin
          if (i_desc_valid) begin
            desc_r <= i_desc;
            if (!i_desc.cut && !i_desc_written) begin
              state_r <= ST_LOOKUP;
            end else if (open_now) begin
              state_r <= ST_READ;
            end else begin
              state_r <= ST_OPEN;
            end
          end
        end

        ST_OPEN: begin
          if (open_now) begin
            state_r <= ST_READ;
          end
        end

        ST_READ: begin
          if (o_link_req && i_link_grant) begin
            link_wait_r <= 1'b1;
          end
          if (i_link_valid && link_wait_r) begin
            cell_r      <= i_link_next;
            need_link_r <= 1'b0;
            link_wait_r <= 1'b0;
          end
          if (i_rd_grant) begin
            line_r  <= line_r + 1'b1;
            first_r <= 1'b0;
            if (line_r[LINE_SEL_W-1:0] == LINE_SEL_W'(LINES_PER_CELL - 1)) begin
              need_link_r <= 1'b1;
            end
            if (is_last) begin
              state_r <= ST_DRAIN;
            end
          end else if (desc_r.cut && !need_link_r && ((prog.ended && prog.drop) || over_sdu)) begin
            state_r <= ST_ABORT;
          end
        end

        // The abort word goes behind every line already in flight, unless
        // a held upper word ends the copy.
        ST_ABORT: begin
          if (abort_push || hold_end) begin
            state_r <= ST_DONE;
          end
        end

        // A cut-through copy stays until its last word has left, because
        // that word takes its verdict from the progress of this copy.
        ST_DRAIN: begin
          if (meta_empty && (!desc_r.cut || (whole_r == '0))) begin
            state_r <= ST_DONE;
          end
        end

        ST_DONE: begin
          if (i_done_grant) begin
            state_r <= ST_IDLE;
          end
        end

        default: state_r <= ST_IDLE;
      endcase

      // first line of the copy
      if (open_now) begin
        cell_r      <= frame_r;
        need_link_r <= 1'b0;
        link_wait_r <= 1'b0;
        line_r      <= '0;
        lines_r     <= lines_of(open_desc.length);
        first_r     <= 1'b1;
        len_sent_r  <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lines in flight and buffered
  // --------------------------------------------------------------------------
  // Fill counts and flags not needed here are left open.
  // verilator lint_off PINCONNECTEMPTY
  rbt_fifo #(
      .DEPTH(LINE_DEPTH),
      .WIDTH(META_W)
  ) u_meta (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_rd_grant),
      .i_data (meta_in),
      .o_full (),
      .i_pop  (i_ret_valid),
      .o_data (meta_out),
      .o_empty(meta_empty),
      .o_count(meta_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  // An abort before any line was read leaves nothing for the editor to end,
  // so the copy is discarded instead of sending a frame of filler bytes.
  assign abort_push = (state_r == ST_ABORT) && !hold_out_r && meta_empty && !line_full;

  // A held upper word is marked as the end of the copy once its line is in
  // the FIFO. The end of an earlier copy marked this way must have left.
  assign hold_end   = (state_r == ST_ABORT) && hold_out_r && meta_empty && !stop_word_r;

  always_comb begin
    if (abort_push) begin
      line_push = 1'b1;
      line_in = '{
          data: '0,
          two: 1'b0,
          first: first_r,
          last: 1'b1,
          bytes: WBYTES_W'(WORD_BYTES),
          aborted: 1'b1,
          discard: first_r,
          hold: 1'b0
      };
    end else begin
      line_push = i_ret_valid;
      line_in = '{
          data: i_ret_data,
          two: meta_out[META_W-1],
          first: meta_out[META_W-2],
          last: meta_out[META_W-3],
          bytes: meta_out[WBYTES_W:1],
          aborted: meta_out[0],
          discard: 1'b0,
          hold: meta_out[WBYTES_W+1]
      };
    end
  end

  rbt_fifo #(
      .DEPTH(LINE_DEPTH),
      .WIDTH(LINE_BITS)
  ) u_lines (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (line_push),
      .i_data (line_in),
      .o_full (line_full),
      .i_pop  (line_pop),
      .o_data (line_bits),
      .o_empty(line_empty),
      .o_count(line_count)
  );

  assign line_head = rd_line_t'(line_bits);

  assign edesc_push = open_now;
  assign edesc_in = '{
          length: open_desc.cut ? '0 : open_desc.length,
          vid: open_desc.vid,
          pcp: open_desc.pcp,
          dei: open_desc.dei,
          tclass: class_r,
          seq_valid: open_desc.seq_valid,
          seq: open_desc.seq
      };

  // Fill counts and flags not needed here are left open.
  // verilator lint_off PINCONNECTEMPTY
  rbt_fifo #(
      .DEPTH(2),
      .WIDTH(EDESC_W)
  ) u_edesc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (edesc_push),
      .i_data (edesc_in),
      .o_full (edesc_full),
      .i_pop  (edesc_pop),
      .o_data (edesc_bits),
      .o_empty(edesc_empty),
      .o_count()
  );
  // verilator lint_on PINCONNECTEMPTY

  // --------------------------------------------------------------------------
  // Words to the editor
  // --------------------------------------------------------------------------
  logic       word_hi_r;
  logic       last_word;
  logic       accept;
  logic       start_ok;
  logic       discard;
  logic       cut_tail;
  logic       verdict_wait;
  logic       held_word;
  logic       stop_word;
  logic       hold_wait;
  logic       head_last;
  logic       cut_drop_r;
  edit_desc_t edesc_head;

  // A stored frame starts toward the editor only with START_LINES lines in
  // hand, or all of it, which covers the longest wait for a read slot. A
  // 10 Gb/s reader starts with its line FIFO full, so that it already holds
  // its urgent lead when the editor takes its first two lines. A
  // cut-through frame, which the editor starts at once, waits until its
  // lead of CUT_START_LINES is in hand, so that a late read slot or a late
  // END verdict does not starve the editor. Lines still in flight do not
  // count, because a cell boundary can stack a late next cell at the writer,
  // the link lookup and a busy read slot on one line.
  assign edesc_head = edit_desc_t'(edesc_bits);
  assign start_ok   = ((edesc_head.length == '0)
                       ? (32'(line_count) >= CUT_START_LINES)
                       : (32'(line_count) >= START_LINES))
                    || (whole_r != '0);
  assign last_word = !line_head.two || word_hi_r;
  assign discard = !line_empty && line_head.discard;

  // last word of a good cut-through copy, held until the END verdict
  assign cut_tail = (edesc_head.length == '0) && line_head.last && last_word && !line_head.aborted;
  assign verdict_wait = cut_tail && !prog.ended;

  // upper word of the line below QMAX_SDU, and the copy ending on it
  assign held_word = line_head.hold && word_hi_r;
  assign stop_word = held_word && stop_word_r;
  assign hold_wait = held_word && hold_out_r && !stop_word_r;
  assign head_last = line_head.last || stop_word;

  assign o_rd_valid = !line_empty && !edesc_empty && !line_head.discard && !verdict_wait
                    && !hold_wait && (!line_head.first || word_hi_r || start_ok);
  assign accept = o_rd_valid && i_rd_ready;
  assign line_pop = (accept && last_word) || discard;
  assign edesc_pop = (accept && last_word && head_last) || discard;

  // first word of a cut-through copy taken by the editor, or the copy dropped
  assign o_cut_started = (edesc_head.length == '0)
                       && ((accept && line_head.first && !word_hi_r) || discard);

  // The editor sends no done for a dropped copy, so the reader ends it toward
  // the scheduler. The pulse is registered to match the editor's done.
  assign o_cut_drop = cut_drop_r;

  always_comb begin
    o_rd_word = '0;
    o_rd_word.data = word_hi_r ? line_head.data[LINE_W-1:WORD_W] : line_head.data[WORD_W-1:0];
    o_rd_word.first = line_head.first && !word_hi_r;
    o_rd_word.last = head_last && last_word;
    o_rd_word.bytes = (head_last && last_word) ? line_head.bytes : WBYTES_W'(WORD_BYTES);
    o_rd_word.abort = (line_head.aborted || (cut_tail && prog.drop) || stop_word)
                    && head_last && last_word;
    o_rd_word.desc = edesc_head;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_hi_r   <= 1'b0;
      whole_r     <= '0;
      hold_out_r  <= 1'b0;
      stop_word_r <= 1'b0;
      cut_drop_r  <= 1'b0;
    end else begin
      cut_drop_r <= discard;
      if (accept) begin
        word_hi_r <= !last_word;
      end
      whole_r <= whole_r + LCNT_W'(line_push && line_in.last) + LCNT_W'(hold_end)
               - LCNT_W'(edesc_pop);

      // The next grant sends a held word on, and the stop ends the copy on it.
      if (i_rd_grant) begin
        hold_out_r <= hold_line;
      end else if (hold_end) begin
        hold_out_r <= 1'b0;
      end
      if (hold_end) begin
        stop_word_r <= 1'b1;
      end else if (accept && stop_word) begin
        stop_word_r <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_deq_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_deq_valid |-> (state_r == ST_IDLE));
  a_discard_deq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_deq_discard |-> i_deq_valid);
  a_discard_no_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     i_deq_discard |=> (state_r == ST_DONE) && !o_rd_req && !o_desc_req);
  a_line_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_push |-> !line_full);
  a_grant_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_grant |-> o_rd_req);
  a_ret_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ret_valid |-> !meta_empty);
  a_hold_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(
      o_rd_word
  ));
  a_no_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     i_rd_grant && desc_r.cut |-> (line_r < prog.lines));
  a_cut_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     (state_r == ST_READ) && desc_r.cut |-> prog.active && (prog.frame == frame_r));
  a_discard_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     discard |-> line_head.first && line_head.last && !edesc_empty);
  a_discard_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) discard |-> edesc_head.length == '0);
  a_discard_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cut_drop_r |-> !$past(cut_drop_r));
  a_cut_len_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     o_cut_len_valid |-> (o_cut_len != '0) && !$past(
      o_cut_len_valid
  ));
  a_tail_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     cut_tail && !line_empty |-> (state_r == ST_DRAIN) && desc_r.cut);
  a_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     32'(held_r) == 32'(line_count) + 32'(meta_count));
  a_port_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     port_sel_r == (NUM_PORTS'(1) << desc_r.port));
  a_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     (state_r == ST_READ) && desc_r.cut |->
                                     (avail_r == prog.lines - line_r));
  a_grant_not_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_rd_grant && open_now));
  a_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_r == (prog.ended && prog.drop));
  a_link_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     link_ok_r == (!desc_r.cut || (avail_r != '0)));
  a_tiers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (urgent_r == urgent_at(
      desc_r.cut, held_r
  )) && (first_r_tier == (desc_r.cut && FAST)));
  a_sdu_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     (state_r == ST_READ) && over_sdu |-> over_sdu_req);
  a_sdu_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     (state_r == ST_READ) |->
                                     ((line_r >= qmax[LEN_W-1-:FRAME_LINES_W])
                                     == ((32'(line_start) + LINE_BYTES) > 32'(qmax))));
  a_hold_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     hold_out_r |-> desc_r.cut && ((state_r == ST_READ) || (state_r == ST_ABORT)));
  a_hold_full_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     i_rd_grant && hold_line |-> (meta_in[META_W-1] && !meta_in[0]));
  a_stop_word_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop_word_r |-> !line_empty);
  a_frame_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     i_rd_grant |-> (32'(line_r) < MAX_FRAME_LINES));
`endif

endmodule
