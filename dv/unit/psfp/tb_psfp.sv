// ============================================================================
// tb_psfp.sv : unit testbench for filtering and policing
// ============================================================================
`timescale 1ns / 1ps

module tb_psfp;
  import rbt_pkg::*;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam int LATENCY = 7;
  localparam longint WATCHDOG = 400_000;
  localparam int NUM_COUNT = 5;
  localparam int C_MATCHING = 0;
  localparam int C_PASSING = 1;
  localparam int C_GATE_DROP = 2;
  localparam int C_SDU_DROP = 3;
  localparam int C_RED_DROP = 4;
  localparam int FRAC = 20;
  localparam longint unsigned ELAPSED_CAP = 64'hFFFF_FFFF;
  localparam longint unsigned REFILL_CAP = 64'h0004_0000_0000_0000;

  localparam logic [15:0] A_FILTER = 16'h0000;
  localparam logic [15:0] A_METER = 16'h8000;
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

  always #1.0415 clk = ~clk;

  always @(posedge clk) begin
    if (!rst_n) cyc <= 0;
    else cyc <= cyc + 1;
  end

  // about 2.083 ns a cycle: 2 ns plus 1 ns every 12th cycle
  always @(posedge clk) begin
    time_step <= 1'b0;
    time_frac <= (time_frac == 11) ? 0 : time_frac + 1;
    time_ns   <= time_ns + ((time_frac == 11) ? 3 : 2);
  end

  always @(posedge clk) begin
    if (cyc > WATCHDOG) begin
      $fatal(1, "watchdog: %0d cycles", cyc);
    end
  end

  // --------------------------------------------------------------------------
  // Unit under test
  // --------------------------------------------------------------------------
  logic     evt_valid;
  evt_t     evt;
  logic     out_valid;
  evt_t     out_evt;
  logic     init_done;
  cfg_req_t cfg_req;
  cfg_rsp_t cfg_rsp;
  logic     irq_gate;

  rbt_psfp u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_time_ns  (time_ns),
      .i_time_step(time_step),
      .i_evt_valid(evt_valid),
      .i_evt      (evt),
      .o_evt_valid(out_valid),
      .o_evt      (out_evt),
      .o_init_done(init_done),
      .i_cfg_req  (cfg_req),
      .o_cfg_rsp  (cfg_rsp),
      .o_irq_gate (irq_gate)
  );

  // --------------------------------------------------------------------------
  // Reference model state
  // --------------------------------------------------------------------------
  bit                    f_enable     [NUM_STREAMS];
  bit                    f_gate_used  [NUM_STREAMS];
  int                    f_gate       [NUM_STREAMS];
  bit                    f_meter_used [NUM_STREAMS];
  int                    f_meter      [NUM_STREAMS];
  bit                    f_block      [NUM_STREAMS];
  bit                    f_blocked    [NUM_STREAMS];
  int                    f_max_sdu    [NUM_STREAMS];
  int unsigned           f_count      [NUM_STREAMS] [NUM_COUNT];

  longint unsigned       m_cir        [ NUM_METERS];
  longint unsigned       m_eir        [ NUM_METERS];
  longint unsigned       m_cbs        [ NUM_METERS];
  longint unsigned       m_ebs        [ NUM_METERS];
  bit                    m_coupling   [ NUM_METERS];
  bit                    m_aware      [ NUM_METERS];
  bit                    m_drop_yellow[ NUM_METERS];
  bit                    m_mark_red   [ NUM_METERS];
  bit                    m_red        [ NUM_METERS];
  longint unsigned       m_bc         [ NUM_METERS];
  longint unsigned       m_be         [ NUM_METERS];
  longint unsigned       m_last       [ NUM_METERS];

  bit                    p_matched    [  NUM_PORTS];
  bit                    p_dropped    [  NUM_PORTS];
  bit                    p_ipv_valid  [  NUM_PORTS];
  logic            [2:0] p_ipv        [  NUM_PORTS];

  // stream gate model: open, IPV valid and IPV per gate
  bit                    g_open       [ NUM_SGATES];
  bit                    g_ipv_valid  [ NUM_SGATES];
  logic            [2:0] g_ipv        [ NUM_SGATES];

  int                    errors;
  int                    checked;
  int                    colors       [          3];

  function automatic void model_reset();
    for (int f = 0; f < NUM_STREAMS; f++) begin
      f_enable[f] = 0;
      f_gate_used[f] = 0;
      f_gate[f] = 0;
      f_meter_used[f] = 0;
      f_meter[f] = 0;
      f_block[f] = 0;
      f_blocked[f] = 0;
      f_max_sdu[f] = 0;
      for (int c = 0; c < NUM_COUNT; c++) f_count[f][c] = 0;
    end
    for (int m = 0; m < NUM_METERS; m++) begin
      m_cir[m] = 0;
      m_eir[m] = 0;
      m_cbs[m] = 0;
      m_ebs[m] = 0;
      m_coupling[m] = 0;
      m_aware[m] = 0;
      m_drop_yellow[m] = 0;
      m_mark_red[m] = 0;
      m_red[m] = 0;
      m_bc[m] = 0;
      m_be[m] = 0;
      m_last[m] = 0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      p_matched[p] = 0;
      p_dropped[p] = 0;
      p_ipv_valid[p] = 0;
      p_ipv[p] = 0;
    end
    for (int g = 0; g < NUM_SGATES; g++) begin
      g_open[g] = 1;
      g_ipv_valid[g] = 0;
      g_ipv[g] = 0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Reference meter, MEF 10.3 bandwidth profile in 2^-20 byte units
  // --------------------------------------------------------------------------
  // Returns 0 green, 1 yellow, 2 red.
  function automatic int meter_frame(int m, longint unsigned stamp, int length, bit dei,
                                     bit charge);
    longint unsigned elapsed;
    longint unsigned add_c;
    longint unsigned add_e;
    longint unsigned full_c;
    longint unsigned full_e;
    longint unsigned sum;
    longint unsigned overflow;
    longint unsigned frame;
    int              color;

    full_c  = m_cbs[m] << FRAC;
    full_e  = m_ebs[m] << FRAC;
    frame   = longint'(length) << FRAC;
    elapsed = stamp - m_last[m];
    if (elapsed > ELAPSED_CAP) elapsed = ELAPSED_CAP;
    add_c = elapsed * m_cir[m];
    add_e = elapsed * m_eir[m];
    if (add_c > REFILL_CAP) add_c = REFILL_CAP;
    if (add_e > REFILL_CAP) add_e = REFILL_CAP;
    m_last[m] = stamp;

    // token refill, committed overflow into excess when coupled
    sum       = m_bc[m] + add_c;
    overflow  = (sum > full_c) ? sum - full_c : 0;
    m_bc[m]   = (sum > full_c) ? full_c : sum;
    sum       = m_be[m] + add_e + (m_coupling[m] ? overflow : 0);
    m_be[m]   = (sum > full_e) ? full_e : sum;

    if (!charge) return 0;
    if (m_mark_red[m] && m_red[m]) begin
      color = 2;
    end else if ((!m_aware[m] || !dei) && frame <= m_bc[m]) begin
      color   = 0;
      m_bc[m] = m_bc[m] - frame;
    end else if (frame <= m_be[m]) begin
      color   = 1;
      m_be[m] = m_be[m] - frame;
    end else begin
      color = 2;
      if (m_mark_red[m]) m_red[m] = 1;
    end
    colors[color]++;
    return color;
  endfunction

  // --------------------------------------------------------------------------
  // Reference filter, applied in event order
  // --------------------------------------------------------------------------
  function automatic evt_t model_event(evt_t e, longint unsigned stamp);
    evt_t r;
    int   f;
    int   p;
    bit   prior;
    bit   matched;
    int   color;

    r     = e;
    f     = int'(e.handle);
    p     = int'(e.port);
    prior = (e.drop != DROP_NONE);

    if (e.kind == EVT_START) begin
      p_matched[p]   = 0;
      p_dropped[p]   = 0;
      p_ipv_valid[p] = 0;
      if (e.hit && f_enable[f]) begin
        p_matched[p] = 1;
        f_count[f][C_MATCHING]++;
        if (!prior) begin
          if (f_blocked[f] || (f_gate_used[f] && !g_open[f_gate[f]])) begin
            r.drop = DROP_FILTER;
            p_dropped[p] = 1;
            f_count[f][C_GATE_DROP]++;
          end else if (f_gate_used[f] && g_ipv_valid[f_gate[f]]) begin
            r.tclass = g_ipv[f_gate[f]];
            p_ipv_valid[p] = 1;
            p_ipv[p] = g_ipv[f_gate[f]];
          end
        end
      end
    end else if (e.kind == EVT_END) begin
      matched = e.hit && p_matched[p];
      if (p_dropped[p] && !prior) r.drop = DROP_FILTER;
      if (p_ipv_valid[p]) r.tclass = p_ipv[p];
      if (matched && !prior && !p_dropped[p]) begin
        if (f_max_sdu[f] != 0 && int'(e.length) > f_max_sdu[f]) begin
          r.drop = DROP_SDU;
          f_count[f][C_SDU_DROP]++;
          if (f_block[f]) f_blocked[f] = 1;
          if (f_meter_used[f]) void'(meter_frame(f_meter[f], stamp, int'(e.length), e.dei, 0));
        end else if (f_meter_used[f]) begin
          color = meter_frame(f_meter[f], stamp, int'(e.length), e.dei, 1);
          if (color == 0 || (color == 1 && !m_drop_yellow[f_meter[f]])) begin
            f_count[f][C_PASSING]++;
            if (color == 1) r.dei = 1'b1;
          end else begin
            r.drop = DROP_RED;
            f_count[f][C_RED_DROP]++;
          end
        end else begin
          f_count[f][C_PASSING]++;
        end
      end else if (matched && f_meter_used[f]) begin
        void'(meter_frame(f_meter[f], stamp, int'(e.length), e.dei, 0));
      end
      p_matched[p]   = 0;
      p_dropped[p]   = 0;
      p_ipv_valid[p] = 0;
    end
    return r;
  endfunction

  // --------------------------------------------------------------------------
  // Event driver and checker
  // --------------------------------------------------------------------------
  typedef struct {
    longint cycle;
    evt_t   evt;
    bit     care;
  } expect_t;

  expect_t expect_q   [          $];
  bit      skip_handle[NUM_STREAMS];

  always @(posedge clk) begin
    expect_t x;
    if (rst_n) begin
      if (expect_q.size() != 0 && expect_q[0].cycle < cyc) begin
        $error("event expected at cycle %0d is missing", expect_q[0].cycle);
        errors++;
        void'(expect_q.pop_front());
      end
      if (out_valid) begin
        if (expect_q.size() == 0 || expect_q[0].cycle != cyc) begin
          $error("unexpected event at cycle %0d", cyc);
          errors++;
        end else begin
          x = expect_q.pop_front();
          checked++;
          if (x.care && out_evt !== x.evt) begin
            $error(
                "cycle %0d port %0d handle %0d kind %0d: drop %0d/%0d tclass %0d/%0d dei %0d/%0d",
                cyc, x.evt.port, x.evt.handle, x.evt.kind, out_evt.drop, x.evt.drop,
                out_evt.tclass, x.evt.tclass, out_evt.dei, x.evt.dei);
            errors++;
          end
        end
      end
    end
  end

  task automatic send(input evt_t e);
    expect_t x;
    evt_valid = 1'b1;
    evt       = e;
    x.cycle   = cyc + LATENCY;
    x.evt     = model_event(e, longint'(cyc) + 1);
    x.care    = !skip_handle[e.handle];
    expect_q.push_back(x);
    @(posedge clk);
    #0.2;
    evt_valid = 1'b0;
    evt       = 'x;
  endtask

  task automatic idle(input int cycles);
    evt_valid = 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      #0.2;
    end
  endtask

  task automatic drain();
    idle(LATENCY + 4);
    if (expect_q.size() != 0) begin
      $error("%0d events never came out", expect_q.size());
      errors++;
      expect_q.delete();
    end
  endtask

  // --------------------------------------------------------------------------
  // Register access
  // --------------------------------------------------------------------------
  task automatic cfg_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    int wait_cycles;
    cfg_req.valid = 1'b1;
    cfg_req.write = write;
    cfg_req.addr  = addr;
    cfg_req.wdata = wdata;
    wait_cycles   = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > 2000) $fatal(1, "register access to %h never answered", addr);
    end while (!cfg_rsp.ready);
    rdata = cfg_rsp.rdata;
    err   = cfg_rsp.err;
    #0.2;
    cfg_req = '0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input bit expect_err = 0);
    logic [31:0] rdata;
    bit          err;
    cfg_access(1'b1, addr, data, rdata, err);
    if (err !== expect_err) begin
      $error("write %h: err %0d, expected %0d", addr, err, expect_err);
      errors++;
    end
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data, input bit expect_err = 0);
    bit err;
    cfg_access(1'b0, addr, '0, data, err);
    if (err !== expect_err) begin
      $error("read %h: err %0d, expected %0d", addr, err, expect_err);
      errors++;
    end
  endtask

  task automatic rd_check(input logic [15:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    rd(addr, data);
    if (data !== expected) begin
      $error("%s at %h: read %h, expected %h", what, addr, data, expected);
      errors++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Configuration through registers and model
  // --------------------------------------------------------------------------
  task automatic set_filter(input int f, input bit enable, input bit gate_used, input int gate,
                            input bit meter_used, input int meter, input bit block,
                            input int max_sdu);
    wr(A_FILTER + 16'(f * 32) + 16'h04, 32'(max_sdu));
    wr(A_FILTER + 16'(f * 32), {
       13'h0, 1'b0, block, 8'(meter), meter_used, 6'(gate), gate_used, enable});
    f_enable[f] = enable;
    f_gate_used[f] = gate_used;
    f_gate[f] = gate;
    f_meter_used[f] = meter_used;
    f_meter[f] = meter;
    f_block[f] = block;
    f_max_sdu[f] = max_sdu;
    f_blocked[f] = 0;
  endtask

  task automatic set_meter(input int m, input longint unsigned cir, input longint unsigned cbs,
                           input longint unsigned eir, input longint unsigned ebs,
                           input bit coupling, input bit aware, input bit drop_yellow,
                           input bit mark_red);
    logic [15:0] base;
    base = A_METER + 16'(m * 32);
    wr(base + 16'h00, 32'(cir));
    wr(base + 16'h08, 32'(eir));
    wr(base + 16'h10, {28'h0, mark_red, drop_yellow, aware, coupling});
    wr(base + 16'h04, 32'(cbs));
    wr(base + 16'h0C, 32'(ebs));
    m_cir[m] = cir;
    m_eir[m] = eir;
    m_cbs[m] = cbs;
    m_ebs[m] = ebs;
    m_coupling[m] = coupling;
    m_aware[m] = aware;
    m_drop_yellow[m] = drop_yellow;
    m_mark_red[m] = mark_red;
    m_red[m] = 0;
    m_bc[m] = cbs << FRAC;
    m_be[m] = ebs << FRAC;
  endtask

  task automatic check_counters(input int f);
    logic [31:0] data;
    string names[NUM_COUNT] = '{"MATCHING", "PASSING", "GATE_DROP", "SDU_DROP", "RED_DROP"};
    for (int c = 0; c < NUM_COUNT; c++) begin
      rd(A_FILTER + 16'(f * 32) + 16'(8 + 4 * c), data);
      if (data !== f_count[f][c]) begin
        $error("filter %0d %s: read %0d, expected %0d", f, names[c], data, f_count[f][c]);
        errors++;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Traffic
  // --------------------------------------------------------------------------
  bit   in_frame   [NUM_PORTS];
  evt_t frame_start[NUM_PORTS];
  int   handles    [        $];
  bit   port_paused[NUM_PORTS];

  function automatic evt_t new_start(int p);
    evt_t e;
    e = '0;
    e.kind = EVT_START;
    e.port = PORT_W'(p);
    e.hit = ($urandom_range(0, 9) != 0);
    e.handle = e.hit ? HANDLE_W'(handles[$urandom_range(0, handles.size()-1)]) :
        HANDLE_W'($urandom);
    e.mask = NUM_PORTS'($urandom) & ~(NUM_PORTS'(1) << p);
    e.vid = VID_W'($urandom);
    e.pcp = PCP_W'($urandom);
    e.dei = ($urandom_range(0, 3) == 0);
    e.tclass = CLASS_W'($urandom);
    e.rtag = $urandom_range(0, 1);
    e.seq_in = SEQ_W'($urandom);
    return e;
  endfunction

  // density in percent of cycles carrying an event
  task automatic traffic(input int events, input int density, input int max_len);
    evt_t e;
    int   p;
    int   sent;
    sent = 0;
    while (sent < events) begin
      if ($urandom_range(1, 100) > density) begin
        idle(1);
        continue;
      end
      p = $urandom_range(0, NUM_PORTS - 1);
      if (port_paused[p] && !in_frame[p]) begin
        idle(1);
        continue;
      end
      if (!in_frame[p]) begin
        e = new_start(p);
        frame_start[p] = e;
        in_frame[p] = 1;
      end else begin
        e = frame_start[p];
        e.kind = EVT_END;
        e.length = LEN_W'($urandom_range(60, max_len));
        if ($urandom_range(0, 19) == 0) e.drop = DROP_RX_ERR;
        in_frame[p] = 0;
      end
      send(e);
      sent++;
    end
    evt_valid = 1'b0;
  endtask

  // close every open frame
  task automatic finish_frames();
    evt_t e;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (in_frame[p]) begin
        e = frame_start[p];
        e.kind = EVT_END;
        e.length = LEN_W'($urandom_range(60, 1518));
        send(e);
        in_frame[p] = 0;
      end
    end
    drain();
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    evt_valid = 1'b0;
    cfg_req = '0;
    repeat (cycles) @(posedge clk);
    #0.2;
    rst_n = 1'b1;
    model_reset();
    expect_q.delete();
    for (int p = 0; p < NUM_PORTS; p++) in_frame[p] = 0;
  endtask

  task automatic wait_init();
    int cycles;
    cycles = 0;
    while (!init_done) begin
      @(posedge clk);
      cycles++;
      if (out_valid) begin
        $error("event out during initialization");
        errors++;
      end
    end
    #0.2;
    if (cycles > 2048) begin
      $error("initialization took %0d cycles", cycles);
      errors++;
    end
  endtask

  `include "tb_psfp_tests.svh"

endmodule
