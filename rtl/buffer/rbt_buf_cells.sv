// ============================================================================
// rbt_buf_cells.sv : cell allocator, free list and link RAM
// ============================================================================
module rbt_buf_cells
  import rbt_pkg::*;
  import rbt_buf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // first cell of an admitted frame
    output logic              o_first_avail,
    input  logic              i_first_take,
    output logic [CELL_W-1:0] o_first_cell,

    // next cell of a frame, linked behind the previous one
    input  logic [NUM_PORTS-1:0]             i_next_req,
    input  logic [NUM_PORTS-1:0][CELL_W-1:0] i_next_prev,
    output logic [NUM_PORTS-1:0]             o_next_grant,
    output logic [   CELL_W-1:0]             o_next_cell,

    // chain of a released frame
    input logic                     i_splice_valid,
    input logic [       CELL_W-1:0] i_splice_first,
    input logic [       CELL_W-1:0] i_splice_tail,
    input logic [FRAME_CELLS_W-1:0] i_splice_cells,

    // link lookups for the readers, answered two cycles after the grant
    input  logic              i_look_valid,
    input  logic [CELL_W-1:0] i_look_cell,
    output logic              o_look_grant,
    output logic [CELL_W-1:0] o_look_next,

    output logic [CELL_CNT_W-1:0] o_free_cells
);

  // A pop gives one cell per three cycles. Sixteen prefetched cells carry a
  // START on every port in eight cycles running with room to spare.
  localparam int unsigned PREFETCH = 16;
  localparam int unsigned PF_CNT_W = 5;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  logic [CELL_CNT_W-1:0] fresh_r;  // cells never used are fresh_r and up
  logic [CELL_CNT_W-1:0] fresh_nxt;
  logic [    CELL_W-1:0] head_r;
  logic [    CELL_W-1:0] head_nxt;
  logic [    CELL_W-1:0] tail_r;
  logic [    CELL_W-1:0] tail_nxt;
  logic [CELL_CNT_W-1:0] listed_r;
  logic [CELL_CNT_W-1:0] listed_nxt;
  logic                  pop_sent_r;
  logic                  pop_wait_r;
  logic [CELL_CNT_W-1:0] in_use_r;

  logic                  pf_push;
  logic [    CELL_W-1:0] pf_data;
  logic                  pf_pop;
  logic [    CELL_W-1:0] pf_head;
  logic                  pf_empty;
  logic [  PF_CNT_W-1:0] pf_count;

  logic                  link_we;
  logic [    CELL_W-1:0] link_waddr;
  logic [    CELL_W-1:0] link_wdata;
  logic                  link_re;
  logic [    CELL_W-1:0] link_raddr;
  logic [    CELL_W-1:0] link_rdata;

  // --------------------------------------------------------------------------
  // Prefetch of free cells
  // --------------------------------------------------------------------------
  // Fill counts and flags not needed here are left open.
  // verilator lint_off PINCONNECTEMPTY
  rbt_fifo #(
      .DEPTH(PREFETCH),
      .WIDTH(CELL_W)
  ) u_prefetch (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (pf_push),
      .i_data (pf_data),
      .o_full (),
      .i_pop  (pf_pop),
      .o_data (pf_head),
      .o_empty(pf_empty),
      .o_count(pf_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign o_first_avail = !pf_empty;
  assign o_first_cell  = pf_head;
  assign o_next_cell   = pf_head;

  logic fresh_left;
  logic refill_dry;

  assign fresh_left = (fresh_r != CELL_CNT_W'(NUM_CELLS));

  // --------------------------------------------------------------------------
  // Writer grants
  // --------------------------------------------------------------------------
  // A splice owns the link write port, so writers wait in that cycle. The
  // last prefetched cell is kept for admission, which cannot wait, unless no
  // further cell can arrive. The hold of the writer's frame then covers it.
  logic                 next_found;
  logic [NUM_PORTS-1:0] next_onehot;
  logic [   PORT_W-1:0] next_index;
  logic                 next_ok;

  assign refill_dry = !fresh_left && (listed_r == '0) && !pop_sent_r && !pop_wait_r;
  assign next_ok    = !pf_empty && ((pf_count >= PF_CNT_W'(2)) || refill_dry)
                    && !i_first_take && !i_splice_valid;

  rbt_buf_arb #(
      .N(NUM_PORTS)
  ) u_next_arb (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (i_next_req),
      .i_urgent('0),
      .i_first ('0),
      .i_accept(next_ok),
      .o_valid (next_found),
      .o_grant (next_onehot),
      .o_index (next_index)
  );

  assign o_next_grant = next_ok ? next_onehot : '0;
  assign pf_pop       = i_first_take || (next_ok && next_found);

  // --------------------------------------------------------------------------
  // Refill and splice
  // --------------------------------------------------------------------------
  // The link RAM registers its inputs, so a pop reads the link of the list
  // head two cycles after the issue, and no other pop starts meanwhile.
  logic pop_issue;

  always_comb begin
    fresh_nxt  = fresh_r;
    head_nxt   = head_r;
    tail_nxt   = tail_r;
    listed_nxt = listed_r;
    pop_issue  = 1'b0;
    pf_push    = 1'b0;
    pf_data    = head_r;

    if (pop_wait_r) begin
      pf_push    = 1'b1;
      pf_data    = head_r;
      head_nxt   = link_rdata;
      listed_nxt = listed_nxt - 1'b1;
    end else if (fresh_left && (32'(pf_count) < PREFETCH - 1)) begin
      pf_push   = 1'b1;
      pf_data   = CELL_W'(fresh_r);
      fresh_nxt = fresh_r + 1'b1;
    end else if (!pop_sent_r && (listed_r >= CELL_CNT_W'(2))
                 && (32'(pf_count) < PREFETCH - 1)) begin
      pop_issue = 1'b1;
    end else if (!pop_sent_r && (listed_r == CELL_CNT_W'(1)) && !i_splice_valid
                 && (32'(pf_count) < PREFETCH - 1)) begin
      pf_push    = 1'b1;
      pf_data    = head_r;
      listed_nxt = '0;
    end

    // Splice the released chain behind the list tail
    if (i_splice_valid) begin
      if (listed_r == '0) begin
        head_nxt = i_splice_first;
      end
      tail_nxt   = i_splice_tail;
      listed_nxt = listed_nxt + CELL_CNT_W'(i_splice_cells);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r    <= '0;
      head_r     <= '0;
      tail_r     <= '0;
      listed_r   <= '0;
      pop_sent_r <= 1'b0;
      pop_wait_r <= 1'b0;
    end else begin
      fresh_r    <= fresh_nxt;
      head_r     <= head_nxt;
      tail_r     <= tail_nxt;
      listed_r   <= listed_nxt;
      pop_sent_r <= pop_issue;
      pop_wait_r <= pop_sent_r;
    end
  end

  // --------------------------------------------------------------------------
  // Link RAM
  // --------------------------------------------------------------------------
  always_comb begin
    link_we    = 1'b0;
    link_waddr = i_next_prev[next_index];
    link_wdata = pf_head;
    if (i_splice_valid) begin
      link_we    = (listed_r != '0);
      link_waddr = tail_r;
      link_wdata = i_splice_first;
    end else if (next_ok && next_found) begin
      link_we = 1'b1;
    end
  end

  assign link_re      = pop_issue || i_look_valid;
  assign link_raddr   = pop_issue ? head_r : i_look_cell;
  assign o_look_grant = i_look_valid && !pop_issue;
  assign o_look_next  = link_rdata;

  rbt_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(CELL_W),
      .STAGE(1'b1)
  ) u_link (
      .i_clk    (i_clk),
      .i_wr_en  (link_we),
      .i_wr_addr(link_waddr),
      .i_wr_data(link_wdata),
      .i_rd_en  (link_re),
      .i_rd_addr(link_raddr),
      .o_rd_data(link_rdata)
  );

  // --------------------------------------------------------------------------
  // Occupancy
  // --------------------------------------------------------------------------
  assign o_free_cells = (CELL_CNT_W'(NUM_CELLS) - fresh_r) + listed_r + CELL_CNT_W'(pf_count);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_use_r <= '0;
    end else begin
      in_use_r <= in_use_r + CELL_CNT_W'(pf_pop)
                - (i_splice_valid ? CELL_CNT_W'(i_splice_cells) : '0);
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_cell_conservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                         32'(o_free_cells) + 32'(in_use_r) == NUM_CELLS);
  a_first_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_first_take |-> !pf_empty);
  a_splice_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                         i_splice_valid |-> (i_splice_cells != '0)
                                         && (32'(i_splice_cells) <= MAX_FRAME_CELLS));
  a_no_overrelease :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                         i_splice_valid |-> (in_use_r >= CELL_CNT_W'(i_splice_cells)));
  a_pop_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_issue |-> !pop_sent_r && !pop_wait_r);
  a_pop_one_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                         pop_issue |-> (listed_r >= CELL_CNT_W'(2)));

  // Cells held by writers and readers. A released chain is walked through a
  // copy of the writer links to find the cells it gives back.
  logic [NUM_CELLS-1:0] held_r;
  logic [   CELL_W-1:0] chain_link_r [NUM_CELLS];
  logic [NUM_CELLS-1:0] released;
  logic [   CELL_W-1:0] chain_last;
  logic                 release_held;

  always_comb begin
    logic [CELL_W-1:0] walk;
    walk         = i_splice_first;
    chain_last   = i_splice_first;
    released     = '0;
    release_held = 1'b1;
    for (int step = 0; step < MAX_FRAME_CELLS; step++) begin
      if (step < 32'(i_splice_cells)) begin
        release_held   = release_held && held_r[walk] && !released[walk];
        released[walk] = 1'b1;
        chain_last     = walk;
        walk           = chain_link_r[walk];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= (held_r & ~(i_splice_valid ? released : '0))
              | (pf_pop ? (NUM_CELLS'(1) << pf_head) : '0);
    end
    if (next_ok && next_found) begin
      chain_link_r[i_next_prev[next_index]] <= pf_head;
    end
  end

  a_cell_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pf_pop |-> !held_r[pf_head]);
  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                         i_splice_valid |-> release_held
                                         && (chain_last == i_splice_tail));
  a_held_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(held_r) == 32'(in_use_r));
`endif

endmodule
