// ============================================================================
// fv_buf_cells.sv : buffer cell ownership through allocation and release
// ============================================================================
// Two writers build frames from the cells they are given and release each
// whole frame as one chain. The cells they hold are marked, so that a cell
// handed out while held is seen, and counted per frame against the free count.
module fv_buf_cells
  import rbt_pkg::*;
  import rbt_buf_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_first_take,
    input logic              i_first_slot,
    input logic [       1:0] i_next_req,
    input logic              i_splice_valid,
    input logic              i_splice_slot,
    input logic              i_look_valid,
    input logic [CELL_W-1:0] i_look_cell
);

  localparam int unsigned SLOTS = 2;

  logic                                 first_avail;
  logic [       CELL_W-1:0]             first_cell;
  logic [    NUM_PORTS-1:0]             next_req;
  logic [    NUM_PORTS-1:0][CELL_W-1:0] next_prev;
  logic [    NUM_PORTS-1:0]             next_grant;
  logic [       CELL_W-1:0]             next_cell;
  logic [       CELL_W-1:0]             splice_first;
  logic [       CELL_W-1:0]             splice_tail;
  logic [FRAME_CELLS_W-1:0]             splice_cells;
  logic                                 look_grant;
  logic [       CELL_W-1:0]             look_next;
  logic [   CELL_CNT_W-1:0]             free_cells;

  rbt_buf_cells u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_first_avail (first_avail),
      .i_first_take  (i_first_take),
      .o_first_cell  (first_cell),
      .i_next_req    (next_req),
      .i_next_prev   (next_prev),
      .o_next_grant  (next_grant),
      .o_next_cell   (next_cell),
      .i_splice_valid(i_splice_valid),
      .i_splice_first(splice_first),
      .i_splice_tail (splice_tail),
      .i_splice_cells(splice_cells),
      .i_look_valid  (i_look_valid),
      .i_look_cell   (i_look_cell),
      .o_look_grant  (look_grant),
      .o_look_next   (look_next),
      .o_free_cells  (free_cells)
  );

  // --------------------------------------------------------------------------
  // Writers
  // --------------------------------------------------------------------------
  logic                                    started = 1'b0;

  logic [    SLOTS-1:0]                    open_r;
  logic [    SLOTS-1:0][       CELL_W-1:0] head_r;
  logic [    SLOTS-1:0][       CELL_W-1:0] tail_r;
  logic [    SLOTS-1:0][FRAME_CELLS_W-1:0] cells_r;
  logic [    SLOTS-1:0][    NUM_CELLS-1:0] members_r;
  logic [NUM_CELLS-1:0]                    held_r;
  logic [NUM_CELLS-1:0]                    held_nxt;

  always_comb begin
    next_req  = '0;
    next_prev = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      next_req[slot]  = i_next_req[slot];
      next_prev[slot] = tail_r[slot];
    end
    splice_first = head_r[i_splice_slot];
    splice_tail  = tail_r[i_splice_slot];
    splice_cells = cells_r[i_splice_slot];
  end

  always_comb begin
    held_nxt = held_r;
    if (i_splice_valid) held_nxt = held_nxt & ~members_r[i_splice_slot];
    if (i_first_take) held_nxt[first_cell] = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (next_grant[slot]) held_nxt[next_cell] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
    if (!i_rst_n) begin
      open_r    <= '0;
      cells_r   <= '0;
      members_r <= '0;
      held_r    <= '0;
    end else begin
      held_r <= held_nxt;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (i_splice_valid && i_splice_slot == 1'(slot)) begin
          open_r[slot]    <= 1'b0;
          cells_r[slot]   <= '0;
          members_r[slot] <= '0;
        end else if (i_first_take && i_first_slot == 1'(slot)) begin
          open_r[slot]                <= 1'b1;
          head_r[slot]                <= first_cell;
          tail_r[slot]                <= first_cell;
          cells_r[slot]               <= FRAME_CELLS_W'(1);
          members_r[slot]             <= '0;
          members_r[slot][first_cell] <= 1'b1;
        end else if (next_grant[slot]) begin
          tail_r[slot]               <= next_cell;
          cells_r[slot]              <= cells_r[slot] + 1'b1;
          members_r[slot][next_cell] <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  // A writer opens a frame on an available cell, asks for further cells up
  // to the frame limit, and may release its frame at any time.
  always_comb begin
    if (!started) assume (!i_rst_n);
    assume (!i_first_take || (first_avail && !open_r[i_first_slot]));
    assume (!i_splice_valid || open_r[i_splice_slot]);
    assume (!(i_first_take && i_splice_valid && i_first_slot == i_splice_slot));
    for (int slot = 0; slot < SLOTS; slot++) begin
      assume (!i_next_req[slot] || (open_r[slot] && 32'(cells_r[slot]) < MAX_FRAME_CELLS));
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // Held cells are counted per frame rather than over the whole bitmap,
  // because a population count turns the proof into a pigeonhole problem.
  int unsigned held_count;
  int unsigned free_parts;

  assign held_count = 32'(cells_r[0]) + 32'(cells_r[1]);
  assign free_parts = NUM_CELLS - 32'(u_dut.fresh_r) + 32'(u_dut.listed_r) + 32'(u_dut.pf_count);

  always_comb begin
    if (started && i_rst_n) begin
`ifdef OWNERSHIP
      // a cell is handed out only while no writer holds it
      if (i_first_take) assert (!held_r[first_cell]);
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (next_grant[slot]) assert (!held_r[next_cell]);
      end
`else
      // one grant at a time, only to a requester
      assert ((next_grant & ~next_req) == '0);
      assert ((next_grant & (next_grant - 1'b1)) == '0);

      // the prefetch neither overflows nor underflows
      assert (!u_dut.u_prefetch.o_full || !u_dut.pf_push || u_dut.pf_pop);
      assert (!u_dut.pf_empty || !u_dut.pf_pop);

      // held and free cells add up to all cells
      assert (32'(u_dut.in_use_r) == held_count);
      assert (32'(free_cells) + held_count == NUM_CELLS);

      // inductive strengthening
      for (int slot = 0; slot < SLOTS; slot++) begin
        assert (open_r[slot] == (cells_r[slot] != '0));
        assert (32'(cells_r[slot]) <= MAX_FRAME_CELLS);
      end
      assert (32'(u_dut.fresh_r) <= NUM_CELLS);
      assert (free_parts + held_count == NUM_CELLS);
      assert (!u_dut.pop_sent_r || !u_dut.pop_wait_r);
      assert (!(u_dut.pop_sent_r || u_dut.pop_wait_r) || u_dut.listed_r >= CELL_CNT_W'(2));
`endif
    end
  end

endmodule
