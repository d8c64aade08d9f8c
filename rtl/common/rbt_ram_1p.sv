// ============================================================================
// rbt_ram_1p.sv : one-port RAM, behavioral view
// ============================================================================
module rbt_ram_1p #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = $clog2(DEPTH),
    parameter bit          STAGE  = 1'b0
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [ WIDTH-1:0] mem   [DEPTH];
  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;

  // With STAGE set, the RAM acts on its inputs one cycle after they are given.
  if (STAGE) begin : g_stage
    always_ff @(posedge i_clk) begin
      en    <= i_en;
      we    <= i_we;
      addr  <= i_addr;
      wdata <= i_wdata;
    end
  end else begin : g_direct
    assign en    = i_en;
    assign we    = i_we;
    assign addr  = i_addr;
    assign wdata = i_wdata;
  end

  // Read data holds until the next read.
  always_ff @(posedge i_clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        o_rdata <= mem[addr];
      end
    end
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH));
`endif

endmodule
