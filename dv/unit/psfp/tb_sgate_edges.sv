// ============================================================================
// tb_sgate_edges.sv : all 64 stream gates switching together
// ============================================================================
`timescale 1ns / 1ps

module tb_sgate_edges;
  import rbt_pkg::*;
  import rbt_psfp_pkg::*;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  // Shortest stream gate interval of the specification
  localparam longint INTERVAL = 500;

  localparam longint LONG_ENTRY = 40_000;
  localparam int LONG_INDEX = 2;
  localparam int L1_LEN = 16;
  localparam int L2_LEN = 16;
  localparam int L2_CYCLES = 3;
  localparam longint WATCHDOG = 400_000;

  // An admin entry read waits for the list copy of its gate, and after 63
  // gates swap together the last copy ends about 2,500 cycles later.
  localparam int READ_LIMIT = 10_000;
  localparam logic [15:0] A_GATE = 16'hC000;

  // --------------------------------------------------------------------------
  // Clock, reset, time
  // --------------------------------------------------------------------------
  logic                clk = 1'b0;
  logic                rst_n;
  longint              cyc;
  logic   [TIME_W-1:0] time_ns;
  int                  time_frac;

  always #1.0415 clk = ~clk;

  // about 2.083 ns a cycle: 2 ns plus 1 ns every 12th cycle
  always @(posedge clk) begin
    time_frac <= (time_frac == 11) ? 0 : time_frac + 1;
    time_ns   <= time_ns + ((time_frac == 11) ? 3 : 2);
  end

  // The scheduler time base registers the sample and flags a step one cycle
  // after the sample that the unit compares.
  logic [TIME_W-1:0] time_sched;
  logic              step_sched;

  always @(posedge clk) begin
    time_sched <= time_ns;
    step_sched <= 1'b0;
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

  // The gate states that the filters read
  gate_state_t [NUM_SGATES-1:0] seen;
  assign seen = u_dut.gate_state;

  // --------------------------------------------------------------------------
  // Reference lists
  // --------------------------------------------------------------------------
  longint base1;
  longint cycle0;
  longint cycle1;
  longint change;
  longint cycle2;
  bit     lists_set;

  // Gate 0 runs a list with one long entry. The other gates run entries of
  // the interval only, so that their edges keep falling together while the
  // second lists are written.
  function automatic longint l1_gap(int g, int i);
    return (g == 0 && i == LONG_INDEX) ? LONG_ENTRY : INTERVAL;
  endfunction

  // In the first lists entry i is open when i is even, in the second lists
  // when i is odd, so that every edge and the change change the state. Gate 0
  // keeps the first list, which it takes again at the end of its first cycle.
  function automatic bit model_open(int g, longint t);
    longint offset;
    longint start;
    if (!lists_set || t < base1) return 1'b0;
    if (g == 0 || t < change) begin
      offset = (t - base1) % ((g == 0) ? cycle0 : cycle1);
      start  = 0;
      for (int i = 0; i < L1_LEN; i++) begin
        if (offset < start + l1_gap(g, i)) return (i % 2 == 0);
        start += l1_gap(g, i);
      end
      return 1'b0;
    end
    offset = (t - change) % cycle2;
    return ((offset / INTERVAL) % 2 == 1);
  endfunction

  // --------------------------------------------------------------------------
  // Edge check, every gate in every cycle
  // --------------------------------------------------------------------------
  longint                  last_time;
  int                      errors = 0;
  longint                  checked = 0;
  longint                  switches = 0;
  longint                  reads = 0;
  bit                      checking = 0;
  logic   [NUM_SGATES-1:0] last_open;

  always @(posedge clk) begin
    last_time <= longint'(time_ns);
  end

  // An edge shows in the cycle after the first sample at or past it, so the
  // state in this cycle must be the reference at the sample of the cycle
  // before.
  always @(negedge clk) begin
    bit last_open_ref;
    if (rst_n && checking) begin
      for (int g = 0; g < NUM_SGATES; g++) begin
        last_open_ref = model_open(g, last_time);
        checked++;
        if (seen[g].open !== last_open_ref) begin
          errors++;
          if (errors <= 20) begin
            $error("gate %0d at time %0d: open %0d, expected %0d", g, longint'(time_ns),
                   seen[g].open, last_open_ref);
          end
        end
        if (seen[g].open !== last_open[g]) switches++;
        last_open[g] = seen[g].open;
      end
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

  task automatic write_list(input int g, input int len, input longint base, input longint cycle,
                            input bit first);
    logic   [15:0] at;
    longint        gap;
    at = A_GATE + 16'(g * 256);
    for (int i = 0; i < len; i++) begin
      gap = first ? l1_gap(g, i) : INTERVAL;
      wr(at + 16'h40 + 16'(4 * i), {gap[23:0], 7'h0, 1'((i % 2 == 0) == first)});
    end
    wr(at + 16'h04, base[31:0]);
    wr(at + 16'h08, base[63:32]);
    wr(at + 16'h0C, 32'(cycle));
    wr(at + 16'h10, 32'h0);
    wr(at + 16'h14, 32'(len));
    wr(at, 32'h3);
  endtask

  task automatic rd(input logic [15:0] addr);
    int wait_cycles = 0;
    cfg_req.valid = 1'b1;
    cfg_req.write = 1'b0;
    cfg_req.addr  = addr;
    cfg_req.wdata = '0;
    do begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > READ_LIMIT) $fatal(1, "register read of %h never answered", addr);
    end while (!cfg_rsp.ready);
    if (cfg_rsp.err) begin
      $error("read %h answered with an error", addr);
      errors++;
    end
    reads++;
    #0.2;
    cfg_req = '0;
  endtask

  // The wait is filled with reads of list entries, cycle times and change
  // times of random gates, which take the list tables between edge jobs.
  task automatic wait_time(input longint t);
    logic [15:0] at;
    while (longint'(time_ns) < t) begin
      at = A_GATE + 16'($urandom_range(0, NUM_SGATES - 1) * 256);
      case ($urandom_range(
          0, 4
      ))
        0: rd(at + 16'h40 + 16'(4 * $urandom_range(0, 15)));
        1: rd(at + 16'h80 + 16'(4 * $urandom_range(0, 15)));
        2: rd(at + 16'h1C);
        3: rd(at + 16'h20);
        default: rd(at + 16'h18);
      endcase
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    longint t0;
    cfg_req   = '0;
    time_ns   = 64'd5_000_000;
    time_frac = 0;
    lists_set = 0;
    last_open = '0;
    rst_n     = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    do @(posedge clk); while (!init_done);

    // Every gate is enabled and closed until its first list starts.
    for (int g = 0; g < NUM_SGATES; g++) wr(A_GATE + 16'(g * 256), 32'h1);
    checking  = 1;

    // First lists, from the same base for every gate, well after the last
    // write.
    t0        = longint'(time_ns);
    cycle0    = LONG_ENTRY + (L1_LEN - 1) * INTERVAL;
    cycle1    = L1_LEN * INTERVAL;
    cycle2    = L2_LEN * INTERVAL;
    base1     = t0 + 200_000;
    change    = base1 + 10 * cycle1;
    lists_set = 1;
    $display("first lists from %0d ns", base1);
    for (int g = 0; g < NUM_SGATES; g++) begin
      write_list(g, L1_LEN, base1, (g == 0) ? cycle0 : cycle1, 1);
    end
    if (longint'(time_ns) > base1 - 10_000) $fatal(1, "first lists written too late");

    // The second lists are written while gates 1 to 63 switch together at
    // the interval, and the cycles after run with their changes pending.
    // Gate 0 takes its first list again from the end of its first cycle, so
    // that its list copy runs while the other gates switch.
    wait_time(base1 + 2 * INTERVAL + 1_000);
    $display("second lists, change at %0d ns", change);
    write_list(0, L1_LEN, base1, cycle0, 1);
    for (int g = 1; g < NUM_SGATES; g++) write_list(g, L2_LEN, change, cycle2, 0);
    if (longint'(time_ns) > change - 5_000) $fatal(1, "second lists written too late");
    if (longint'(time_ns) > base1 + cycle0) $fatal(1, "gate 0 list written too late");

    wait_time(change + L2_CYCLES * cycle2 + 100);
    checking = 0;

    $display("%0d gate samples checked, %0d switches, %0d register reads", checked, switches,
             reads);
    if (switches < (NUM_SGATES - 1) * (10 * L1_LEN + L2_CYCLES * L2_LEN)) begin
      $error("only %0d switches seen", switches);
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
