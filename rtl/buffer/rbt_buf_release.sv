// ============================================================================
// rbt_buf_release.sv : reference counts, frame close and cell release
// ============================================================================
module rbt_buf_release
  import rbt_pkg::*;
  import rbt_buf_pkg::*;
#(
    parameter int unsigned SET_DEPTH  = 8,
    parameter int unsigned FREE_DEPTH = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // first cell of an admitted frame
    input logic              i_alloc,
    input logic [CELL_W-1:0] i_alloc_cell,

    // frame close from the port writers
    input  logic   [NUM_PORTS-1:0]             i_close_req,
    input  logic   [NUM_PORTS-1:0][CELL_W-1:0] i_close_frame,
    input  chain_t [NUM_PORTS-1:0]             i_close_chain,
    output logic   [NUM_PORTS-1:0]             o_close_grant,
    output logic   [NUM_CELLS-1:0]             o_written,

    // reference count set at enqueue
    input logic              i_ref_set,
    input logic [CELL_W-1:0] i_ref_frame,
    input ref_t              i_ref,

    // frame dropped at its END
    input logic  i_drop_valid,
    input free_t i_drop,

    // copies finished by the readers
    input  logic  [NUM_CHANNELS-1:0] i_done_req,
    input  done_t [NUM_CHANNELS-1:0] i_done,
    output logic  [NUM_CHANNELS-1:0] o_done_grant,

    // node back to the pool and its class charge
    output logic               o_node_free,
    output logic [ NODE_W-1:0] o_node,
    output logic               o_rel_done,
    output logic [CLASS_W-1:0] o_rel_done_class,

    // cells back to the free list and their class charge
    output logic                                        o_splice_valid,
    output logic [       CELL_W-1:0]                    o_splice_first,
    output logic [       CELL_W-1:0]                    o_splice_tail,
    output logic [FRAME_CELLS_W-1:0]                    o_splice_cells,
    output logic [  NUM_CLASSES-1:0][FRAME_CELLS_W-1:0] o_rel_cells,
    output logic                                        o_cut_clear,
    output logic [       PORT_W-1:0]                    o_cut_clear_port,
    output logic [       CELL_W-1:0]                    o_cut_clear_frame
);

  localparam int unsigned REF_BITS = $bits(ref_t);
  localparam int unsigned FREE_BITS = $bits(free_t);
  localparam int unsigned SET_BITS = CELL_W + REF_BITS;
  localparam int unsigned CHAIN_BITS = $bits(chain_t);

  // --------------------------------------------------------------------------
  // Frame close and written flags
  // --------------------------------------------------------------------------
  logic                 close_found;
  logic [NUM_PORTS-1:0] close_onehot;
  logic [   PORT_W-1:0] close_index;
  logic [NUM_CELLS-1:0] written_r;
  logic                 closed_r;
  logic [   CELL_W-1:0] closed_frame_r;
  logic [   CELL_W-1:0] close_pick;

  rbt_buf_arb #(
      .N(NUM_PORTS)
  ) u_close_arb (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (i_close_req),
      .i_urgent('0),
      .i_first ('0),
      .i_accept(1'b1),
      .o_valid (close_found),
      .o_grant (close_onehot),
      .o_index (close_index)
  );

  assign o_close_grant = close_onehot;

  // The registered frame is picked by the one-hot grant, which is ready
  // before its index.
  always_comb begin
    close_pick = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      close_pick = close_pick | (close_onehot[p] ? i_close_frame[p] : '0);
    end
  end

  // The flag is set one cycle after the grant, from registers, because its
  // decoder spans every cell. The chain RAM is written at the grant, so a
  // written frame always finds its chain.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closed_r       <= 1'b0;
      closed_frame_r <= '0;
      written_r      <= '0;
    end else begin
      closed_r       <= close_found;
      closed_frame_r <= close_pick;
      if (i_alloc) begin
        written_r[i_alloc_cell] <= 1'b0;
      end
      if (closed_r) begin
        written_r[closed_frame_r] <= 1'b1;
      end
    end
  end

  assign o_written = written_r;

  // --------------------------------------------------------------------------
  // Done tokens
  // --------------------------------------------------------------------------
  logic                     set_full;
  logic                     set_empty;
  logic                     set_pop;
  logic  [    SET_BITS-1:0] set_head;
  logic                     wb_r;
  logic                     done_take;
  logic                     done_found;
  logic  [NUM_CHANNELS-1:0] done_onehot;
  logic  [   CHANNEL_W-1:0] done_index;
  logic                     dec_r;
  done_t                    dec_item_r;

  // A granted token is registered before it reads the count, and the
  // decrement writes back in the cycle after the read. A new grant waits
  // until the registered one has read, so no read meets an older write of
  // the same word on one edge.
  assign done_take = !dec_r && set_empty;

  rbt_buf_arb #(
      .N(NUM_CHANNELS)
  ) u_done_arb (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (i_done_req),
      .i_urgent('0),
      .i_first ('0),
      .i_accept(done_take),
      .o_valid (done_found),
      .o_grant (done_onehot),
      .o_index (done_index)
  );

  assign o_done_grant = done_take ? done_onehot : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_r <= 1'b0;
    end else begin
      dec_r <= done_take && done_found;
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_take) begin
      dec_item_r <= i_done[done_index];
    end
  end

  assign o_node_free      = dec_r;
  assign o_node           = dec_item_r.node;
  assign o_rel_done       = dec_r;
  assign o_rel_done_class = dec_item_r.tclass;

  // --------------------------------------------------------------------------
  // Reference counts
  // --------------------------------------------------------------------------
  // Fill counts and flags not needed here are left open.
  // verilator lint_off PINCONNECTEMPTY
  rbt_fifo #(
      .DEPTH(SET_DEPTH),
      .WIDTH(SET_BITS)
  ) u_sets (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_ref_set),
      .i_data ({i_ref_frame, i_ref}),
      .o_full (set_full),
      .i_pop  (set_pop),
      .o_data (set_head),
      .o_empty(set_empty),
      .o_count()
  );
  // verilator lint_on PINCONNECTEMPTY

  logic              ref_we;
  logic [CELL_W-1:0] ref_waddr;
  ref_t              ref_wdata;
  ref_t              ref_rdata;
  logic [CELL_W-1:0] wb_frame_r;
  ref_t              wb_value;
  logic              zero_push;

  assign set_pop  = !wb_r && !set_empty;
  assign wb_value = '{count: ref_rdata.count - 1'b1, info: ref_rdata.info};

  always_comb begin
    if (wb_r) begin
      ref_we    = 1'b1;
      ref_waddr = wb_frame_r;
      ref_wdata = wb_value;
    end else begin
      ref_we    = set_pop;
      ref_waddr = set_head[SET_BITS-1-:CELL_W];
      ref_wdata = ref_t'(set_head[REF_BITS-1:0]);
    end
  end

  rbt_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(REF_BITS)
  ) u_refs (
      .i_clk    (i_clk),
      .i_wr_en  (ref_we),
      .i_wr_addr(ref_waddr),
      .i_wr_data(ref_wdata),
      .i_rd_en  (dec_r),
      .i_rd_addr(dec_item_r.frame),
      .o_rd_data(ref_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_r <= 1'b0;
    end else begin
      wb_r <= dec_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dec_r) begin
      wb_frame_r <= dec_item_r.frame;
    end
  end

  assign zero_push = wb_r && (ref_rdata.count == COPIES_W'(1));

  // --------------------------------------------------------------------------
  // Frames to release
  // --------------------------------------------------------------------------
  logic                 zero_full;
  logic                 zero_empty;
  logic                 zero_pop;
  logic [FREE_BITS-1:0] zero_head;
  logic                 drop_full;
  logic                 drop_empty;
  logic                 drop_pop;
  logic [FREE_BITS-1:0] drop_head;

  // Fill counts and flags not needed here are left open.
  // verilator lint_off PINCONNECTEMPTY
  rbt_fifo #(
      .DEPTH(FREE_DEPTH),
      .WIDTH(FREE_BITS)
  ) u_zero (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (zero_push),
      .i_data ({wb_frame_r, ref_rdata.info}),
      .o_full (zero_full),
      .i_pop  (zero_pop),
      .o_data (zero_head),
      .o_empty(zero_empty),
      .o_count()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Fill counts and flags not needed here are left open.
  // verilator lint_off PINCONNECTEMPTY
  rbt_fifo #(
      .DEPTH(FREE_DEPTH),
      .WIDTH(FREE_BITS)
  ) u_drop (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_drop_valid),
      .i_data (i_drop),
      .o_full (drop_full),
      .i_pop  (drop_pop),
      .o_data (drop_head),
      .o_empty(drop_empty),
      .o_count()
  );
  // verilator lint_on PINCONNECTEMPTY

  // A chain is released only once its writer has closed it.
  free_t                   zero_item;
  free_t                   drop_item;
  free_t                   pick_item;
  logic                    pick;
  logic                    zero_ready;
  logic                    drop_ready;
  logic                    zero_check_r;
  logic                    drop_check_r;
  logic                    zero_pop_r;
  logic                    drop_pop_r;
  logic                    fr_valid_r;
  free_t                   fr_item_r;
  chain_t                  chain_rdata;
  logic   [CHAIN_BITS-1:0] chain_bits;

  assign zero_item = free_t'(zero_head);
  assign drop_item = free_t'(drop_head);
  // The written flag of each FIFO head is looked up one cycle ahead. The
  // result is stale only after a pop, because a head leaves only by a pop
  // and its flag never falls while it waits.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_check_r <= 1'b0;
      drop_check_r <= 1'b0;
      zero_pop_r   <= 1'b0;
      drop_pop_r   <= 1'b0;
    end else begin
      zero_check_r <= !zero_empty && written_r[zero_item.frame];
      drop_check_r <= !drop_empty && written_r[drop_item.frame];
      zero_pop_r   <= zero_pop;
      drop_pop_r   <= drop_pop;
    end
  end

  assign zero_ready = zero_check_r && !zero_pop_r;
  assign drop_ready = drop_check_r && !drop_pop_r;
  assign zero_pop   = zero_ready;
  assign drop_pop   = drop_ready && !zero_ready;
  assign pick       = zero_pop || drop_pop;
  assign pick_item  = zero_ready ? zero_item : drop_item;

  rbt_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(CHAIN_BITS)
  ) u_chain (
      .i_clk    (i_clk),
      .i_wr_en  (close_found),
      .i_wr_addr(i_close_frame[close_index]),
      .i_wr_data(i_close_chain[close_index]),
      .i_rd_en  (pick),
      .i_rd_addr(pick_item.frame),
      .o_rd_data(chain_bits)
  );

  assign chain_rdata = chain_t'(chain_bits);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fr_valid_r <= 1'b0;
    end else begin
      fr_valid_r <= pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick) begin
      fr_item_r <= pick_item;
    end
  end

  assign o_splice_valid = fr_valid_r;
  assign o_splice_first = fr_item_r.frame;
  assign o_splice_tail  = chain_rdata.tail;
  assign o_splice_cells = chain_rdata.cells;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      o_rel_cells[c] = (fr_valid_r && fr_item_r.info.charge[c]) ? fr_item_r.info.cells : '0;
    end
  end

  assign o_cut_clear       = fr_valid_r && fr_item_r.info.cut;
  assign o_cut_clear_port  = fr_item_r.info.port;
  assign o_cut_clear_frame = fr_item_r.frame;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_set_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ref_set |-> !set_full);
  a_zero_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) zero_push |-> !zero_full);
  a_drop_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drop_valid |-> !drop_full);
  a_ref_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_r |-> (ref_rdata.count != '0));
  a_close_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) closed_r |-> !written_r[closed_frame_r]);
  a_ready_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick |-> written_r[pick_item.frame]);
  a_set_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ref_set |-> (i_ref.count != '0));

  // Reference counts. A count is mirrored from its set and takes one off at
  // each write-back, so the stored count must match the mirror, and a frame
  // reaches zero exactly once between its set and its next set.
  logic [NUM_CELLS-1:0]               counted_r;
  logic [NUM_CELLS-1:0][COPIES_W-1:0] mirror_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counted_r <= '0;
    end else begin
      if (wb_r) begin
        mirror_r[wb_frame_r] <= mirror_r[wb_frame_r] - 1'b1;
        if (zero_push) begin
          counted_r[wb_frame_r] <= 1'b0;
        end
      end
      if (i_ref_set) begin
        counted_r[i_ref_frame] <= 1'b1;
        mirror_r[i_ref_frame]  <= i_ref.count;
      end
    end
  end

  a_set_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ref_set |-> !counted_r[i_ref_frame]);
  a_count_mirror :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     wb_r |-> counted_r[wb_frame_r] && (ref_rdata.count == mirror_r[wb_frame_r]));
  a_zero_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     wb_r |-> (zero_push == (mirror_r[wb_frame_r] == COPIES_W'(1))));
`endif

endmodule
