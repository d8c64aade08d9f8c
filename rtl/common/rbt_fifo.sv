// ============================================================================
// rbt_fifo.sv : synchronous show-ahead FIFO in flip-flops
// ============================================================================
module rbt_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_full,
    input  logic             i_pop,
    output logic [WIDTH-1:0] o_data,
    output logic             o_empty,
    output logic [CNT_W-1:0] o_count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [CNT_W-1:0] count_r;
  logic [CNT_W-1:0] count_nxt;

  function automatic logic [PTR_W-1:0] advance(input logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Pointers and count
  // --------------------------------------------------------------------------
  always_comb begin
    wr_ptr_nxt = i_push ? advance(wr_ptr_r) : wr_ptr_r;
    rd_ptr_nxt = i_pop ? advance(rd_ptr_r) : rd_ptr_r;
    count_nxt  = count_r + CNT_W'(i_push) - CNT_W'(i_pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // Storage holds data only, so it is not reset. A depth that is not a power
  // of two selects its entries by compare, so that no pointer value can
  // address past the array.
  if (DEPTH == (1 << PTR_W)) begin : g_pow2
    always_ff @(posedge i_clk) begin
      if (i_push) begin
        mem_r[wr_ptr_r] <= i_data;
      end
    end

    assign o_data = mem_r[rd_ptr_r];
  end else begin : g_compare
    always_ff @(posedge i_clk) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (i_push && (wr_ptr_r == PTR_W'(i))) begin
          mem_r[i] <= i_data;
        end
      end
    end

    always_comb begin
      o_data = '0;
      for (int i = 0; i < DEPTH; i++) begin
        o_data = o_data | ({WIDTH{rd_ptr_r == PTR_W'(i)}} & mem_r[i]);
      end
    end
  end

  assign o_empty = (count_r == '0);
  assign o_full  = (32'(count_r) == DEPTH);
  assign o_count = count_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_full |-> !i_push || i_pop);
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_empty |-> !i_pop);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH);
  a_flags_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_empty == (count_r == '0)) && (o_full == (32'(count_r) == DEPTH)));

  // One pushed word at a time is followed to the head, where it must be the
  // word read, so words are never reordered, lost or duplicated.
  logic             track_valid_r;
  logic [CNT_W-1:0] track_ahead_r;
  logic [WIDTH-1:0] track_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_valid_r <= 1'b0;
      track_ahead_r <= '0;
      track_data_r  <= '0;
    end else if (track_valid_r) begin
      if (i_pop) begin
        track_valid_r <= (track_ahead_r != '0);
        track_ahead_r <= track_ahead_r - 1'b1;
      end
    end else if (i_push) begin
      track_valid_r <= 1'b1;
      track_ahead_r <= count_r - CNT_W'(i_pop);
      track_data_r  <= i_data;
    end
  end

  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      track_valid_r && (track_ahead_r == '0) |-> (o_data === track_data_r));
  a_track_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      track_valid_r |-> (track_ahead_r < count_r));
`endif

endmodule
