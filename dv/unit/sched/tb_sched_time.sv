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
  logic              time_jump;
  logic [      31:0] step_count;

  // Interface Specification, Time: a forward move of more than this in one
  // cycle that is not a step is a jump.
  localparam longint JUMP_NS = 3;

  always #1.0417 clk = ~clk;

  rbt_sched_time dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_time_ns    (time_ns),
      .i_step_thresh(thresh),
      .o_time_ns    (time_sampled),
      .o_time_step  (time_step),
      .o_time_jump  (time_jump),
      .o_step_count (step_count)
  );

  int errors;
  int steps_seen;
  int jumps_seen;
  int steps_total;

  always @(posedge clk) begin
    if (rst_n && time_step) steps_seen++;
    if (rst_n && time_step) steps_total++;
    if (rst_n && time_jump) jumps_seen++;
    if (rst_n && time_step && time_jump) begin
      errors++;
      $error("step and jump in the same cycle");
    end
  end

  // Time: a step is a move backward, or forward by more than the threshold,
  // from one sample to the next. Any other forward move of more than 3 ns
  // is a jump. A move of 2 or 3 ns, as the later samples make, is neither.
  task automatic jump(input longint delta, input string what);
    bit expect_step;
    bit expect_jump;
    int seen_before;
    int jumps_before;
    expect_step  = (delta < 0) || (delta > longint'(thresh));
    expect_jump  = !expect_step && (delta > JUMP_NS);
    seen_before  = steps_seen;
    jumps_before = jumps_seen;
    @(negedge clk);
    time_ns = TIME_W'(longint'(time_ns) + delta);
    for (int k = 0; k < 4; k++) begin
      @(negedge clk);
      time_ns = time_ns + ((k % 2 == 0 && thresh >= 3) ? 3 : 2);
    end
    if ((steps_seen != seen_before) != expect_step || (jumps_seen != jumps_before) != expect_jump)
    begin
      errors++;
      $error("%s: move of %0d ns with threshold %0d, step %0d jump %0d, expected %0d and %0d",
             what, delta, thresh, steps_seen != seen_before, jumps_seen != jumps_before,
             expect_step, expect_jump);
    end else begin
      $display("  %s: move of %0d ns, threshold %0d, step %0d, jump %0d", what, delta, thresh,
               steps_seen != seen_before, jumps_seen != jumps_before);
    end
  endtask

  initial begin
    errors      = 0;
    steps_seen  = 0;
    jumps_seen  = 0;
    steps_total = 0;
    rst_n       = 1'b0;
    thresh      = 32'd1000;
    time_ns     = 64'h0000_0001_FFFF_FF00;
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
    jump(3, "largest normal advance");
    jump(4, "smallest jump");
    jump(100, "jump of 100 ns");
    jump(950, "jump of 950 ns");
    thresh = 32'd5;
    repeat (4) @(negedge clk);
    jump(5, "small threshold");
    jump(6, "one above a small threshold");
    thresh = 32'd2;
    repeat (4) @(negedge clk);
    jump(3, "threshold below the jump limit");
    jump(4, "above both");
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
    time_ns = 64'h0000_0003_FFFF_FFFD;
    repeat (4) @(negedge clk);
    jump(3, "largest normal advance across the half");
    jump(4, "smallest jump across the half");

    // STEP_COUNT counts steps only
    if (step_count != 32'(steps_total) || jumps_seen == 0) begin
      errors++;
      $error("STEP_COUNT %0d after %0d steps and %0d jumps", step_count, steps_total, jumps_seen);
    end
    $display("errors %0d", errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
