// ============================================================================
// rbt_frer_count.sv : recovery counters per function
// ============================================================================
module rbt_frer_count
  import rbt_pkg::*;
  import rbt_frer_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // read, one cycle ahead of the update
    input logic                 i_rd_en,
    input logic [FRER_FN_W-1:0] i_rd_fn,

    // update
    input  logic                       i_upd_valid,
    input  logic       [FRER_FN_W-1:0] i_upd_fn,
    input  rcv_inc_t                   i_inc,
    output rcv_count_t                 o_value,

    // initialization sweep
    input logic                 i_clear,
    input logic [FRER_FN_W-1:0] i_clear_fn
);

  localparam int unsigned FIELDS = 7;

  rcv_count_t                 ram_data;
  rcv_count_t                 current;
  rcv_count_t                 updated;
  logic       [          5:0] steps;
  logic       [          5:0] lost_count;
  logic                       by_count;
  logic                       wr_en;
  logic       [FRER_FN_W-1:0] wr_fn;
  rcv_count_t                 wr_data;
  rcv_count_t                 fwd_data_r;
  (* keep *)rcv_count_t                 sum_fwd;
  (* keep *)rcv_count_t                 sum_ram;

  rbt_ram_1r1w #(
      .DEPTH(NUM_FRER_FN),
      .WIDTH(RCV_COUNT_W)
  ) u_counters (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_fn),
      .i_wr_data(wr_data),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_fn),
      .o_rd_data(ram_data)
  );

  // --------------------------------------------------------------------------
  // Update with bypass
  // --------------------------------------------------------------------------
  // As for the generation counters, the write one ahead lands on the edge of
  // this read and comes from the registered copy. The forwarding select is
  // found when the write is given, and kept once per counter to cut its load.
  (* keep *) logic [FIELDS-1:0] fwd_sel_r;

  // Both candidates are counted before the forwarding select, so the select
  // ends the path instead of starting the adders. The two sums are kept
  // apart, because a shared adder behind the select missed the clock.
  // one-bit steps in the order passed, discarded, out_of_ord, rogue,
  // tagless, resets
  function automatic logic [5:0] popcount(input logic [MAX_HISTORY-1:0] bits);
    logic [5:0] n;
    n = '0;
    for (int i = 0; i < MAX_HISTORY; i++) begin
      n = n + 6'(bits[i]);
    end
    return n;
  endfunction

  // LOST of an event grows by a count of at most 31, which is added to the
  // low six bits while the increment of the rest is formed beside the count.
  localparam int unsigned SEEN_W = 6;

  function automatic rcv_count_t add_inc(input rcv_count_t value, input logic [5:0] step,
                                         input logic [SEQ_W-1:0] lost, input logic counted,
                                         input logic [SEEN_W-1:0] count);
    logic       [        SEEN_W:0] low;
    logic       [CNT_W-SEEN_W-1:0] high;
    rcv_count_t                    sum;
    sum            = value;
    sum.passed     = value.passed + CNT_W'(step[5]);
    sum.discarded  = value.discarded + CNT_W'(step[4]);
    sum.out_of_ord = value.out_of_ord + CNT_W'(step[3]);
    sum.rogue      = value.rogue + CNT_W'(step[2]);
    low            = {1'b0, value.lost[SEEN_W-1:0]} + (SEEN_W + 1)'(count);
    high           = value.lost[CNT_W-1:SEEN_W] + (CNT_W - SEEN_W)'(low[SEEN_W]);
    sum.lost       = counted ? {high, low[SEEN_W-1:0]} : value.lost + CNT_W'(lost);
    sum.tagless    = value.tagless + CNT_W'(step[1]);
    sum.resets     = value.resets + CNT_W'(step[0]);
    return sum;
  endfunction

  function automatic rcv_count_t pick(input logic [FIELDS-1:0] sel, input rcv_count_t fwd,
                                      input rcv_count_t ram);
    rcv_count_t value;
    value.passed     = sel[0] ? fwd.passed : ram.passed;
    value.discarded  = sel[1] ? fwd.discarded : ram.discarded;
    value.out_of_ord = sel[2] ? fwd.out_of_ord : ram.out_of_ord;
    value.rogue      = sel[3] ? fwd.rogue : ram.rogue;
    value.lost       = sel[4] ? fwd.lost : ram.lost;
    value.tagless    = sel[5] ? fwd.tagless : ram.tagless;
    value.resets     = sel[6] ? fwd.resets : ram.resets;
    return value;
  endfunction

  always_comb begin
    // A release gives up lost, an event the count of lost_bits, never both.
    lost_count = popcount(i_inc.lost_bits);
    by_count = (i_inc.lost_bits != '0);
    steps = {
      i_inc.passed, i_inc.discarded, i_inc.out_of_ord, i_inc.rogue, i_inc.tagless, i_inc.resets
    };
    current = pick(fwd_sel_r, fwd_data_r, ram_data);
    sum_fwd = add_inc(fwd_data_r, steps, i_inc.lost, by_count, lost_count);
    sum_ram = add_inc(ram_data, steps, i_inc.lost, by_count, lost_count);
    updated = pick(fwd_sel_r, sum_fwd, sum_ram);
    wr_en = i_clear | i_upd_valid;
    wr_fn = i_clear ? i_clear_fn : i_upd_fn;
    wr_data = i_clear ? '0 : updated;
  end

  assign o_value = current;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_sel_r  <= '0;
      fwd_data_r <= '0;
    end else begin
      fwd_sel_r  <= {FIELDS{wr_en && (wr_fn == i_rd_fn)}};
      fwd_data_r <= wr_data;
    end
  end

`ifndef SYNTHESIS
  a_lost_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_valid |-> (i_inc.lost == '0) || (i_inc.lost_bits == '0));
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_clear && i_upd_valid));
`endif

endmodule
