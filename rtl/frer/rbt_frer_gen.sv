// ============================================================================
// rbt_frer_gen.sv : sequence generation counters
// ============================================================================
module rbt_frer_gen
  import rbt_pkg::*;
  import rbt_frer_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // read, one cycle ahead of the value
    input logic                 i_rd_en,
    input logic [FRER_FN_W-1:0] i_rd_fn,

    // value for the operation one cycle after the read
    input  logic [FRER_FN_W-1:0] i_cur_fn,
    output logic [    SEQ_W-1:0] o_value,

    // update one cycle after the value: take a number, or load one
    input logic                 i_upd_valid,
    input logic [FRER_FN_W-1:0] i_upd_fn,
    input logic [    SEQ_W-1:0] i_upd_value,
    input logic                 i_take,
    input logic                 i_load,
    input logic [    SEQ_W-1:0] i_load_value,

    // initialization sweep
    input logic                 i_clear,
    input logic [FRER_FN_W-1:0] i_clear_fn
);

  logic [    SEQ_W-1:0] ram_data;
  logic                 wr_en;
  logic [FRER_FN_W-1:0] wr_fn;
  logic [    SEQ_W-1:0] wr_data;
  logic                 fwd_valid_r;
  logic [FRER_FN_W-1:0] fwd_fn_r;
  logic [    SEQ_W-1:0] fwd_data_r;

  rbt_ram_1r1w #(
      .DEPTH(NUM_FRER_FN),
      .WIDTH(SEQ_W)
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
  // Update
  // --------------------------------------------------------------------------
  always_comb begin
    wr_en = i_clear | (i_upd_valid & (i_take | i_load));
    wr_fn = i_clear ? i_clear_fn : i_upd_fn;
    if (i_clear) begin
      wr_data = '0;
    end else if (i_load) begin
      wr_data = i_load_value;
    end else begin
      wr_data = i_upd_value + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Value with bypass
  // --------------------------------------------------------------------------
  // The read misses the update of the operation one ahead, which is written
  // now, and that of the operation two ahead, written on the edge of the read.
  always_comb begin
    if (wr_en && (wr_fn == i_cur_fn)) begin
      o_value = wr_data;
    end else if (fwd_valid_r && (fwd_fn_r == i_cur_fn)) begin
      o_value = fwd_data_r;
    end else begin
      o_value = ram_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_valid_r <= 1'b0;
      fwd_fn_r    <= '0;
      fwd_data_r  <= '0;
    end else begin
      fwd_valid_r <= wr_en;
      fwd_fn_r    <= wr_fn;
      fwd_data_r  <= wr_data;
    end
  end

`ifndef SYNTHESIS
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_clear && i_upd_valid));
  a_take_or_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_upd_valid && i_take && i_load));
`endif

endmodule
