// ============================================================================
// tb_sgate_cut.sv : stream gate lists cut by their cycle end
// ============================================================================
`timescale 1ns / 1ps

module tb_sgate_cut;
  import rbt_pkg::*;
  import rbt_psfp_pkg::*;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  // Shortest stream gate interval and entry start before the cycle end
  localparam longint LIMIT = 500;

  localparam int MAX_LEN = 16;
  localparam int RUN_CYCLES = 40;
  localparam int WRITE_LIMIT = 2_000;
  localparam int READ_LIMIT = 10_000;
  localparam longint WATCHDOG = 400_000;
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

  logic [TIME_W-1:0] time_sched;

  always @(posedge clk) begin
    time_sched <= time_ns;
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
      .i_time_step(1'b0),
      .i_evt_valid(1'b0),
      .i_evt      ('0),
      .o_evt_valid(out_valid),
      .o_evt      (out_evt),
      .o_init_done(init_done),
      .i_cfg_req  (cfg_req),
      .o_cfg_rsp  (cfg_rsp),
      .o_irq_gate (irq_gate)
  );

  gate_state_t [NUM_SGATES-1:0] seen;
  assign seen = u_dut.gate_state;

  // --------------------------------------------------------------------------
  // Lists and reference
  // --------------------------------------------------------------------------
  // A list as written: entry intervals and open flags, length and cycle.
  typedef struct {
    longint gap[MAX_LEN];
    bit     open[MAX_LEN];
    int     len;
    longint cycle;
  } list_t;

  list_t  run_list  [NUM_SGATES];
  longint base;
  bit     lists_set;

  // The refusal rule, from the prefix sums of the used entries
  function automatic bit model_refused(list_t l);
    longint start = 0;
    if (l.len == 0 || l.len > MAX_LEN || l.cycle < LIMIT) return 1'b1;
    for (int i = 0; i < l.len; i++) begin
      if (l.gap[i] < LIMIT) return 1'b1;
      if (start > l.cycle - LIMIT && start < l.cycle) return 1'b1;
      start += l.gap[i];
    end
    return 1'b0;
  endfunction

  // Entries that start at or after the cycle end never run, and the entry
  // before them holds to the cycle end.
  function automatic bit model_open(int g, longint t);
    longint offset;
    longint start = 0;
    int     last = 0;
    if (!lists_set || t < base) return 1'b0;
    offset = (t - base) % run_list[g].cycle;
    for (int i = 0; i < run_list[g].len; i++) begin
      if (start > offset) break;
      last = i;
      start += run_list[g].gap[i];
    end
    return run_list[g].open[last];
  endfunction

  function automatic list_t make_list(input longint cycle, input int len, input longint gap0,
                                      input longint gap_rest);
    list_t l;
    l.cycle = cycle;
    l.len   = len;
    for (int i = 0; i < MAX_LEN; i++) begin
      l.gap[i]  = (i == 0) ? gap0 : gap_rest;
      l.open[i] = (i % 2 == 0);
    end
    return l;
  endfunction

  // --------------------------------------------------------------------------
  // Edge check, every gate in every cycle
  // --------------------------------------------------------------------------
  longint                  last_time;
  int                      errors = 0;
  longint                  checked = 0;
  longint                  switches = 0;
  longint                  reads = 0;
  int                      change_wait_max = 0;
  bit                      checking = 0;
  logic   [NUM_SGATES-1:0] last_open;

  always @(posedge clk) begin
    last_time <= longint'(time_ns);
  end

  always @(negedge clk) begin
    bit open_ref;
    if (rst_n && checking) begin
      for (int g = 0; g < NUM_SGATES; g++) begin
        open_ref = model_open(g, last_time);
        checked++;
        if (seen[g].open !== open_ref) begin
          errors++;
          if (errors <= 20) begin
            $error("gate %0d at time %0d: open %0d, expected %0d", g, longint'(time_ns),
                   seen[g].open, open_ref);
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
  // Writes answer within WRITE_LIMIT cycles, and the error flag is returned.
  task automatic reg_access(input logic [15:0] addr, input bit write, input logic [31:0] data,
                            input int limit, output bit err, output logic [31:0] rdata);
    int wait_cycles = 0;
    cfg_req.valid = 1'b1;
    cfg_req.write = write;
    cfg_req.addr  = addr;
    cfg_req.wdata = data;
    do begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > limit) $fatal(1, "register access to %h never answered", addr);
    end while (!cfg_rsp.ready);
    err   = cfg_rsp.err;
    rdata = cfg_rsp.rdata;
    #0.2;
    cfg_req = '0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data);
    bit          err;
    logic [31:0] rdata;
    reg_access(addr, 1'b1, data, WRITE_LIMIT, err, rdata);
    if (err) begin
      $error("write %h answered with an error", addr);
      errors++;
    end
  endtask

  // Entries past the length are written too, so that an entry the rule must
  // ignore holds an interval that would be refused if it were used.
  task automatic write_list(input int g, input list_t l, input longint at_base);
    logic   [15:0] at;
    bit            err;
    bit            refused;
    logic   [31:0] rdata;
    longint        wait_start;
    at = A_GATE + 16'(g * 256);
    for (int i = 0; i < MAX_LEN; i++) begin
      wr(at + 16'h40 + 16'(4 * i), {l.gap[i][23:0], 7'h0, l.open[i]});
    end
    wr(at + 16'h04, at_base[31:0]);
    wr(at + 16'h08, at_base[63:32]);
    wr(at + 16'h0C, 32'(l.cycle));
    wr(at + 16'h10, 32'h0);
    wr(at + 16'h14, 32'(l.len));
    wait_start = cyc;
    reg_access(at, 1'b1, 32'h3, WRITE_LIMIT, err, rdata);
    if (!err && cyc - wait_start > change_wait_max) change_wait_max = int'(cyc - wait_start);
    refused = model_refused(l);
    if (err !== refused) begin
      $error("gate %0d cycle %0d length %0d: CONFIG_CHANGE error %0d, expected %0d", g, l.cycle,
             l.len, err, refused);
      errors++;
    end

    // a refused change leaves nothing pending
    reg_access(at + 16'h18, 1'b0, '0, READ_LIMIT, err, rdata);
    if (err || rdata[0] !== !refused) begin
      $error("gate %0d: pending %0d after CONFIG_CHANGE, expected %0d", g, rdata[0], !refused);
      errors++;
    end
  endtask

  task automatic wait_time(input longint t);
    bit          err;
    logic [31:0] rdata;
    logic [15:0] at;
    while (longint'(time_ns) < t) begin
      at = A_GATE + 16'($urandom_range(0, NUM_SGATES - 1) * 256);
      if ($urandom_range(0, 1) == 0) begin
        reg_access(at + 16'h40 + 16'(4 * $urandom_range(0, 15)), 1'b0, '0, READ_LIMIT, err, rdata);
      end else begin
        reg_access(at + 16'h80 + 16'(4 * $urandom_range(0, 15)), 1'b0, '0, READ_LIMIT, err, rdata);
      end
      if (err) begin
        $error("read answered with an error");
        errors++;
      end
      reads++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    list_t refused_list[$];
    list_t near_list[5];
    longint t0;
    longint run_cycle;
    cfg_req   = '0;
    time_ns   = 64'd5_000_000;
    time_frac = 0;
    lists_set = 0;
    last_open = '0;
    rst_n     = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    do @(posedge clk); while (!init_done);

    for (int g = 0; g < NUM_SGATES; g++) wr(A_GATE + 16'(g * 256), 32'h1);
    checking = 1;

    // Refused lists: the last entry of the review case cut to 1 ns, a third
    // entry cut to 499 ns, the sixteenth entry cut to 1 ns, and a second
    // entry that starts 1 ns inside the window.
    refused_list.push_back(make_list(501, 2, 500, 500));
    refused_list.push_back(make_list(1_499, 3, 500, 500));
    refused_list.push_back(make_list(7_501, 16, 500, 500));
    refused_list.push_back(make_list(1_200, 2, 701, 500));
    t0 = longint'(time_ns) + 1_000_000;
    for (int g = 0; g < NUM_SGATES; g++) begin
      write_list(g, refused_list[g%refused_list.size()], t0);
    end
    $display("refused lists written on %0d gates", NUM_SGATES);

    // Accepted lists next to the limit: the last entry cut to exactly 500 ns,
    // an entry that starts at the cycle end and never runs, a second entry
    // that starts exactly 500 ns before the cycle end, an unused entry
    // beyond the length that would be refused, and sixteen entries with the
    // last cut to exactly 500 ns.
    near_list[0] = make_list(1_500, 3, 500, 500);
    near_list[0].gap[2] = 600;
    near_list[1] = make_list(1_000, 3, 500, 500);
    near_list[2] = make_list(1_200, 2, 700, 500);
    near_list[3] = make_list(1_001, 2, 500, 500);
    near_list[3].gap[2] = 1;
    near_list[4] = make_list(8_000, 16, 500, 500);
    run_cycle = 1_500;
    t0 = longint'(time_ns);
    base = t0 + 200_000;
    for (int g = 0; g < NUM_SGATES; g++) run_list[g] = near_list[g%5];
    foreach (near_list[i]) begin
      if (model_refused(near_list[i])) $fatal(1, "list %0d is not next to the limit", i);
    end
    lists_set = 1;
    for (int g = 0; g < NUM_SGATES; g++) write_list(g, run_list[g], base);
    if (longint'(time_ns) > base - 10_000) $fatal(1, "lists written too late");
    $display("accepted lists from %0d ns", base);

    wait_time(base + RUN_CYCLES * run_cycle);
    checking = 0;

    $display("%0d gate samples checked, %0d switches, %0d register reads", checked, switches,
             reads);
    $display("longest accepted CONFIG_CHANGE answer: %0d cycles", change_wait_max);
    if (switches < NUM_SGATES * RUN_CYCLES) begin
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
