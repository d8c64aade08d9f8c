// ============================================================================
// rbt_frer_sel.sv : per-handle function selection table
// ============================================================================
module rbt_frer_sel
  import rbt_pkg::*;
  import rbt_frer_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // pipeline read, data one cycle later
    input  logic                i_rd_en,
    input  logic [HANDLE_W-1:0] i_rd_handle,
    output sel_t                o_rd_data,

    // register and sweep writes
    input logic                i_wr_en,
    input logic [HANDLE_W-1:0] i_wr_handle,
    input sel_t                i_wr_data,

    // recovery lookup for the cut-through decision
    input  logic                i_sel_valid,
    input  logic [HANDLE_W-1:0] i_sel_handle,
    output logic                o_sel_recovery
);

  logic [NUM_STREAMS-1:0] rcv_used_r;
  logic                   sel_recovery_r;

  // --------------------------------------------------------------------------
  // Table
  // --------------------------------------------------------------------------
  rbt_ram_1r1w #(
      .DEPTH(NUM_STREAMS),
      .WIDTH(SEL_W)
  ) u_table (
      .i_clk    (i_clk),
      .i_wr_en  (i_wr_en),
      .i_wr_addr(i_wr_handle),
      .i_wr_data(i_wr_data),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_handle),
      .o_rd_data(o_rd_data)
  );

  // --------------------------------------------------------------------------
  // Recovery flags in flip-flops, so the lookup never waits for the RAM port
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rcv_used_r     <= '0;
      sel_recovery_r <= 1'b0;
    end else begin
      if (i_wr_en) begin
        rcv_used_r[i_wr_handle] <= i_wr_data.rcv_used;
      end
      sel_recovery_r <= i_sel_valid & rcv_used_r[i_sel_handle];
    end
  end

  assign o_sel_recovery = sel_recovery_r;

`ifndef SYNTHESIS
  a_lookup_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sel_valid |-> !$isunknown(
      i_sel_handle
  ));
  a_answer_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(i_sel_valid) |-> !sel_recovery_r);
  a_write_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> !$isunknown(i_wr_handle));
`endif

endmodule
