// ============================================================================
// rbt_buf_look.sv : reader lookup selects and answer routing
// ============================================================================
module rbt_buf_look
  import rbt_pkg::*;
  import rbt_buf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // descriptor read of a release
    input logic              i_rel_rd_valid,
    input logic [CELL_W-1:0] i_rel_rd_frame,

    // descriptor lookups of the readers and their arbiter
    input  logic [NUM_CHANNELS-1:0][CELL_W-1:0] i_desc_frame,
    output logic                                o_desc_take,
    input  logic                                i_desc_found,
    input  logic [NUM_CHANNELS-1:0]             i_desc_onehot,
    input  logic [   CHANNEL_W-1:0]             i_desc_index,
    output logic [NUM_CHANNELS-1:0]             o_desc_grant,

    // descriptor RAM read
    output logic              o_desc_re,
    output logic [CELL_W-1:0] o_desc_raddr,

    // descriptor answers
    input  logic [   NUM_CELLS-1:0] i_written,
    output logic [NUM_CHANNELS-1:0] o_desc_valid,
    output logic                    o_desc_written,

    // link lookups of the readers and their arbiter
    input  logic [NUM_CHANNELS-1:0][CELL_W-1:0] i_link_cell,
    input  logic                                i_link_take,
    input  logic [NUM_CHANNELS-1:0]             i_link_onehot,
    input  logic [   CHANNEL_W-1:0]             i_link_index,
    output logic [NUM_CHANNELS-1:0]             o_link_grant,
    output logic [      CELL_W-1:0]             o_look_cell,
    output logic [NUM_CHANNELS-1:0]             o_link_valid,

    // line returns of the data store
    input  logic                    i_ret_valid,
    input  logic [   CHANNEL_W-1:0] i_ret_chan,
    output logic [NUM_CHANNELS-1:0] o_ret_valid
);

  // The written flags of a row of 32 cells are taken in the grant cycle and
  // the bit picked a cycle later, which keeps the full 2,048-way select off
  // the grant path.
  localparam int unsigned WRITTEN_ROW = 32;
  localparam int unsigned WRITTEN_SEL_W = $clog2(WRITTEN_ROW);

  logic                                                dlook_take;
  logic [       CELL_W-1:0]                            dlook_frame;
  logic                                                dlook_sent_r;
  logic [    CHANNEL_W-1:0]                            dlook_sent_chan_r;
  logic                                                dlook_valid_r;
  logic [    CHANNEL_W-1:0]                            dlook_chan_r;
  logic                                                dlook_written_r;
  logic [  WRITTEN_ROW-1:0]                            dlook_sent_row_r;
  logic [WRITTEN_SEL_W-1:0]                            dlook_sent_sel_r;
  logic [  WRITTEN_ROW-1:0][NUM_CELLS/WRITTEN_ROW-1:0] written_rows;

  logic                                                look_sent_r;
  logic [    CHANNEL_W-1:0]                            look_sent_chan_r;
  logic                                                look_valid_r;
  logic [    CHANNEL_W-1:0]                            look_chan_r;

  // --------------------------------------------------------------------------
  // Descriptor lookups
  // --------------------------------------------------------------------------
  // The RAM registers its inputs per macro row. A release gives its read one
  // cycle before its event, so the word is there in the second enqueue stage
  // as with an unstaged read. Reader lookups take the cycles without one and
  // get their answer two cycles after the grant.
  assign dlook_take   = !i_rel_rd_valid;
  assign o_desc_take  = dlook_take;
  assign o_desc_grant = dlook_take ? i_desc_onehot : '0;

  always_comb begin
    dlook_frame = '0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      dlook_frame = dlook_frame | (i_desc_onehot[ch] ? i_desc_frame[ch] : '0);
    end
  end

  assign o_desc_re    = i_rel_rd_valid || (dlook_take && i_desc_found);
  assign o_desc_raddr = i_rel_rd_valid ? i_rel_rd_frame : dlook_frame;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dlook_sent_r  <= 1'b0;
      dlook_valid_r <= 1'b0;
    end else begin
      dlook_sent_r  <= dlook_take && i_desc_found;
      dlook_valid_r <= dlook_sent_r;
    end
  end

  // written flags, travelling with the word
  for (genvar b = 0; b < WRITTEN_ROW; b++) begin : g_written_rows
    for (genvar r = 0; r < NUM_CELLS / WRITTEN_ROW; r++) begin : g_cell
      assign written_rows[b][r] = i_written[r*WRITTEN_ROW+b];
    end
  end

  always_ff @(posedge i_clk) begin
    dlook_sent_chan_r <= i_desc_index;
    for (int b = 0; b < WRITTEN_ROW; b++) begin
      dlook_sent_row_r[b] <= written_rows[b][dlook_frame[CELL_W-1:WRITTEN_SEL_W]];
    end
    dlook_sent_sel_r <= dlook_frame[WRITTEN_SEL_W-1:0];
    dlook_chan_r     <= dlook_sent_chan_r;
    dlook_written_r  <= dlook_sent_row_r[dlook_sent_sel_r];
  end

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_desc_valid
    assign o_desc_valid[ch] = dlook_valid_r && (dlook_chan_r == CHANNEL_W'(ch));
  end

  assign o_desc_written = dlook_written_r;

  // --------------------------------------------------------------------------
  // Link lookups
  // --------------------------------------------------------------------------
  assign o_link_grant   = i_link_take ? i_link_onehot : '0;

  // The one-hot grant picks the cell, because the index comes later.
  always_comb begin
    o_look_cell = '0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      o_look_cell = o_look_cell | (i_link_onehot[ch] ? i_link_cell[ch] : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_sent_r  <= 1'b0;
      look_valid_r <= 1'b0;
    end else begin
      look_sent_r  <= i_link_take;
      look_valid_r <= look_sent_r;
    end
  end

  // The link RAM registers its inputs, so the answer comes two cycles after
  // the grant.
  always_ff @(posedge i_clk) begin
    look_sent_chan_r <= i_link_index;
    look_chan_r      <= look_sent_chan_r;
  end

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_link_valid
    assign o_link_valid[ch] = look_valid_r && (look_chan_r == CHANNEL_W'(ch));
  end

  // --------------------------------------------------------------------------
  // Line returns
  // --------------------------------------------------------------------------
  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_ret_valid
    assign o_ret_valid[ch] = i_ret_valid && (i_ret_chan == CHANNEL_W'(ch));
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_desc_priority :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rel_rd_valid |-> (o_desc_grant == '0));
  // A lookup waits at most one cycle behind a release read.
  a_release_reads_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rel_rd_valid |=> !i_rel_rd_valid);
`endif

endmodule
