// ============================================================================
// fv_fifo.sv : FIFO order, occupancy and flags
// ============================================================================
module fv_fifo #(
    parameter int unsigned DEPTH = 3,
    parameter int unsigned WIDTH = 4,
    parameter int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_push,
    input logic [WIDTH-1:0] i_data,
    input logic             i_pop,
    input logic             i_pick
);

  logic             full;
  logic [WIDTH-1:0] data;
  logic             empty;
  logic [CNT_W-1:0] count;

  rbt_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_data (i_data),
      .o_full (full),
      .i_pop  (i_pop),
      .o_data (data),
      .o_empty(empty),
      .o_count(count)
  );

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  logic started = 1'b0;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!i_rst_n);
    assume (!full || !i_push || i_pop);
    assume (!empty || !i_pop);
  end

  // --------------------------------------------------------------------------
  // Reference count and two tracked words
  // --------------------------------------------------------------------------
  // The solver picks any push as the first tracked word and any later push
  // as the second. Each one counts the words ahead of it down to the head.
  logic [CNT_W-1:0] ref_count_r;
  logic             first_valid_r;
  logic             first_taken_r;
  logic [CNT_W-1:0] first_ahead_r;
  logic [WIDTH-1:0] first_data_r;
  logic             second_valid_r;
  logic             second_taken_r;
  logic [CNT_W-1:0] second_ahead_r;
  logic [WIDTH-1:0] second_data_r;
  logic [CNT_W-1:0] ahead_new;
  logic             take_first;
  logic             take_second;

  assign ahead_new   = ref_count_r - CNT_W'(i_pop);
  assign take_first  = i_push && i_pick && !first_taken_r;
  assign take_second = i_push && i_pick && first_taken_r && !second_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_count_r    <= '0;
      first_valid_r  <= 1'b0;
      first_taken_r  <= 1'b0;
      first_ahead_r  <= '0;
      second_valid_r <= 1'b0;
      second_taken_r <= 1'b0;
      second_ahead_r <= '0;
    end else begin
      ref_count_r <= ref_count_r + CNT_W'(i_push) - CNT_W'(i_pop);

      if (take_first) begin
        first_valid_r <= 1'b1;
        first_taken_r <= 1'b1;
        first_ahead_r <= ahead_new;
        first_data_r  <= i_data;
      end else if (first_valid_r && i_pop) begin
        first_valid_r <= (first_ahead_r != '0);
        first_ahead_r <= first_ahead_r - 1'b1;
      end

      if (take_second) begin
        second_valid_r <= 1'b1;
        second_taken_r <= 1'b1;
        second_ahead_r <= ahead_new;
        second_data_r  <= i_data;
      end else if (second_valid_r && i_pop) begin
        second_valid_r <= (second_ahead_r != '0);
        second_ahead_r <= second_ahead_r - 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  function automatic logic [PTR_W-1:0] slot(input logic [PTR_W-1:0] base,
                                            input logic [CNT_W-1:0] offset);
    return PTR_W'((32'(base) + 32'(offset)) % DEPTH);
  endfunction

  always_comb begin
    if (started && i_rst_n) begin
      // occupancy and flags
      assert (32'(ref_count_r) <= DEPTH);
      assert (count == ref_count_r);
      assert (empty == (ref_count_r == '0));
      assert (full == (32'(ref_count_r) == DEPTH));

      // order: each tracked word leaves at its turn with its data
      if (first_valid_r && first_ahead_r == '0) assert (data == first_data_r);
      if (second_valid_r && second_ahead_r == '0) assert (data == second_data_r);
      if (first_valid_r) assert (first_ahead_r < ref_count_r);
      if (second_valid_r) assert (second_ahead_r < ref_count_r);
      if (first_valid_r && second_valid_r) assert (first_ahead_r < second_ahead_r);

      // inductive strengthening
      assert (!first_valid_r || first_taken_r);
      assert (!second_taken_r || first_taken_r);
      assert (!second_valid_r || second_taken_r);
      assert (!first_valid_r || !second_taken_r || second_valid_r);
      assert (32'(u_dut.rd_ptr_r) < DEPTH);
      assert (u_dut.wr_ptr_r == slot(u_dut.rd_ptr_r, ref_count_r));
      if (first_valid_r) assert (u_dut.mem_r[slot(u_dut.rd_ptr_r, first_ahead_r)] == first_data_r);
      if (second_valid_r)
        assert (u_dut.mem_r[slot(u_dut.rd_ptr_r, second_ahead_r)] == second_data_r);
    end
  end

endmodule
