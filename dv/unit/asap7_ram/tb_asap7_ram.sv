// ============================================================================
// tb_asap7_ram.sv : ASAP7 RAM views against the wrapper contract
// ============================================================================
module tb_asap7_ram;

  localparam int unsigned NUM_CHECKS = 15;
  localparam int unsigned WATCHDOG = 20000;

  logic                  clk;
  logic [NUM_CHECKS-1:0] done;
  int                    errors[NUM_CHECKS];
  int                    total;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // Shapes
  // --------------------------------------------------------------------------
  // Flip-flops, one macro, rows, columns, padded columns, uneven depth.
  check_ram_1p #(
      .DEPTH(128),
      .WIDTH(16)
  ) u_1p_flops (
      .i_clk(clk),
      .o_done(done[0]),
      .o_errors(errors[0])
  );
  check_ram_1p #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_1p_one (
      .i_clk(clk),
      .o_done(done[1]),
      .o_errors(errors[1])
  );
  check_ram_1p #(
      .DEPTH(2048),
      .WIDTH(256)
  ) u_1p_rows (
      .i_clk(clk),
      .o_done(done[2]),
      .o_errors(errors[2])
  );
  check_ram_1p #(
      .DEPTH(1024),
      .WIDTH(40)
  ) u_1p_cols (
      .i_clk(clk),
      .o_done(done[3]),
      .o_errors(errors[3])
  );
  check_ram_1p #(
      .DEPTH(64),
      .WIDTH(100)
  ) u_1p_pad (
      .i_clk(clk),
      .o_done(done[4]),
      .o_errors(errors[4])
  );
  check_ram_1p #(
      .DEPTH(300),
      .WIDTH(70)
  ) u_1p_uneven (
      .i_clk(clk),
      .o_done(done[5]),
      .o_errors(errors[5])
  );
  check_ram_1r1w #(
      .DEPTH(64),
      .WIDTH(32)
  ) u_2p_flops (
      .i_clk(clk),
      .o_done(done[6]),
      .o_errors(errors[6])
  );
  check_ram_1r1w #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_2p_one (
      .i_clk(clk),
      .o_done(done[7]),
      .o_errors(errors[7])
  );
  check_ram_1r1w #(
      .DEPTH(4096),
      .WIDTH(30)
  ) u_2p_rows (
      .i_clk(clk),
      .o_done(done[8]),
      .o_errors(errors[8])
  );
  check_ram_1r1w #(
      .DEPTH(1024),
      .WIDTH(100)
  ) u_2p_cols (
      .i_clk(clk),
      .o_done(done[9]),
      .o_errors(errors[9])
  );
  check_ram_1r1w #(
      .DEPTH(200),
      .WIDTH(46)
  ) u_2p_uneven (
      .i_clk(clk),
      .o_done(done[10]),
      .o_errors(errors[10])
  );

  // Input stage: rows, columns and flip-flops
  check_ram_1p #(
      .DEPTH(2048),
      .WIDTH(256),
      .STAGE(1'b1)
  ) u_1p_stage_rows (
      .i_clk(clk),
      .o_done(done[11]),
      .o_errors(errors[11])
  );
  check_ram_1p #(
      .DEPTH(64),
      .WIDTH(16),
      .STAGE(1'b1)
  ) u_1p_stage_flops (
      .i_clk(clk),
      .o_done(done[12]),
      .o_errors(errors[12])
  );
  check_ram_1r1w #(
      .DEPTH(4096),
      .WIDTH(48),
      .STAGE(1'b1)
  ) u_2p_stage_rows (
      .i_clk(clk),
      .o_done(done[13]),
      .o_errors(errors[13])
  );
  check_ram_1r1w #(
      .DEPTH(512),
      .WIDTH(80),
      .STAGE(1'b1)
  ) u_2p_stage_cols (
      .i_clk(clk),
      .o_done(done[14]),
      .o_errors(errors[14])
  );

  // The input stage holds no value before the first clock edge, so the macro
  // checks of the staged shapes start after it.
  initial begin
    $assertoff(0, u_1p_stage_rows, u_1p_stage_flops, u_2p_stage_rows, u_2p_stage_cols);
    @(posedge clk);
    @(negedge clk);
    $asserton(0, u_1p_stage_rows, u_1p_stage_flops, u_2p_stage_rows, u_2p_stage_cols);
  end

  // --------------------------------------------------------------------------
  // Verdict
  // --------------------------------------------------------------------------
  initial begin
    fork
      wait (&done);
      repeat (WATCHDOG) @(posedge clk);
    join_any
    @(posedge clk);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (!(&done)) begin
      $display("TEST FAILED: watchdog after %0d cycles, done %b", WATCHDOG, done);
      $fatal(1);
    end else if (total != 0) begin
      $display("TEST FAILED: %0d mismatches", total);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
