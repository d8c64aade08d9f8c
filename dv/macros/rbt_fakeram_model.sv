// ============================================================================
// rbt_fakeram_model.sv : behavior of a one-port fakeram macro
// ============================================================================
// The PDK gives these macros timing only. The model assumes that the output
// changes on reads alone and holds through writes and idle cycles.
module rbt_fakeram_model #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

  a_ce_known :
  assert property (@(posedge clk) !$isunknown(ce_in));
  a_access_known :
  assert property (@(posedge clk) ce_in |-> !$isunknown({we_in, addr_in}));

endmodule
