// ============================================================================
// rbt_frer_timer.sv : microsecond tick and recovery timeout scanner
// ============================================================================
module rbt_frer_timer
  import rbt_pkg::*;
  import rbt_frer_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    output logic [STAMP_W-1:0] o_now_us,

    // timer view written back with the recovery state
    input logic                   i_wr_en,
    input logic   [FRER_FN_W-1:0] i_wr_fn,
    input timer_t                 i_wr_data,

    // expired function, held until taken
    output logic                 o_req_valid,
    output logic [FRER_FN_W-1:0] o_req_fn,
    input  logic                 i_req_take,

    input logic i_run
);

  logic   [PRESCALE_W-1:0] prescale_r;
  logic   [   STAMP_W-1:0] now_us_r;
  logic   [ FRER_FN_W-1:0] scan_fn_r;
  logic                    check_r;
  logic   [ FRER_FN_W-1:0] check_fn_r;
  logic                    req_valid_r;
  logic   [ FRER_FN_W-1:0] req_fn_r;
  timer_t                  view;
  logic   [   STAMP_W-1:0] reset_elapsed;
  logic   [   STAMP_W-1:0] hold_elapsed;
  logic                    expired;
  logic                    advance;

  // --------------------------------------------------------------------------
  // Time base
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prescale_r <= '0;
      now_us_r   <= '0;
    end else if (32'(prescale_r) == US_CYCLES - 1) begin
      prescale_r <= '0;
      now_us_r   <= now_us_r + 1'b1;
    end else begin
      prescale_r <= prescale_r + 1'b1;
    end
  end

  assign o_now_us = now_us_r;

  // --------------------------------------------------------------------------
  // Timer view
  // --------------------------------------------------------------------------
  rbt_ram_1r1w #(
      .DEPTH(NUM_FRER_FN),
      .WIDTH(TIMER_W)
  ) u_view (
      .i_clk    (i_clk),
      .i_wr_en  (i_wr_en),
      .i_wr_addr(i_wr_fn),
      .i_wr_data(i_wr_data),
      .i_rd_en  (advance),
      .i_rd_addr(scan_fn_r),
      .o_rd_data(view)
  );

  // --------------------------------------------------------------------------
  // Scan, one function per cycle
  // --------------------------------------------------------------------------
  // A timeout fires once the elapsed count exceeds the setting, so at least
  // the full time has passed on the microsecond grid. The pipeline checks
  // the condition again on the current state, so a stale view is harmless.
  always_comb begin
    reset_elapsed = now_us_r - view.last_us;
    hold_elapsed = now_us_r - view.hold_us;
    expired       = check_r &&
        ((view.reset_armed && (view.reset_to != '0) && (reset_elapsed > STAMP_W'(view.reset_to))) ||
         (view.hold_armed && (view.hold_to != '0) && (hold_elapsed > STAMP_W'(view.hold_to))));
    advance = i_run && !req_valid_r && !expired;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_fn_r   <= '0;
      check_r     <= 1'b0;
      check_fn_r  <= '0;
      req_valid_r <= 1'b0;
      req_fn_r    <= '0;
    end else begin
      if (advance) begin
        scan_fn_r  <= scan_fn_r + 1'b1;
        check_fn_r <= scan_fn_r;
      end
      if (!req_valid_r) begin
        check_r <= advance;
      end
      if (expired && !req_valid_r) begin
        req_valid_r <= 1'b1;
        req_fn_r    <= check_fn_r;
        check_r     <= 1'b0;
      end else if (i_req_take) begin
        req_valid_r <= 1'b0;
      end
    end
  end

  assign o_req_valid = req_valid_r;
  assign o_req_fn    = req_fn_r;

`ifndef SYNTHESIS
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_take |-> req_valid_r);
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_valid_r && !i_req_take |=> req_valid_r && ($stable(
      req_fn_r
  )));
`endif

endmodule
