// ============================================================================
// rbt_ram_1r1w.sv : one-read one-write RAM, behavioral view
// ============================================================================
module rbt_ram_1r1w #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = $clog2(DEPTH),
    parameter bit          STAGE  = 1'b0
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  logic [ WIDTH-1:0] mem     [DEPTH];
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;

  // With STAGE set, the RAM acts on its inputs one cycle after they are given.
  if (STAGE) begin : g_stage
    always_ff @(posedge i_clk) begin
      wr_en   <= i_wr_en;
      wr_addr <= i_wr_addr;
      wr_data <= i_wr_data;
      rd_en   <= i_rd_en;
      rd_addr <= i_rd_addr;
    end
  end else begin : g_direct
    assign wr_en   = i_wr_en;
    assign wr_addr = i_wr_addr;
    assign wr_data = i_wr_data;
    assign rd_en   = i_rd_en;
    assign rd_addr = i_rd_addr;
  end

  // A read of the address written in the same cycle returns the old word.
  always_ff @(posedge i_clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
    if (rd_en) begin
      o_rd_data <= mem[rd_addr];
    end
  end

`ifndef SYNTHESIS
  a_wr_range :
  assert property (@(posedge i_clk) i_wr_en |-> (32'(i_wr_addr) < DEPTH));
  a_rd_range :
  assert property (@(posedge i_clk) i_rd_en |-> (32'(i_rd_addr) < DEPTH));
`endif

endmodule
