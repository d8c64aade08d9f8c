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

  // LOST changes by at most a sequence number span, so its change is
  // summed narrow and sign-extended before the wide add.
  localparam int unsigned LOST_ADD_W = SEQ_W + 2;
  localparam int unsigned FIELDS = 7;

  rcv_count_t                  ram_data;
  rcv_count_t                  current;
  rcv_count_t                  updated;
  logic       [           5:0] seen;
  logic       [LOST_ADD_W-1:0] lost_add;
  logic                        wr_en;
  logic       [ FRER_FN_W-1:0] wr_fn;
  rcv_count_t                  wr_data;
  rcv_count_t                  fwd_data_r;

  function automatic logic [5:0] popcount(input logic [MAX_HISTORY-1:0] bits);
    logic [5:0] n;
    n = '0;
    for (int i = 0; i < MAX_HISTORY; i++) begin
      n = n + 6'(bits[i]);
    end
    return n;
  endfunction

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

  rcv_count_t fwd_pick;
  assign fwd_pick = '{
          passed: fwd_sel_r[0] ? fwd_data_r.passed : ram_data.passed,
          discarded: fwd_sel_r[1] ? fwd_data_r.discarded : ram_data.discarded,
          out_of_ord: fwd_sel_r[2] ? fwd_data_r.out_of_ord : ram_data.out_of_ord,
          rogue: fwd_sel_r[3] ? fwd_data_r.rogue : ram_data.rogue,
          lost: fwd_sel_r[4] ? fwd_data_r.lost : ram_data.lost,
          tagless: fwd_sel_r[5] ? fwd_data_r.tagless : ram_data.tagless,
          resets: fwd_sel_r[6] ? fwd_data_r.resets : ram_data.resets
      };

  always_comb begin
    current = fwd_pick;
    seen = popcount(i_inc.lost_seen);
    lost_add = LOST_ADD_W'(i_inc.lost_fixed) + LOST_ADD_W'(i_inc.lost_shift) - LOST_ADD_W'(seen);
    updated = current;
    updated.passed = current.passed + CNT_W'(i_inc.passed);
    updated.discarded = current.discarded + CNT_W'(i_inc.discarded);
    updated.out_of_ord = current.out_of_ord + CNT_W'(i_inc.out_of_ord);
    updated.rogue = current.rogue + CNT_W'(i_inc.rogue);
    updated.lost = current.lost + CNT_W'($signed(lost_add));
    updated.tagless = current.tagless + CNT_W'(i_inc.tagless);
    updated.resets = current.resets + CNT_W'(i_inc.resets);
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
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_clear && i_upd_valid));
  a_lost_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_valid |-> (32'(seen) <= 32'(i_inc.lost_shift)) || (i_inc.lost_shift == '0));
`endif

endmodule
