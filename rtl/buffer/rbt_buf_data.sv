// ============================================================================
// rbt_buf_data.sv : cell data store with write and read slots
// ============================================================================
module rbt_buf_data
  import rbt_pkg::*;
  import rbt_buf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // line writes from the port writers
    input  logic [NUM_PORTS-1:0]                  i_wr_req,
    input  logic [NUM_PORTS-1:0]                  i_wr_urgent,
    input  logic [NUM_PORTS-1:0]                  i_wr_urgent_nxt,
    input  logic [NUM_PORTS-1:0][LINE_ADDR_W-1:0] i_wr_addr,
    input  logic [NUM_PORTS-1:0][     LINE_W-1:0] i_wr_data,
    output logic [NUM_PORTS-1:0]                  o_wr_grant,

    // line reads from the egress readers
    input  logic [NUM_CHANNELS-1:0]                  i_rd_req,
    input  logic [NUM_CHANNELS-1:0]                  i_rd_urgent,
    input  logic [NUM_CHANNELS-1:0]                  i_rd_first,
    input  logic [NUM_CHANNELS-1:0]                  i_rd_urgent_nxt,
    input  logic [NUM_CHANNELS-1:0]                  i_rd_first_nxt,
    input  logic [NUM_CHANNELS-1:0][LINE_ADDR_W-1:0] i_rd_addr,
    output logic [NUM_CHANNELS-1:0]                  o_rd_grant,

    // read data, three cycles after the grant
    output logic                 o_ret_valid,
    output logic [CHANNEL_W-1:0] o_ret_chan,
    output logic [   LINE_W-1:0] o_ret_data
);

  // --------------------------------------------------------------------------
  // Slot phase
  // --------------------------------------------------------------------------
  // Phase 0 takes a write request and reads the RAM; phase 1 takes a read
  // request and writes the RAM.
  logic phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= 1'b0;
    end else begin
      phase_r <= !phase_r;
    end
  end

  // --------------------------------------------------------------------------
  // Write arbitration
  // --------------------------------------------------------------------------
  logic                 wr_found;
  logic [NUM_PORTS-1:0] wr_onehot;
  logic                 wr_take;

  logic [NUM_PORTS-1:0] wr_first_nxt;

  assign wr_take = !phase_r;

  // Cut-through lines first, those of the fast ports ahead of the slow ones.
  // The arbiters take the tiers of the next cycle and set their order in the
  // cycle before the slot, so a request passes only the grant stage in the
  // slot itself.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_wr_first
    assign wr_first_nxt[p] = i_wr_urgent_nxt[p] && is_fast_port(PORT_W'(p));
  end

  // The write slot picks by the one-hot grant alone.
  // verilator lint_off PINCONNECTEMPTY
  rbt_buf_slot_arb #(
      .N(NUM_PORTS)
  ) u_wr_arb (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req       (i_wr_req),
      .i_urgent_nxt(i_wr_urgent_nxt),
      .i_first_nxt (wr_first_nxt),
      .i_load      (!wr_take),
      .i_accept    (wr_take),
      .o_valid     (wr_found),
      .o_grant     (wr_onehot),
      .o_index     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign o_wr_grant = wr_take ? wr_onehot : '0;

  logic                   wr_pend_r;
  logic [LINE_ADDR_W-1:0] wr_addr_r;
  logic [     LINE_W-1:0] wr_data_r;
  logic [LINE_ADDR_W-1:0] wr_pick_addr;
  logic [     LINE_W-1:0] wr_pick_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_pend_r <= 1'b0;
    end else if (wr_take) begin
      wr_pend_r <= wr_found;
    end else begin
      wr_pend_r <= 1'b0;
    end
  end

  // The one-hot grant picks the line, because the index comes later.
  always_comb begin
    wr_pick_addr = '0;
    wr_pick_data = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      wr_pick_addr = wr_pick_addr | (wr_onehot[p] ? i_wr_addr[p] : '0);
      wr_pick_data = wr_pick_data | (wr_onehot[p] ? i_wr_data[p] : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_take) begin
      wr_addr_r <= wr_pick_addr;
      wr_data_r <= wr_pick_data;
    end
  end

  // --------------------------------------------------------------------------
  // Read arbitration
  // --------------------------------------------------------------------------
  logic                    rd_found;
  logic [NUM_CHANNELS-1:0] rd_onehot;
  logic [   CHANNEL_W-1:0] rd_index;
  logic                    rd_take;

  assign rd_take = phase_r;

  rbt_buf_slot_arb #(
      .N(NUM_CHANNELS)
  ) u_rd_arb (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req       (i_rd_req),
      .i_urgent_nxt(i_rd_urgent_nxt),
      .i_first_nxt (i_rd_first_nxt),
      .i_load      (!rd_take),
      .i_accept    (rd_take),
      .o_valid     (rd_found),
      .o_grant     (rd_onehot),
      .o_index     (rd_index)
  );

  assign o_rd_grant = rd_take ? rd_onehot : '0;

  logic                   rd_pend_r;
  logic [LINE_ADDR_W-1:0] rd_addr_r;
  logic [  CHANNEL_W-1:0] rd_chan_r;
  logic [LINE_ADDR_W-1:0] rd_pick_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pend_r <= 1'b0;
    end else if (rd_take) begin
      rd_pend_r <= rd_found;
    end else begin
      rd_pend_r <= 1'b0;
    end
  end

  always_comb begin
    rd_pick_addr = '0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      rd_pick_addr = rd_pick_addr | (rd_onehot[ch] ? i_rd_addr[ch] : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_take) begin
      rd_addr_r <= rd_pick_addr;
      rd_chan_r <= rd_index;
    end
  end

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------
  logic [   BANK_W-1:0]             slot_bank;
  logic [    ROW_W-1:0]             slot_row;
  logic                             slot_en;
  logic [NUM_BANKS-1:0][LINE_W-1:0] bank_rdata;

  always_comb begin
    if (phase_r) begin
      slot_en   = wr_pend_r;
      slot_bank = wr_addr_r[LINE_ADDR_W-1-:BANK_W];
      slot_row  = wr_addr_r[ROW_W-1:0];
    end else begin
      slot_en   = rd_pend_r;
      slot_bank = rd_addr_r[LINE_ADDR_W-1-:BANK_W];
      slot_row  = rd_addr_r[ROW_W-1:0];
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    rbt_ram_1p #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(LINE_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (slot_en && (slot_bank == BANK_W'(b))),
        .i_we   (phase_r),
        .i_addr (slot_row),
        .i_wdata(wr_data_r),
        .o_rdata(bank_rdata[b])
    );
  end

  // --------------------------------------------------------------------------
  // Read return
  // --------------------------------------------------------------------------
  logic                 ram_valid_r;
  logic [   BANK_W-1:0] ram_bank_r;
  logic [CHANNEL_W-1:0] ram_chan_r;
  logic                 ret_valid_r;
  logic [CHANNEL_W-1:0] ret_chan_r;
  logic [   LINE_W-1:0] ret_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_valid_r <= 1'b0;
      ret_valid_r <= 1'b0;
    end else begin
      ram_valid_r <= !phase_r && rd_pend_r;
      ret_valid_r <= ram_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    ram_bank_r <= slot_bank;
    ram_chan_r <= rd_chan_r;
    ret_chan_r <= ram_chan_r;
    ret_data_r <= bank_rdata[ram_bank_r];
  end

  assign o_ret_valid = ret_valid_r;
  assign o_ret_chan  = ret_chan_r;
  assign o_ret_data  = ret_data_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_wr_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_wr_grant));
  a_rd_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rd_grant));
  a_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                              !((o_wr_grant != '0) && (o_rd_grant != '0)));
  // The tiers given for the next cycle are those that the requesters show.
  a_wr_tiers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_urgent == $past(i_wr_urgent_nxt));
  a_rd_tiers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rd_urgent == $past(
      i_rd_urgent_nxt
  )) && (i_rd_first == $past(
      i_rd_first_nxt
  )));
`endif

endmodule
