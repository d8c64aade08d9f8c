// ============================================================================
// tb_sched_time.sv : time step detection at its threshold
// ============================================================================
`timescale 1ns / 1ps
module tb_sched_time;
  import rbt_pkg::*;

  logic              clk = 1'b0;
  logic              rst_n;
  logic [TIME_W-1:0] time_ns;
  logic [      31:0] thresh;
  logic [TIME_W-1:0] time_sampled;
  logic              time_step;
  logic [      31:0] step_count;

  always #1.0417 clk = ~clk;

  rbt_sched_time dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_time_ns    (time_ns),
      .i_step_thresh(thresh),
      .o_time_ns    (time_sampled),
      .o_time_step  (time_step),
      .o_step_count (step_count)
  );

  int errors;
  int steps_seen;

  always @(posedge clk) begin
    if (rst_n && time_step) steps_seen++;
  end

  // Time: a step is a move backward, or forward by more than the threshold,
  // from one sample to the next.
  task automatic jump(input longint delta, input string what);
    bit expect_step;
    int seen_before;
    expect_step = (delta < 0) || (delta > longint'(thresh));
    seen_before = steps_seen;
    @(negedge clk);
    time_ns = TIME_W'(longint'(time_ns) + delta);
    repeat (4) begin
      @(negedge clk);
      time_ns = time_ns + 2;
    end
    if ((steps_seen != seen_before) != expect_step) begin
      errors++;
      $error("%s: move of %0d ns with threshold %0d, step %0d, expected %0d", what, delta, thresh,
             steps_seen != seen_before, expect_step);
    end else begin
      $display("  %s: move of %0d ns, threshold %0d, step %0d", what, delta, thresh,
               steps_seen != seen_before);
    end
  endtask

  initial begin
    errors     = 0;
    steps_seen = 0;
    rst_n      = 1'b0;
    thresh     = 32'd1000;
    time_ns    = 64'h0000_0001_FFFF_FF00;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (8) begin
      @(negedge clk);
      time_ns = time_ns + 2;
    end
    if (steps_seen != 0) begin
      errors++;
      $error("%0d steps at a steady time", steps_seen);
    end

    jump(1000, "at the threshold");
    jump(1001, "one above");
    jump(999, "one below");
    jump(0, "no move");
    jump(-1, "one back");
    thresh = 32'd5;
    repeat (4) @(negedge clk);
    jump(5, "small threshold");
    jump(6, "one above a small threshold");
    thresh = 32'hFFFF_FFFF;
    repeat (4) @(negedge clk);
    jump(64'sd4294967295, "largest threshold");
    jump(64'sd4294967296, "one above the largest threshold");
    // carries across the halves of the time
    thresh  = 32'd1000;
    time_ns = 64'h0000_0002_FFFF_FC00;
    repeat (4) @(negedge clk);
    steps_seen = 0;
    jump(1000, "at the threshold across the half");
    jump(1001, "one above across the half");

    if (step_count == 0) begin
      errors++;
      $error("STEP_COUNT stayed 0");
    end
    $display("errors %0d", errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
