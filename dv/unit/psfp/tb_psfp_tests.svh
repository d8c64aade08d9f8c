// ============================================================================
// tb_psfp_tests.svh : test sequence of the filtering and policing testbench
// ============================================================================

// --------------------------------------------------------------------------
// Pass-through and register map
// --------------------------------------------------------------------------
task automatic test_passthrough();
  handles.delete();
  for (int i = 0; i < 16; i++) handles.push_back($urandom_range(0, NUM_STREAMS - 1));
  traffic(600, 100, 1518);
  traffic(300, 30, 1518);
  finish_frames();
endtask

task automatic test_registers();
  logic [31:0] data;
  wr(16'hA000, 32'h1, 1);
  rd(16'hA000, data, 1);
  rd(16'h001C, data, 1);
  wr(16'h0008, 32'h1, 1);
  wr(16'h0018, 32'h1, 1);
  rd(16'h8014, data, 1);
  wr(16'h801C, 32'h1, 1);

  // read back, blocked ignores a written 1
  wr(A_FILTER + 16'd1000 * 32, 32'h0007_FFFF);
  rd_check(A_FILTER + 16'd1000 * 32, 32'h0003_FFFF, "FILTER_CFG");
  wr(A_FILTER + 16'd1000 * 32 + 4, 32'hFFFF_FFFF);
  rd_check(A_FILTER + 16'd1000 * 32 + 4, 32'h0000_07FF, "MAX_SDU");
  wr(A_FILTER + 16'd1000 * 32, 32'h0);
  wr(A_FILTER + 16'd1000 * 32 + 4, 32'h0);
  wr(A_METER + 16'd255 * 32 + 16'h00, 32'hDEAD_BEEF);
  wr(A_METER + 16'd255 * 32 + 16'h04, 32'hFFFF_FFFF);
  wr(A_METER + 16'd255 * 32 + 16'h08, 32'h1234_5678);
  wr(A_METER + 16'd255 * 32 + 16'h0C, 32'h00AB_CDEF);
  wr(A_METER + 16'd255 * 32 + 16'h10, 32'hFFFF_FFFF);
  rd_check(A_METER + 16'd255 * 32 + 16'h00, 32'hDEAD_BEEF, "CIR");
  rd_check(A_METER + 16'd255 * 32 + 16'h04, 32'h00FF_FFFF, "CBS");
  rd_check(A_METER + 16'd255 * 32 + 16'h08, 32'h1234_5678, "EIR");
  rd_check(A_METER + 16'd255 * 32 + 16'h0C, 32'h00AB_CDEF, "EBS");
  rd_check(A_METER + 16'd255 * 32 + 16'h10, 32'h0000_000F, "METER_CFG");
  set_meter(255, 0, 0, 0, 0, 0, 0, 0, 0);
endtask

// --------------------------------------------------------------------------
// Filters, meters and counters under random traffic
// --------------------------------------------------------------------------
task automatic random_meter(input int m);
  longint unsigned cir;
  longint unsigned eir;
  case ($urandom_range(
      0, 5
  ))
    0: cir = 0;
    1: cir = $urandom_range(1, 1000);
    2: cir = 64'($urandom) | 64'h8000_0000;
    default: cir = $urandom_range(1 << 20, 40 << 20);
  endcase
  case ($urandom_range(
      0, 4
  ))
    0: eir = 0;
    1: eir = 64'($urandom);
    default: eir = $urandom_range(1 << 19, 30 << 20);
  endcase
  set_meter(m, cir, $urandom_range(0, 1) ? $urandom_range(0, 3000) : $urandom_range(0, 200000), eir,
            $urandom_range(0, 1) ? $urandom_range(0, 3000) : $urandom_range(0, 200000),
            $urandom_range(0, 1), $urandom_range(0, 1), $urandom_range(0, 3) == 0, $urandom_range(
            0, 5) == 0);
endtask

task automatic test_random_filters(input int rounds);
  int f;
  for (int round = 0; round < rounds; round++) begin
    handles.delete();
    for (int m = 0; m < 12; m++) random_meter(m * 21);
    for (int i = 0; i < 24; i++) begin
      f = $urandom_range(0, NUM_STREAMS - 1);
      handles.push_back(f);
      set_filter(f, $urandom_range(0, 7) != 0, 1'b0, 0, $urandom_range(0, 3) != 0, $urandom_range(
                 0, 11) * 21, $urandom_range(0, 1), $urandom_range(0, 1) ? 0 : $urandom_range(
                 100, 1600));
    end
    traffic(1500, 50, 1518);
    traffic(1500, 100, 1518);
    traffic(500, 10, 1518);
    finish_frames();
    foreach (handles[i]) check_counters(handles[i]);
  end
endtask

// --------------------------------------------------------------------------
// Meter profiles, one stream per meter
// --------------------------------------------------------------------------
task automatic test_meter_profiles();
  // CIR, CBS, EIR, EBS (2^-20 bytes per cycle, bytes) and flags
  longint unsigned profile[10][4] = '{
      '{64'd2_700_000, 64'd3_000, 64'd1_000_000, 64'd6_000},
      '{64'd500_000, 64'd20_000, 64'd500_000, 64'd20_000},
      '{64'd10_000_000, 64'd1_518, 64'd0, 64'd0},
      '{64'd0, 64'd0, 64'd5_000_000, 64'd10_000},
      '{64'd1, 64'd100_000, 64'd1, 64'd100_000},
      '{64'd4_000_000, 64'd64, 64'd4_000_000, 64'd16_777_215},
      '{64'hFFFF_FFFF, 64'd1_600, 64'hFFFF_FFFF, 64'd1_600},
      '{64'd20_000_000, 64'd9_000, 64'd10_000_000, 64'd3_000},
      '{64'd100_000, 64'd2_000, 64'd0, 64'd4_000},
      '{64'd7_000_000, 64'd16_777_215, 64'd7_000_000, 64'd0}
  };
  for (int mode = 0; mode < 8; mode++) begin
    handles.delete();
    for (int i = 0; i < 10; i++) begin
      set_meter(100 + i, profile[i][0], profile[i][1], profile[i][2], profile[i][3], mode[0],
                mode[1], mode[2] && i[0], mode == 7 && i < 3);
      set_filter(200 + i, 1, 0, 0, 1, 100 + i, 0, 0);
      handles.push_back(200 + i);
    end
    traffic(800, 40, 1518);
    traffic(800, 100, 300);
    finish_frames();
    foreach (handles[i]) check_counters(handles[i]);
  end
endtask

// --------------------------------------------------------------------------
// Back-to-back events on one filter and one meter
// --------------------------------------------------------------------------
task automatic test_back_to_back();
  handles.delete();
  set_meter(7, 3_000_000, 4_000, 2_000_000, 4_000, 1, 0, 0, 0);
  set_filter(5, 1, 0, 0, 1, 7, 0, 0);
  handles.push_back(5);
  traffic(1000, 100, 1518);
  finish_frames();
  check_counters(5);

  // two filters sharing the meter, the second with an SDU limit that blocks
  set_filter(6, 1, 0, 0, 1, 7, 1, 900);
  handles.push_back(6);
  traffic(1000, 100, 1518);
  finish_frames();
  check_counters(5);
  check_counters(6);
endtask

// --------------------------------------------------------------------------
// Oversize frames with and without blocking
// --------------------------------------------------------------------------
task automatic test_oversize();
  evt_t        e;
  logic [31:0] data;
  handles.delete();
  set_filter(300, 1, 0, 0, 0, 0, 0, 500);
  set_filter(301, 1, 0, 0, 0, 0, 1, 500);
  for (int f = 300; f <= 301; f++) begin
    for (int len = 499; len <= 502; len++) begin
      e = '0;
      e.kind = EVT_START;
      e.port = 3;
      e.hit = 1;
      e.handle = HANDLE_W'(f);
      send(e);
      e.kind   = EVT_END;
      e.length = LEN_W'(len);
      send(e);
    end
  end
  drain();
  check_counters(300);
  check_counters(301);
  rd_check(A_FILTER + 16'd301 * 32, 32'h0006_0001, "blocked FILTER_CFG");

  // a written 1 leaves it blocked, a written 0 clears it
  wr(A_FILTER + 16'd301 * 32, 32'h0006_0001);
  rd_check(A_FILTER + 16'd301 * 32, 32'h0006_0001, "blocked FILTER_CFG");
  wr(A_FILTER + 16'd301 * 32, 32'h0002_0001);
  f_blocked[301] = 0;
  rd(A_FILTER + 16'd301 * 32, data);
  if (data[18]) begin
    $error("blocked flag not cleared");
    errors++;
  end
  e = '0;
  e.kind = EVT_START;
  e.port = 4;
  e.hit = 1;
  e.handle = 301;
  send(e);
  e.kind   = EVT_END;
  e.length = 400;
  send(e);
  drain();
  check_counters(301);
endtask

// --------------------------------------------------------------------------
// A meter change under traffic leaves the other filters untouched
// --------------------------------------------------------------------------
task automatic test_meter_change();
  handles.delete();
  set_meter(30, 2_000_000, 3_000, 1_000_000, 3_000, 0, 0, 0, 0);
  set_meter(31, 2_000_000, 3_000, 1_000_000, 3_000, 1, 1, 0, 0);
  set_filter(400, 1, 0, 0, 1, 30, 0, 0);
  set_filter(401, 1, 0, 0, 1, 31, 0, 0);
  set_filter(402, 1, 0, 0, 1, 31, 0, 1200);
  handles = '{400, 401, 402};
  traffic(600, 60, 1518);

  // stop filter 400, change its meter while the others run on
  handles = '{401, 402};
  traffic(200, 60, 1518);
  fork
    traffic(1500, 60, 1518);
    begin
      repeat (50) @(posedge clk);
      #0.2;
      set_meter(30, 9_000_000, 12_000, 0, 0, 0, 0, 1, 1);
      set_filter(400, 1, 0, 0, 1, 30, 1, 1000);
    end
  join
  handles = '{400, 401, 402};
  traffic(1500, 60, 1518);
  finish_frames();
  check_counters(400);
  check_counters(401);
  check_counters(402);
endtask

// --------------------------------------------------------------------------
// Reset in mid-traffic
// --------------------------------------------------------------------------
task automatic test_reset();
  logic [31:0] data;
  handles.delete();
  set_meter(40, 1_000_000, 2_000, 1_000_000, 2_000, 0, 0, 0, 0);
  set_filter(500, 1, 0, 0, 1, 40, 1, 800);
  handles.push_back(500);
  fork
    traffic(100_000, 80, 1518);
  join_none
  idle(333);
  disable fork;
  do_reset(3);
  if (out_valid) begin
    $error("event out in the cycle after reset");
    errors++;
  end
  wait_init();

  // first cycle after initialization
  rd_check(A_FILTER + 16'd500 * 32, 32'h0, "FILTER_CFG after reset");
  rd_check(A_FILTER + 16'd500 * 32 + 8, 32'h0, "MATCHING after reset");
  rd_check(A_METER + 16'd40 * 32, 32'h0, "CIR after reset");
  rd(16'hA004, data, 1);
  test_passthrough();
  set_meter(40, 1_000_000, 2_000, 1_000_000, 2_000, 0, 0, 0, 0);
  set_filter(500, 1, 0, 0, 1, 40, 1, 800);
  handles = '{500};
  traffic(600, 80, 1518);
  finish_frames();
  check_counters(500);
endtask

// --------------------------------------------------------------------------
// Sequence
// --------------------------------------------------------------------------
initial begin
  errors    = 0;
  checked   = 0;
  evt_valid = 1'b0;
  evt       = '0;
  cfg_req   = '0;
  time_ns   = 64'd1_000_000;
  time_frac = 0;
  for (int f = 0; f < NUM_STREAMS; f++) skip_handle[f] = 0;
  do_reset(5);
  wait_init();
  rd_check(A_FILTER, 32'h0, "FILTER_CFG in the first cycle");

  $display("passthrough");
  test_passthrough();
  $display("registers");
  test_registers();
  $display("oversize");
  test_oversize();
  $display("back to back");
  test_back_to_back();
  $display("meter profiles");
  test_meter_profiles();
  $display("random filters");
  test_random_filters(3);
  $display("meter change");
  test_meter_change();
  $display("reset");
  test_reset();

  $display("%0d events checked, colors green %0d yellow %0d red %0d", checked, colors[0],
           colors[1], colors[2]);
  if (errors == 0) begin
    $display("TEST PASSED");
    $finish;
  end else begin
    $fatal(1, "TEST FAILED: %0d errors", errors);
  end
end
