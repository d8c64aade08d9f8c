// ============================================================================
// rbt_ram_select.sv : row output select of the ASAP7 RAM views
// ============================================================================
module rbt_ram_select #(
    parameter int unsigned WIDTH       = 32,
    parameter int unsigned ROWS        = 2,
    parameter int unsigned ROW_WIDTH   = 32,
    parameter int unsigned SELECT_BITS = 16,
    parameter int unsigned ROW_W       = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input  logic                            i_clk,
    input  logic                            i_read,
    input  logic [ROW_W-1:0]                i_read_row,
    input  logic [ ROWS-1:0][ROW_WIDTH-1:0] i_rdata,
    output logic [WIDTH-1:0]                o_rdata
);

  localparam int unsigned SLICES = (WIDTH + SELECT_BITS - 1) / SELECT_BITS;

  // The row of the last read steers the output, which holds like the macros.
  // Every SELECT_BITS output bits have their own one-hot copy of that row, so
  // no select register drives more than a slice of the multiplexer. The keep
  // attribute stops synthesis from joining them.
  (* keep *) logic [SLICES-1:0][ROWS-1:0] read_sel_r;
  logic [ROWS-1:0] bit_sel[WIDTH];

  always_ff @(posedge i_clk) begin
    if (i_read) begin
      for (int slice = 0; slice < SLICES; slice++) begin
        for (int r = 0; r < ROWS; r++) begin
          read_sel_r[slice][r] <= (i_read_row == ROW_W'(r));
        end
      end
    end
  end

  for (genvar b = 0; b < WIDTH; b++) begin : g_bit
    assign bit_sel[b] = read_sel_r[b/SELECT_BITS];
  end

  always_comb begin
    o_rdata = '0;
    for (int b = 0; b < WIDTH; b++) begin
      for (int r = 0; r < ROWS; r++) begin
        o_rdata[b] = o_rdata[b] | (i_rdata[r][b] & bit_sel[b][r]);
      end
    end
  end

endmodule
