// ============================================================================
// rbt_fakeregfile_model.sv : behavior of a one-read one-write fakeregfile macro
// ============================================================================
// The PDK gives these macros timing only. The model assumes that a read of
// the word written at the same edge returns the old word, that the output
// holds between reads, and that a set mask bit writes its data bit.
module rbt_fakeregfile_model #(
    parameter int unsigned DEPTH  = 128,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              wclk,
    input  logic              ren_in,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] raddr_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in,
    output logic [ WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  a_ren_known :
  assert property (@(posedge rclk) !$isunknown(ren_in));
  a_wen_known :
  assert property (@(posedge wclk) !$isunknown(wen_in));
  a_raddr_known :
  assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in));
  a_waddr_known :
  assert property (@(posedge wclk) wen_in |-> !$isunknown(waddr_in));

endmodule
