// ============================================================================
// gcl_time_unit.svh : time unit model with steps and fast time
// ============================================================================
// Included in the module body after WATCHDOG and gcl_list_port.svh.

  // The fast time advances by 16 ns in every seven cycles, the most under
  // which the Gate Control Lists rule holds.
  localparam int FAST_STEPS_NS[7] = '{3, 2, 2, 3, 2, 2, 2};

  longint unsigned time_fs;
  longint unsigned step_to_ns;
  bit              step_req;
  int              steps_sent;
  longint unsigned far_ns;
  bit              far_req;
  int              far_sent;
  bit              fast_time;
  int              cycles;

  // A step sets the time to step_to_ns. A far step adds far_ns and keeps
  // the clock phase.
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog expired");
    if (step_req) begin
      time_fs  = step_to_ns * 1_000_000;
      step_req = 1'b0;
      steps_sent++;
    end else if (far_req) begin
      time_fs = time_fs + far_ns * 1_000_000;
      far_req = 1'b0;
      far_sent++;
    end else if (fast_time) begin
      time_fs = time_fs + 1_000_000 * longint'(FAST_STEPS_NS[cycles%7]);
    end else begin
      time_fs = time_fs + CYCLE_FS;
    end
    time_ns <= time_fs / 1_000_000;
  end

  function automatic void start_time(input longint unsigned start_fs);
    time_fs    = start_fs;
    time_ns    = TIME_W'(start_fs / 1_000_000);
    step_req   = 1'b0;
    steps_sent = 0;
    far_req    = 1'b0;
    far_sent   = 0;
    fast_time  = 1'b0;
    cycles     = 0;
  endfunction
