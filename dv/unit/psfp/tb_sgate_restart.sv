// ============================================================================
// tb_sgate_restart.sv : stream gates across time steps
// ============================================================================
`timescale 1ns / 1ps

module tb_sgate_restart;
  import rbt_pkg::*;
  import rbt_psfp_pkg::*;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  // Shortest edge interval of the specification
  localparam longint INTERVAL = 1650;

  // Gates 0 to EXT_GATES - 1 take a second list at a change that extends
  // the cycle before it. Their first lists hold entries past the nominal
  // cycle end.
  localparam int EXT_GATES = 4;
  localparam longint EXT_CYCLE = 9_000;
  localparam longint EXT_REACH = 6_000;
  localparam longint EXT_INTO = 5_000;

  // Gates EXT_GATES to LATE_GATES - 1 start their lists late, so that the
  // first step takes the time past their change time before they run.
  localparam int LATE_GATES = 8;
  localparam longint LATE_START = 600_000;

  // About 130 cycles a gate (Filtering and Policing, stream gates)
  localparam longint RESTART_LIMIT = 30_000;
  localparam longint SETTLE = 40_000;
  localparam longint WATCHDOG = 600_000;
  localparam logic [15:0] A_GATE = 16'hC000;

  // --------------------------------------------------------------------------
  // Clock, reset, time
  // --------------------------------------------------------------------------
  logic                clk = 1'b0;
  logic                rst_n;
  longint              cyc;
  logic   [TIME_W-1:0] time_ns;
  logic                time_step;
  int                  time_frac;
  longint              time_jump = 0;

  always #1.0415 clk = ~clk;

  // about 2.083 ns a cycle: 2 ns plus 1 ns every 12th cycle
  always @(posedge clk) begin
    time_step <= (time_jump != 0);
    time_frac <= (time_frac == 11) ? 0 : time_frac + 1;
    time_ns   <= time_ns + ((time_frac == 11) ? 3 : 2) + time_jump;
    time_jump = 0;
  end

  // The scheduler time base registers the sample and flags a step one cycle
  // after the sample that the unit compares.
  logic [TIME_W-1:0] time_sched;
  logic              step_sched;

  always @(posedge clk) begin
    time_sched <= time_ns;
    step_sched <= time_step;
  end

  always @(posedge clk) begin
    if (!rst_n) cyc <= 0;
    else cyc <= cyc + 1;
    if (cyc > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cyc);
  end

  // --------------------------------------------------------------------------
  // Unit under test
  // --------------------------------------------------------------------------
  logic     init_done;
  cfg_req_t cfg_req;
  cfg_rsp_t cfg_rsp;
  logic     irq_gate;
  logic     out_valid;
  evt_t     out_evt;

  rbt_psfp u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_time_raw (time_ns),
      .i_time_ns  (time_sched),
      .i_time_step(step_sched),
      .i_evt_valid(1'b0),
      .i_evt      ('0),
      .o_evt_valid(out_valid),
      .o_evt      (out_evt),
      .o_init_done(init_done),
      .i_cfg_req  (cfg_req),
      .o_cfg_rsp  (cfg_rsp),
      .o_irq_gate (irq_gate)
  );

  // The gate states that the filters read, and SG_STATUS bit 1
  gate_state_t [NUM_SGATES-1:0] seen;
  logic        [NUM_SGATES-1:0] restarting;
  assign seen       = u_dut.gate_state;
  assign restarting = u_dut.u_gates.list_restarting;

  // --------------------------------------------------------------------------
  // Reference lists
  // --------------------------------------------------------------------------
  typedef struct {
    bit         open;
    bit         ipv_valid;
    logic [2:0] ipv;
    longint     gap;
  } entry_t;

  entry_t list1         [NUM_SGATES] [SGATE_LIST_LEN];
  int     len1          [NUM_SGATES];
  longint cycle1        [NUM_SGATES];
  longint ext1          [NUM_SGATES];
  entry_t list2         [ EXT_GATES] [SGATE_LIST_LEN];
  int     len2;
  longint cycle2;
  longint base1         [NUM_SGATES];
  longint change;
  bit     lists_set = 0;
  bit     started       [NUM_SGATES];
  bit     pending = 0;
  bit     swapped = 0;

  function automatic gate_state_t as_state(entry_t e);
    return '{open: e.open, ipv_valid: e.ipv_valid, ipv: e.ipv};
  endfunction

  function automatic longint modulo(longint value, longint divisor);
    longint r;
    r = value % divisor;
    return (r < 0) ? r + divisor : r;
  endfunction

  // state at a position of a cycle, the last entry holding
  function automatic gate_state_t first_at(int g, longint position);
    longint start = 0;
    for (int i = 0; i < len1[g]; i++) begin
      if (i == len1[g] - 1 || position < start + list1[g][i].gap) return as_state(list1[g][i]);
      start += list1[g][i].gap;
    end
    return '0;
  endfunction

  function automatic gate_state_t second_at(int g, longint position);
    longint start = 0;
    for (int i = 0; i < len2; i++) begin
      if (i == len2 - 1 || position < start + list2[g][i].gap) return as_state(list2[g][i]);
      start += list2[g][i].gap;
    end
    return '0;
  endfunction

  // Every gate is enabled and closed until its list starts. A cycle whose
  // successor would begin less than the extension before the change runs on
  // to the change with its entries at their own lengths.
  function automatic gate_state_t model_state(int g, longint t);
    longint start;
    if (!lists_set || (!started[g] && t < base1[g])) return '0;
    if (g < EXT_GATES && pending) begin
      if (swapped || t >= change) return second_at(g, modulo(t - change, cycle2));
      start = t - modulo(t - base1[g], cycle1[g]);
      if (change - start < ext1[g]) return first_at(g, t - start + cycle1[g]);
      return first_at(g, t - start);
    end
    return first_at(g, modulo(t - base1[g], cycle1[g]));
  endfunction

  // --------------------------------------------------------------------------
  // Check of every gate in every cycle
  // --------------------------------------------------------------------------
  longint                       last_time;
  int                           errors = 0;
  longint                       checked = 0;
  longint                       held_checked = 0;
  longint                       exits = 0;
  longint                       restart_longest = 0;
  longint                       step_cycle = 0;
  longint                       quiet_until = 0;
  bit                           checking = 0;
  bit          [NUM_SGATES-1:0] in_restart = '0;
  gate_state_t [NUM_SGATES-1:0] held;

  always @(posedge clk) begin
    last_time <= longint'(time_ns);
  end

  task automatic fail(input int g, input string what, input gate_state_t expected);
    errors++;
    if (errors <= 20) begin
      $error("gate %0d at time %0d, %s: state %b, expected %b", g, longint'(time_ns), what,
             seen[g], expected);
    end
  endtask

  // Outside a restart an edge may show in the first or the second cycle
  // whose sampled time is at or after it. A restarting gate shows the state
  // it had in the cycle in which the step is flagged, one cycle after the
  // first sample of the new time, and it leaves the restart with the entry
  // that holds the time.
  always @(negedge clk) begin
    gate_state_t now_state;
    gate_state_t last_state;
    if (rst_n && checking) begin
      for (int g = 0; g < NUM_SGATES; g++) begin
        if (in_restart[g] && cyc > step_cycle && restarting[g]) begin
          held_checked++;
          if (seen[g] !== held[g]) fail(g, "restarting", held[g]);
          continue;
        end
        if (in_restart[g] && cyc > step_cycle) begin
          in_restart[g] = 0;
          exits++;
          if (cyc - step_cycle > restart_longest) restart_longest = cyc - step_cycle;
        end
        if (longint'(time_ns) < quiet_until || step_sched) continue;
        now_state  = model_state(g, longint'(time_ns));
        last_state = model_state(g, last_time);
        checked++;
        if (seen[g] !== now_state && seen[g] !== last_state) fail(g, "running", last_state);
      end
      if (step_sched) begin
        step_cycle = cyc;
        held       = seen;
        in_restart = '1;
      end
      for (int g = 0; g < NUM_SGATES; g++) begin
        if (last_time >= base1[g]) started[g] = 1;
      end
      if (pending && last_time >= change) swapped = 1;
    end
  end

  // --------------------------------------------------------------------------
  // Register access
  // --------------------------------------------------------------------------
  task automatic wr(input logic [15:0] addr, input logic [31:0] data);
    int wait_cycles = 0;
    cfg_req.valid = 1'b1;
    cfg_req.write = 1'b1;
    cfg_req.addr  = addr;
    cfg_req.wdata = data;
    do begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > 2000) $fatal(1, "register write to %h never answered", addr);
    end while (!cfg_rsp.ready);
    if (cfg_rsp.err) begin
      $error("write %h answered with an error", addr);
      errors++;
    end
    #0.2;
    cfg_req = '0;
  endtask

  task automatic write_list(input int g, input entry_t list[SGATE_LIST_LEN], input int len,
                            input longint base, input longint cycle, input longint ext);
    logic [15:0] at;
    at = A_GATE + 16'(g * 256);
    for (int i = 0; i < len; i++) begin
      wr(at + 16'h40 + 16'(4 * i), {
         list[i].gap[23:0], 3'h0, list[i].ipv_valid, list[i].ipv, list[i].open});
    end
    wr(at + 16'h04, base[31:0]);
    wr(at + 16'h08, base[63:32]);
    wr(at + 16'h0C, 32'(cycle));
    wr(at + 16'h10, 32'(ext));
    wr(at + 16'h14, 32'(len));
    wr(at, 32'h3);
  endtask

  task automatic wait_time(input longint t);
    while (longint'(time_ns) < t) @(posedge clk);
  endtask

  // Steps are taken at a posedge, so that the new time and the step flag
  // come together.
  task automatic step(input longint delta);
    longint start;
    @(negedge clk);
    time_jump = delta;
    @(posedge clk);
    start = cyc;
    $display("step of %0d ns to %0d ns", delta, longint'(time_ns) + delta);
    while (cyc < start + 3 || in_restart != '0) begin
      @(posedge clk);
      if (cyc > start + RESTART_LIMIT) begin
        $error("gates %h still restarting %0d cycles after the step", in_restart, RESTART_LIMIT);
        errors++;
        break;
      end
    end
    wait_time(longint'(time_ns) + SETTLE);
  endtask

  // --------------------------------------------------------------------------
  // Lists
  // --------------------------------------------------------------------------
  // Random lists keep every edge at least the shortest interval from the
  // next, and the cycle either holds the last entry or cuts it.
  task automatic random_list(input int g);
    longint sum = 0;
    len1[g] = $urandom_range(2, SGATE_LIST_LEN);
    for (int i = 0; i < len1[g]; i++) begin
      list1[g][i] = '{
          open: (i % 2 == 0) ^ g[0],
          ipv_valid: $urandom_range(0, 1),
          ipv: 3'($urandom),
          gap: $urandom_range(INTERVAL, 4_000)
      };
      sum += list1[g][i].gap;
    end
    if ($urandom_range(0, 1)) begin
      cycle1[g] = sum + $urandom_range(0, 3_000);
    end else begin
      cycle1[g] = sum - $urandom_range(0, list1[g][len1[g]-1].gap - INTERVAL);
    end
    ext1[g] = 0;
  endtask

  // Entries 4 and 5 start at and after the nominal cycle end.
  task automatic extended_list(input int g);
    longint gaps[6] = '{2_000, 2_500, 2_000, 2_500, 2_000, 2_000};
    len1[g] = 6;
    for (int i = 0; i < 6; i++) begin
      list1[g][i] = '{
          open: (i % 2 == 0),
          ipv_valid: (i % 2 == 0),
          ipv: 3'(g + i),
          gap: gaps[i]
      };
    end
    cycle1[g] = EXT_CYCLE;
    ext1[g]   = EXT_REACH;
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    longint now;
    cfg_req   = '0;
    time_ns   = 64'd5_000_000;
    time_frac = 0;
    rst_n     = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    do @(posedge clk); while (!init_done);

    for (int g = 0; g < NUM_SGATES; g++) wr(A_GATE + 16'(g * 256), 32'h1);
    checking = 1;

    for (int g = 0; g < NUM_SGATES; g++) begin
      base1[g] = longint'(time_ns) + 150_000;
      if (g >= EXT_GATES && g < LATE_GATES) base1[g] += LATE_START;
      started[g] = 0;
      if (g < EXT_GATES) extended_list(g);
      else random_list(g);
    end
    lists_set = 1;
    for (int g = 0; g < NUM_SGATES; g++) begin
      write_list(g, list1[g], len1[g], base1[g], cycle1[g], ext1[g]);
    end
    if (longint'(time_ns) > base1[0] - 10_000) $fatal(1, "first lists written too late");
    wait_time(base1[0] + SETTLE);

    step(64'sd1_234_567);
    for (int g = EXT_GATES; g < LATE_GATES; g++) begin
      if (!started[g]) begin
        $error("gate %0d has not taken its list after the step past its change time", g);
        errors++;
      end
    end
    step(-64'sd345_678);

    // The change comes EXT_INTO after a cycle start of the extended gates,
    // and a step lands in the extension, past the nominal cycle end.
    now    = longint'(time_ns);
    change = base1[0] + ((now - base1[0]) / EXT_CYCLE + 12) * EXT_CYCLE + EXT_INTO;
    len2   = 3;
    cycle2 = 6_000;
    for (int g = 0; g < EXT_GATES; g++) begin
      for (int i = 0; i < len2; i++) begin
        list2[g][i] = '{open: (i != 1), ipv_valid: 1'b1, ipv: 3'(7 - g - i), gap: 2_000};
      end
    end
    quiet_until = longint'(time_ns) + 1_000_000;
    for (int g = 0; g < EXT_GATES; g++) write_list(g, list2[g], len2, change, cycle2, 0);
    pending     = 1;
    quiet_until = longint'(time_ns) + 2 * INTERVAL;
    if (longint'(time_ns) > change - 20_000) $fatal(1, "second lists written too late");
    step(change - 4_500 - longint'(time_ns));
    if (!swapped) begin
      $error("the change at %0d ns has not happened", change);
      errors++;
    end

    step(base1[0] - longint'(time_ns) - 50_000);
    step(64'sd5_000);
    checking = 0;

    $display("%0d gate samples checked, %0d while restarting, %0d restarts, longest %0d cycles",
             checked, held_checked, exits, restart_longest);
    if (exits != 5 * NUM_SGATES) begin
      $error("%0d restarts ended, expected %0d", exits, 5 * NUM_SGATES);
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  end

endmodule
