// ============================================================================
// rbt_buf_wr.sv : port write FIFO and line staging
// ============================================================================
module rbt_buf_wr
  import rbt_pkg::*;
  import rbt_buf_pkg::*;
#(
    parameter int unsigned WORD_DEPTH = 16,
    parameter int unsigned DEC_DEPTH  = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // receive words
    input  logic     i_wr_valid,
    output logic     o_wr_ready,
    input  wr_word_t i_wr_word,

    // START decision of this port
    input logic              i_dec_valid,
    input logic              i_dec_admit,
    input logic              i_dec_cut,
    input logic [CELL_W-1:0] i_dec_frame,

    // line write
    output logic                   o_line_req,
    output logic                   o_line_urgent,
    output logic                   o_line_urgent_nxt,  // o_line_urgent of the next cycle
    output logic [LINE_ADDR_W-1:0] o_line_addr,
    output logic [     LINE_W-1:0] o_line_data,
    input  logic                   i_line_grant,

    // next cell
    output logic              o_next_req,
    output logic [CELL_W-1:0] o_next_prev,
    input  logic              i_next_grant,
    input  logic [CELL_W-1:0] i_next_cell,

    // frame close
    output logic                o_close_req,
    output logic   [CELL_W-1:0] o_close_frame,
    output chain_t              o_close_chain,
    input  logic                i_close_grant,

    // cut-through progress, one cycle after the RAM write
    output logic              o_prog_line,
    output logic [WBYTES_W:0] o_prog_bytes,
    output logic              o_prog_done
);

  localparam int unsigned WORD_BITS = $bits(wr_word_t);
  localparam int unsigned DEC_BITS = 2 + CELL_W;

  // --------------------------------------------------------------------------
  // Word and decision FIFOs
  // --------------------------------------------------------------------------
  logic                    run_r;
  logic                    word_full;
  logic                    word_empty;
  logic                    word_pop;
  wr_word_t                word;
  logic                    dec_full;
  logic                    dec_empty;
  logic                    dec_pop;
  logic     [DEC_BITS-1:0] dec_head;

  // Ready stays low through reset so that no word is taken before the FIFOs run.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  assign o_wr_ready = run_r && i_rst_n && !word_full;

  // Fill counts and flags not needed here are left open.
  // verilator lint_off PINCONNECTEMPTY
  rbt_fifo #(
      .DEPTH(WORD_DEPTH),
      .WIDTH(WORD_BITS)
  ) u_words (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_wr_valid && o_wr_ready),
      .i_data (i_wr_word),
      .o_full (word_full),
      .i_pop  (word_pop),
      .o_data (word),
      .o_empty(word_empty),
      .o_count()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Fill counts and flags not needed here are left open.
  // verilator lint_off PINCONNECTEMPTY
  rbt_fifo #(
      .DEPTH(DEC_DEPTH),
      .WIDTH(DEC_BITS)
  ) u_decisions (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_dec_valid),
      .i_data ({i_dec_admit, i_dec_cut, i_dec_frame}),
      .o_full (dec_full),
      .i_pop  (dec_pop),
      .o_data (dec_head),
      .o_empty(dec_empty),
      .o_count()
  );
  // verilator lint_on PINCONNECTEMPTY

  // --------------------------------------------------------------------------
  // Frame state
  // --------------------------------------------------------------------------
  logic                     busy_r;  // a frame is open
  logic                     admit_r;
  logic                     cut_r;
  logic [       CELL_W-1:0] frame_r;
  logic [       CELL_W-1:0] cell_r;
  logic                     cell_ok_r;  // cell_r takes the next line
  logic [FRAME_CELLS_W-1:0] cells_r;
  logic [   LINE_SEL_W-1:0] line_sel_r;
  logic [FRAME_LINES_W-1:0] lines_r;
  logic                     closing_r;

  // staging
  logic [       LINE_W-1:0] stage_data_r;
  logic                     stage_hi_r;  // lower word filled
  logic [       WBYTES_W:0] stage_bytes_r;
  logic                     stage_last_r;
  logic                     line_pend_r;

  logic                     start_frame;
  logic                     take_word;
  logic                     full_frame;
  logic                     drop_line;
  logic                     want_cell;
  logic                     write_line;

  assign start_frame       = !busy_r && !dec_empty;
  assign dec_pop           = start_frame;
  assign take_word         = busy_r && !closing_r && !line_pend_r && !word_empty;
  assign word_pop          = take_word;
  assign full_frame        = (32'(lines_r) == MAX_FRAME_LINES);

  // Lines past the largest frame are discarded, so an oversize frame never
  // takes more cells than its hold.
  assign drop_line         = line_pend_r && full_frame;
  assign want_cell         = line_pend_r && !full_frame && !cell_ok_r;
  assign write_line        = line_pend_r && !full_frame && cell_ok_r;

  assign o_next_req        = want_cell;
  assign o_next_prev       = cell_r;
  assign o_line_req        = write_line;
  assign o_line_urgent     = cut_r;
  assign o_line_urgent_nxt = !i_rst_n ? 1'b0 : (start_frame ? dec_head[DEC_BITS-2] : cut_r);
  assign o_line_addr       = {cell_r, line_sel_r};
  assign o_line_data       = stage_data_r;
  assign o_close_req       = closing_r;
  assign o_close_frame     = frame_r;
  assign o_close_chain     = '{tail: cell_r, cells: cells_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r        <= 1'b0;
      admit_r       <= 1'b0;
      cut_r         <= 1'b0;
      frame_r       <= '0;
      cell_r        <= '0;
      cell_ok_r     <= 1'b0;
      cells_r       <= '0;
      line_sel_r    <= '0;
      lines_r       <= '0;
      closing_r     <= 1'b0;
      stage_hi_r    <= 1'b0;
      stage_bytes_r <= '0;
      stage_last_r  <= 1'b0;
      line_pend_r   <= 1'b0;
    end else begin
      // open the next frame
      if (start_frame) begin
        busy_r     <= 1'b1;
        admit_r    <= dec_head[DEC_BITS-1];
        cut_r      <= dec_head[DEC_BITS-2];
        frame_r    <= dec_head[CELL_W-1:0];
        cell_r     <= dec_head[CELL_W-1:0];
        cell_ok_r  <= 1'b1;
        cells_r    <= FRAME_CELLS_W'(1);
        line_sel_r <= '0;
        lines_r    <= '0;
      end

      // stage a word, or discard it for a refused frame
      if (take_word) begin
        if (!admit_r) begin
          if (word.last) begin
            busy_r <= 1'b0;
          end
        end else begin
          stage_hi_r    <= !stage_hi_r && !word.last;
          stage_bytes_r <= (stage_hi_r ? stage_bytes_r : '0) + (WBYTES_W + 1)'(word.bytes);
          stage_last_r  <= word.last;
          line_pend_r   <= stage_hi_r || word.last;
        end
      end

      // next cell
      if (want_cell && i_next_grant) begin
        cell_r    <= i_next_cell;
        cell_ok_r <= 1'b1;
        cells_r   <= cells_r + 1'b1;
      end

      // line written or discarded
      if ((write_line && i_line_grant) || drop_line) begin
        line_pend_r <= 1'b0;
        stage_hi_r  <= 1'b0;
        if (write_line) begin
          lines_r    <= lines_r + 1'b1;
          line_sel_r <= line_sel_r + 1'b1;
          if (line_sel_r == LINE_SEL_W'(LINES_PER_CELL - 1)) begin
            cell_ok_r <= 1'b0;
          end
        end
        if (stage_last_r) begin
          closing_r <= 1'b1;
        end
      end

      // close the frame
      if (closing_r && i_close_grant) begin
        closing_r <= 1'b0;
        busy_r    <= 1'b0;
      end
    end
  end

  // Staging data holds no control state.
  always_ff @(posedge i_clk) begin
    if (take_word) begin
      if (stage_hi_r) begin
        stage_data_r[LINE_W-1:WORD_W] <= word.data;
      end else begin
        stage_data_r[WORD_W-1:0]      <= word.data;
        stage_data_r[LINE_W-1:WORD_W] <= '0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Progress of a cut-through frame
  // --------------------------------------------------------------------------
  logic              prog_line_r;
  logic [WBYTES_W:0] prog_bytes_r;
  logic              prog_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prog_line_r  <= 1'b0;
      prog_bytes_r <= '0;
      prog_done_r  <= 1'b0;
    end else begin
      prog_line_r <= cut_r && write_line && i_line_grant;
      prog_bytes_r <= stage_bytes_r;
      // The last line marks the frame done, so the reader knows it as last
      // when it reads it. The close covers a frame whose tail was discarded.
      prog_done_r  <= cut_r && ((write_line && i_line_grant && stage_last_r)
                                || (closing_r && i_close_grant));
    end
  end

  assign o_prog_line  = prog_line_r;
  assign o_prog_bytes = prog_bytes_r;
  assign o_prog_done  = prog_done_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_dec_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dec_valid |-> !dec_full);
  a_word_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid && !o_wr_ready |=> 1'b1);
  a_cells_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(cells_r) <= MAX_FRAME_CELLS);
  a_word_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     take_word |-> (word.bytes != '0) && (32'(word.bytes) <= WORD_BYTES)
                                     && (word.last || (32'(word.bytes) == WORD_BYTES)));
  a_close_admit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) closing_r |-> admit_r);
`endif

endmodule
