// ============================================================================
// tb_sched_time.sv : time step detection at its threshold
// ============================================================================
`timescale 1ns / 1ps
module tb_sched_time;
  import rbt_pkg::*;

  // Interface Specification, Time: reset value and largest value of
  // TIME_STEP_THRESH
  localparam longint THRESH_RESET = 16;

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
  int checks;
  int steps_seen;
  int moves_kept;

  always @(posedge clk) begin
    if (rst_n && time_step) steps_seen++;
  end

  // The samples after a move advance by 2 or 3 ns, or by less where the
  // threshold would make that a step.
  function automatic longint follow_advance(int k);
    longint advance;
    advance = (k % 2 == 0) ? 3 : 2;
    return (advance > longint'(thresh)) ? longint'(thresh) : advance;
  endfunction

  // Time: a step is a move backward, or forward by more than the threshold,
  // from one sample to the next. Every other forward move is ordinary time.
  task automatic move(input longint delta, input string what);
    bit expect_step;
    int seen_before;
    expect_step = (delta < 0) || (delta > longint'(thresh));
    seen_before = steps_seen;
    @(negedge clk);
    time_ns = TIME_W'(longint'(time_ns) + delta);
    for (int k = 0; k < 4; k++) begin
      @(negedge clk);
      time_ns = TIME_W'(longint'(time_ns) + follow_advance(k));
    end
    checks++;
    if ((steps_seen != seen_before) != expect_step || steps_seen - seen_before > 1) begin
      errors++;
      $error("%s: move of %0d ns with threshold %0d, %0d steps, expected %0d", what, delta, thresh,
             steps_seen - seen_before, expect_step);
    end else begin
      $display("  %s: move of %0d ns, threshold %0d, step %0d", what, delta, thresh,
               steps_seen != seen_before);
    end
    if (!expect_step && delta > 3) moves_kept++;
  endtask

  task automatic set_thresh(input logic [31:0] value);
    thresh = value;
    repeat (4) @(negedge clk);
  endtask

  task automatic place_time(input logic [TIME_W-1:0] value);
    time_ns = value;
    repeat (4) @(negedge clk);
  endtask

  initial begin
    errors     = 0;
    checks     = 0;
    steps_seen = 0;
    moves_kept = 0;
    rst_n      = 1'b0;
    thresh     = 32'(THRESH_RESET);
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

    // threshold at its reset value
    move(16, "at the threshold");
    move(17, "one above");
    move(15, "one below");
    move(0, "no move");
    move(-1, "one back");
    move(3, "largest normal advance");
    move(4, "smallest move");
    move(100, "forward 100 ns");
    move(950, "forward 950 ns");
    move(-950, "back 950 ns");

    // the threshold crossed by the low half into the high half
    place_time(64'h0000_0002_FFFF_FFF4);
    move(16, "at the threshold, carry into the high half");
    place_time(64'h0000_0003_FFFF_FFF4);
    move(17, "one above, carry into the high half");
    place_time(64'h0000_0004_FFFF_FFF8);
    move(12, "below it, carry into the high half");
    place_time(64'h0000_0005_FFFF_FFFF);
    move(4, "smallest move, carry into the high half");
    place_time(64'h0000_0006_0000_0000);
    move(-1, "one back into the low half below");

    // the threshold within the high half alone
    place_time(64'h0000_0007_0000_0010);
    move(64'sh0000_0001_0000_0000, "high half up by one");
    place_time(64'h0000_0009_0000_0010);
    move(-64'sh0000_0001_0000_0000, "high half down by one");
    place_time(64'h1234_5678_0000_0000);
    move(16, "at the threshold, high half set");
    move(17, "one above, high half set");

    // smaller thresholds
    set_thresh(32'd5);
    move(5, "small threshold");
    move(6, "one above a small threshold");
    set_thresh(32'd3);
    move(3, "threshold of the normal advance");
    move(4, "one above the normal advance");
    set_thresh(32'd2);
    move(2, "threshold below the normal advance");
    move(3, "normal advance above the threshold");
    set_thresh(32'd0);
    move(0, "threshold 0");
    move(1, "one above threshold 0");

    // the module takes any 32-bit threshold
    set_thresh(32'hFFFF_FFFF);
    move(64'sd4294967295, "largest threshold");
    move(64'sd4294967296, "one above the largest threshold");
    set_thresh(32'd1000);
    move(1000, "threshold of 1000 ns");
    move(1001, "one above a threshold of 1000 ns");
    set_thresh(32'(THRESH_RESET));

    // STEP_COUNT counts steps only
    if (step_count != 32'(steps_seen)) begin
      errors++;
      $error("STEP_COUNT %0d after %0d steps", step_count, steps_seen);
    end
    $display("%0d moves checked, %0d steps, %0d moves of more than 3 ns without a step, %0d errors",
             checks, steps_seen, moves_kept, errors);
    if (errors == 0 && moves_kept > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
