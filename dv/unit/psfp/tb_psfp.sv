// ============================================================================
// tb_psfp.sv : unit testbench for filtering and policing
// ============================================================================
`timescale 1ns / 1ps

module tb_psfp;
  import rbt_pkg::*;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam int LATENCY = 6;
  localparam longint WATCHDOG = 1_500_000;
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
  longint              run_cycles = 0;
  logic   [TIME_W-1:0] time_ns;
  logic                time_step;
  int                  time_frac;

  always #1.0415 clk = ~clk;

  always @(posedge clk) begin
    if (!rst_n) cyc <= 0;
    else cyc <= cyc + 1;
  end

  // about 2.083 ns a cycle: 2 ns plus 1 ns every 12th cycle
  longint time_jump = 0;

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
    run_cycles <= run_cycles + 1;
    if (run_cycles > WATCHDOG) begin
      $fatal(1, "watchdog: %0d cycles", run_cycles);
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
      .i_time_raw (time_ns),
      .i_time_ns  (time_sched),
      .i_time_step(step_sched),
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
  bit                    f_enable         [NUM_STREAMS];
  bit                    f_gate_used      [NUM_STREAMS];
  int                    f_gate           [NUM_STREAMS];
  bit                    f_meter_used     [NUM_STREAMS];
  int                    f_meter          [NUM_STREAMS];
  bit                    f_block          [NUM_STREAMS];
  bit                    f_blocked        [NUM_STREAMS];
  int                    f_max_sdu        [NUM_STREAMS];
  int unsigned           f_count          [NUM_STREAMS] [NUM_COUNT];

  longint unsigned       m_cir            [ NUM_METERS];
  longint unsigned       m_eir            [ NUM_METERS];
  longint unsigned       m_cbs            [ NUM_METERS];
  longint unsigned       m_ebs            [ NUM_METERS];
  bit                    m_coupling       [ NUM_METERS];
  bit                    m_aware          [ NUM_METERS];
  bit                    m_drop_yellow    [ NUM_METERS];
  bit                    m_mark_red       [ NUM_METERS];
  bit                    m_red            [ NUM_METERS];
  longint unsigned       m_bc             [ NUM_METERS];
  longint unsigned       m_be             [ NUM_METERS];
  longint unsigned       m_last           [ NUM_METERS];

  bit                    p_matched        [  NUM_PORTS];
  bit                    p_dropped        [  NUM_PORTS];
  bit                    p_ipv_valid      [  NUM_PORTS];
  logic            [2:0] p_ipv            [  NUM_PORTS];
  // filter row taken at START
  int                    p_max_sdu        [  NUM_PORTS];
  bit                    p_block          [  NUM_PORTS];
  bit                    p_meter_used     [  NUM_PORTS];
  int                    p_meter          [  NUM_PORTS];

  // stream gate model: open, IPV valid and IPV per gate
  bit                    g_open           [ NUM_SGATES];
  bit                    g_ipv_valid      [ NUM_SGATES];
  logic            [2:0] g_ipv            [ NUM_SGATES];

  // stream gate lists: index 0 oper, 1 pending
  bit                    sg_enable        [ NUM_SGATES];
  bit                    sg_running       [ NUM_SGATES];
  bit                    sg_pending       [ NUM_SGATES];
  longint                sg_change        [ NUM_SGATES];
  longint                sg_base          [ NUM_SGATES] [        2];
  longint                sg_cycle         [ NUM_SGATES] [        2];
  longint                sg_ext           [ NUM_SGATES] [        2];
  int                    sg_len           [ NUM_SGATES] [        2];
  bit                    sg_e_open        [ NUM_SGATES] [        2] [SGATE_LIST_LEN];
  bit                    sg_e_ipv_v       [ NUM_SGATES] [        2] [SGATE_LIST_LEN];
  logic            [2:0] sg_e_ipv         [ NUM_SGATES] [        2] [SGATE_LIST_LEN];
  longint                sg_e_gap         [ NUM_SGATES] [        2] [SGATE_LIST_LEN];
  longint                gate_quiet_until;
  longint                hold_from;
  longint                hold_to;
  longint                hold_at;
  bit                    sg_admin_open    [ NUM_SGATES];
  bit                    sg_admin_ipv_v   [ NUM_SGATES];
  logic            [2:0] sg_admin_ipv     [ NUM_SGATES];
  int                    irq_count;
  int                    ipv_count;
  int                    held_samples;

  int                    errors;
  int                    checked;
  int                    colors           [          3];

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
      sg_enable[g] = 0;
      sg_admin_open[g] = 1;
      sg_admin_ipv_v[g] = 0;
      sg_admin_ipv[g] = 0;
      sg_running[g] = 0;
      sg_pending[g] = 0;
    end
    gate_quiet_until = 0;
    hold_from = 0;
    hold_to = -1;
    hold_at = 0;
  endfunction

  // gate change interrupts
  always @(posedge clk) begin
    if (!rst_n) irq_count <= 0;
    else if (irq_gate) irq_count <= irq_count + 1;
  end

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
  // Reference stream gate
  // --------------------------------------------------------------------------
  // entry of list l at a position in its cycle, the last one holding
  function automatic int entry_at(int g, int l, longint position);
    longint start;
    start = 0;
    for (int i = 0; i < sg_len[g][l]; i++) begin
      if (i == sg_len[g][l] - 1 || position < start + sg_e_gap[g][l][i]) return i;
      start += sg_e_gap[g][l][i];
    end
    return 0;
  endfunction

  // entry of list l that holds time t
  function automatic int gate_entry(int g, int l, longint t);
    longint position;
    position = (t - sg_base[g][l]) % sg_cycle[g][l];
    if (position < 0) position += sg_cycle[g][l];
    return entry_at(g, l, position);
  endfunction

  // open, IPV valid, IPV, list and entry at time t
  function automatic logic [9:0] gate_at(int g, longint t);
    int l;
    int i;
    if (!sg_enable[g]) return {1'b1, 1'b0, 3'h0, 5'h1F};
    if (sg_pending[g] && t >= sg_change[g]) l = 1;
    else if (sg_running[g]) l = 0;
    else return {sg_admin_open[g], sg_admin_ipv_v[g], sg_admin_ipv[g], 5'h1E};
    i = gate_entry(g, l, t);

    // When the next cycle would begin less than the oper extension before
    // the change, the cycle before it runs on to the change. Its entries keep
    // their own lengths past the nominal end, and the last one holds.
    if (l == 0 && sg_pending[g]) begin
      longint start;
      start = t - ((t - sg_base[g][0]) % sg_cycle[g][0]);
      if (t < sg_base[g][0] && (t - sg_base[g][0]) % sg_cycle[g][0] != 0) begin
        start -= sg_cycle[g][0];
      end
      if (sg_change[g] < start + sg_ext[g][0]) begin
        i = entry_at(g, 0, t - (start - sg_cycle[g][0]));
      end
    end
    return {sg_e_open[g][l][i], sg_e_ipv_v[g][l][i], sg_e_ipv[g][l][i], 1'(l), 4'(i)};
  endfunction

  // A gate whose state can change within the margin of now is not sampled.
  function automatic bit gate_settled(int g, longint t);
    longint margin = 8;
    longint at;
    if (t >= hold_from && t <= hold_to) begin
      at = hold_at;
    end else if (t <= gate_quiet_until) begin
      return 0;
    end else begin
      at = t;
    end
    return gate_at(g, at - margin) == gate_at(g, at) && gate_at(g, at + margin) == gate_at(g, at);
  endfunction

  // Right after a time step a restarting gate holds the state it had.
  function automatic void gate_sample(int g, longint t);
    logic [9:0] state;
    if (t >= hold_from && t <= hold_to) held_samples++;
    state          = gate_at(g, (t >= hold_from && t <= hold_to) ? hold_at : t);
    g_open[g]      = state[9];
    g_ipv_valid[g] = state[8];
    g_ipv[g]       = state[7:5];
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
      if (e.hit && f_enable[f] && f_gate_used[f]) gate_sample(f_gate[f], longint'(time_ns));
      if (e.hit && f_enable[f]) begin
        p_matched[p]    = 1;
        p_max_sdu[p]    = f_max_sdu[f];
        p_block[p]      = f_block[f];
        p_meter_used[p] = f_meter_used[f];
        p_meter[p]      = f_meter[f];
        f_count[f][C_MATCHING]++;
        if (!prior) begin
          if (f_blocked[f] || (f_gate_used[f] && !g_open[f_gate[f]])) begin
            r.drop = DROP_FILTER;
            p_dropped[p] = 1;
            f_count[f][C_GATE_DROP]++;
          end else if (f_gate_used[f] && g_ipv_valid[f_gate[f]]) begin
            r.tclass = g_ipv[f_gate[f]];
            ipv_count++;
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
        if (p_max_sdu[p] != 0 && int'(e.length) > p_max_sdu[p]) begin
          r.drop = DROP_SDU;
          f_count[f][C_SDU_DROP]++;
          if (p_block[p]) f_blocked[f] = 1;
          if (p_meter_used[p]) void'(meter_frame(p_meter[p], stamp, int'(e.length), e.dei, 0));
        end else if (p_meter_used[p]) begin
          color = meter_frame(p_meter[p], stamp, int'(e.length), e.dei, 1);
          if (color == 0 || (color == 1 && !m_drop_yellow[p_meter[p]])) begin
            f_count[f][C_PASSING]++;
            if (color == 1) r.dei = 1'b1;
          end else begin
            r.drop = DROP_RED;
            f_count[f][C_RED_DROP]++;
          end
        end else begin
          f_count[f][C_PASSING]++;
        end
      end else if (matched && p_meter_used[p]) begin
        void'(meter_frame(p_meter[p], stamp, int'(e.length), e.dei, 0));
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

  // The entry arbiter never issues the END of a port in the cycle after the
  // START of that port (Microarchitecture, Event Pipeline).
  longint last_start_cycle = -10;
  int     last_start_port = -1;

  task automatic send(input evt_t e);
    expect_t x;
    if (e.kind == EVT_END && int'(e.port) == last_start_port && last_start_cycle == cyc - 1) begin
      idle(1);
    end
    if (e.kind == EVT_START) begin
      last_start_cycle = cyc;
      last_start_port  = int'(e.port);
    end
    evt_valid = 1'b1;
    evt       = e;
    x.cycle   = cyc + LATENCY;
    x.evt     = model_event(e, longint'(cyc));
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
    if (e.hit && f_enable[e.handle] && f_gate_used[e.handle] && !gate_settled(
            f_gate[e.handle], longint'(time_ns)
        )) begin
      e.hit = 1'b0;
    end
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
    set_meter(m, cir, $urandom_range(0, 1) ? $urandom_range(0, 3000) : $urandom_range(0, 200000),
              eir, $urandom_range(0, 1) ? $urandom_range(0, 3000) : $urandom_range(0, 200000),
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
    longint unsigned profile[11][4] = '{
        '{64'd2_700_000, 64'd3_000, 64'd1_000_000, 64'd6_000},
        '{64'd500_000, 64'd20_000, 64'd500_000, 64'd20_000},
        '{64'd10_000_000, 64'd1_518, 64'd0, 64'd0},
        '{64'd0, 64'd0, 64'd5_000_000, 64'd10_000},
        '{64'd1, 64'd100_000, 64'd1, 64'd100_000},
        '{64'd4_000_000, 64'd64, 64'd4_000_000, 64'd16_777_215},
        '{64'hFFFF_FFFF, 64'd1_600, 64'hFFFF_FFFF, 64'd1_600},
        '{64'd20_000_000, 64'd9_000, 64'd10_000_000, 64'd3_000},
        '{64'd100_000, 64'd2_000, 64'd0, 64'd4_000},
        '{64'd7_000_000, 64'd16_777_215, 64'd7_000_000, 64'd0},
        '{64'd2_000_000, 64'd100, 64'd0, 64'd2_000}
    };
    for (int mode = 0; mode < 8; mode++) begin
      handles.delete();
      for (int i = 0; i < 11; i++) begin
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

    // RED_STATE reads back and a written 0 clears it
    for (int m = 100; m < 103; m++) begin
      logic [3:0] flags;
      flags = {m_mark_red[m], m_drop_yellow[m], m_aware[m], m_coupling[m]};
      if (!m_red[m]) $display("meter %0d not in the red state", m);
      rd_check(A_METER + 16'(m * 32) + 16'h10, {27'h0, m_red[m], flags}, "METER_CFG");
      wr(A_METER + 16'(m * 32) + 16'h10, {27'h0, 1'b1, flags});
      rd_check(A_METER + 16'(m * 32) + 16'h10, {27'h0, m_red[m], flags}, "METER_CFG");
      wr(A_METER + 16'(m * 32) + 16'h10, {27'h0, 1'b0, flags});
      m_red[m] = 0;
      rd_check(A_METER + 16'(m * 32) + 16'h10, {28'h0, flags}, "METER_CFG cleared");
    end
    traffic(1000, 40, 1518);
    finish_frames();
    foreach (handles[i]) check_counters(handles[i]);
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
  // Events of one stream in consecutive cycles, with hand-computed counts
  // --------------------------------------------------------------------------
  function automatic evt_t one_event(input evt_kind_e kind, input int p, input int f,
                                     input int length, input drop_e drop);
    evt_t e;
    e        = '0;
    e.kind   = kind;
    e.port   = PORT_W'(p);
    e.hit    = 1'b1;
    e.handle = HANDLE_W'(f);
    e.length = LEN_W'(length);
    e.drop   = drop;
    return e;
  endfunction

  task automatic expect_counts(input int f, input int unsigned matching, input int unsigned passing,
                               input int unsigned gate_drop, input int unsigned sdu_drop,
                               input int unsigned red_drop);
    int unsigned want[NUM_COUNT];
    want = '{matching, passing, gate_drop, sdu_drop, red_drop};
    for (int c = 0; c < NUM_COUNT; c++) begin
      if (f_count[f][c] != want[c]) begin
        $error("filter %0d counter %0d: model %0d, by hand %0d", f, c, f_count[f][c], want[c]);
        errors++;
      end
    end
    check_counters(f);
  endtask

  task automatic test_one_stream();
    handles.delete();

    // an oversize END blocks the filter for the START right behind it
    set_filter(320, 1, 0, 0, 0, 0, 1, 500);
    send(one_event(EVT_START, 0, 320, 0, DROP_NONE));
    send(one_event(EVT_END, 0, 320, 800, DROP_NONE));
    send(one_event(EVT_START, 1, 320, 0, DROP_NONE));
    send(one_event(EVT_END, 1, 320, 100, DROP_NONE));
    drain();
    expect_counts(320, 2, 0, 1, 1, 0);

    // two ENDs on one meter in consecutive cycles, no refill
    set_meter(12, 0, 1000, 0, 0, 0, 0, 0, 0);
    set_filter(321, 1, 0, 0, 1, 12, 0, 0);
    set_filter(322, 1, 0, 0, 1, 12, 0, 500);
    send(one_event(EVT_START, 2, 321, 0, DROP_NONE));
    send(one_event(EVT_START, 3, 321, 0, DROP_NONE));
    send(one_event(EVT_END, 2, 321, 600, DROP_NONE));
    send(one_event(EVT_END, 3, 321, 600, DROP_NONE));

    // an SDU drop takes no tokens from the END behind it
    send(one_event(EVT_START, 4, 322, 0, DROP_NONE));
    send(one_event(EVT_START, 5, 321, 0, DROP_NONE));
    send(one_event(EVT_END, 4, 322, 600, DROP_NONE));
    send(one_event(EVT_END, 5, 321, 300, DROP_NONE));

    // END of a port as close behind its START as the entry arbiter allows
    send(one_event(EVT_START, 6, 321, 0, DROP_NONE));
    idle(1);
    send(one_event(EVT_END, 6, 321, 100, DROP_NONE));
    send(one_event(EVT_START, 6, 321, 0, DROP_NONE));
    idle(1);
    send(one_event(EVT_END, 6, 321, 60, DROP_NONE));
    send(one_event(EVT_START, 7, 321, 0, DROP_NONE));
    idle(1);
    send(one_event(EVT_END, 7, 321, 60, DROP_RX_ERR));
    drain();
    expect_counts(321, 6, 3, 0, 0, 2);
    expect_counts(322, 1, 0, 0, 1, 0);

    // two ENDs on a meter of one frame, 1 to 8 cycles apart: the second is red
    set_filter(323, 1, 0, 0, 1, 13, 0, 0);
    for (int d = 1; d <= 8; d++) begin
      set_meter(13, 0, 1000, 0, 0, 0, 0, 0, 0);
      send(one_event(EVT_START, 0, 323, 0, DROP_NONE));
      send(one_event(EVT_START, 1, 323, 0, DROP_NONE));
      send(one_event(EVT_END, 0, 323, 1000, DROP_NONE));
      idle(d - 1);
      send(one_event(EVT_END, 1, 323, 1000, DROP_NONE));
      drain();
    end
    expect_counts(323, 16, 8, 0, 0, 8);
    wr(A_FILTER + 16'd320 * 32, 32'h0002_0001);
    f_blocked[320] = 0;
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
  // The cycle counter is moved close to the wrap of its low half, so the
  // elapsed time crosses it.
  task automatic test_counter_wrap();
    handles.delete();
    set_meter(60, 1_500_000, 3_000, 800_000, 3_000, 1, 0, 0, 0);
    set_filter(700, 1, 0, 0, 1, 60, 0, 0);
    handles.push_back(700);
    drain();
    force u_dut.u_meter.stamp_low_r = 32'hFFFF_E000;
    cyc = 64'h0000_0000_FFFF_E000;
    #0.1;
    release u_dut.u_meter.stamp_low_r;
    traffic(6000, 40, 1518);
    finish_frames();
    check_counters(700);
  endtask

  task automatic test_reset();
    logic [31:0] data;
    handles.delete();
    set_meter(40, 1_000_000, 2_000, 1_000_000, 2_000, 0, 0, 0, 0);
    set_filter(500, 1, 0, 0, 1, 40, 1, 800);
    handles.push_back(500);
    fork
      traffic(100_000, 80, 1518);
    join_none
    repeat (333) @(posedge clk);
    disable fork;
    do_reset(3);
    if (out_valid) begin
      $error("event out in the cycle after reset");
      errors++;
    end

    // a read waiting from reset is served in the first cycle after initialization
    fork
      wait_init();
      rd_check(A_FILTER + 16'd500 * 32, 32'h0, "FILTER_CFG after reset");
    join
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
  // Stream gates
  // --------------------------------------------------------------------------
  typedef struct {
    bit         open;
    bit         ipv_valid;
    logic [2:0] ipv;
    int         gap;
  } sg_entry_t;

  task automatic sg_ctrl(input int g, input bit enable, input bit open, input bit ipv_valid,
                         input logic [2:0] ipv);
    wr(A_GATE + 16'(g * 256), {25'h0, ipv_valid, ipv, open, 1'b0, enable});
    sg_enable[g]      = enable;
    sg_admin_open[g]  = open;
    sg_admin_ipv_v[g] = ipv_valid;
    sg_admin_ipv[g]   = ipv;
  endtask

  // retire a change whose time has passed
  function automatic void sg_retire(int g);
    if (sg_pending[g] && longint'(time_ns) > sg_change[g]) begin
      sg_base[g][0]  = sg_base[g][1];
      sg_cycle[g][0] = sg_cycle[g][1];
      sg_ext[g][0]   = sg_ext[g][1];
      sg_len[g][0]   = sg_len[g][1];
      for (int i = 0; i < SGATE_LIST_LEN; i++) begin
        sg_e_open[g][0][i]  = sg_e_open[g][1][i];
        sg_e_ipv_v[g][0][i] = sg_e_ipv_v[g][1][i];
        sg_e_ipv[g][0][i]   = sg_e_ipv[g][1][i];
        sg_e_gap[g][0][i]   = sg_e_gap[g][1][i];
      end
      sg_running[g] = 1;
      sg_pending[g] = 0;
    end
  endfunction

  task automatic sg_list(input int g, input sg_entry_t list[$], input longint base,
                         input longint cycle, input longint ext = 0);
    logic   [15:0] at;
    longint        now;
    at = A_GATE + 16'(g * 256);
    foreach (list[i]) begin
      wr(at + 16'h40 + 16'(4 * i), {
         list[i].gap[23:0], 3'h0, list[i].ipv_valid, list[i].ipv, list[i].open});
    end
    wr(at + 16'h04, base[31:0]);
    wr(at + 16'h08, base[63:32]);
    wr(at + 16'h0C, 32'(cycle));
    wr(at + 16'h10, 32'(ext));
    wr(at + 16'h14, 32'(list.size()));
    sg_retire(g);
    now = longint'(time_ns);
    wr(at, {25'h0, sg_admin_ipv_v[g], sg_admin_ipv[g], sg_admin_open[g], 1'b1, sg_enable[g]});
    sg_base[g][1]  = base;
    sg_cycle[g][1] = cycle;
    sg_ext[g][1]   = ext;
    sg_len[g][1]   = list.size();
    foreach (list[i]) begin
      sg_e_open[g][1][i]  = list[i].open;
      sg_e_ipv_v[g][1][i] = list[i].ipv_valid;
      sg_e_ipv[g][1][i]   = list[i].ipv;
      sg_e_gap[g][1][i]   = list[i].gap;
    end
    sg_pending[g] = 1;
    sg_change[g]  = (base > now) ? base : base + ((now - base + cycle - 1) / cycle) * cycle;
  endtask

  task automatic test_gate_registers();
    logic [31:0] data;
    rd_check(A_GATE + 16'd10 * 256, 32'h4, "SG_CTRL reset");
    rd_check(A_GATE + 16'd10 * 256 + 16'h18, 32'h4, "SG_STATUS reset");
    rd_check(A_GATE + 16'd63 * 256 + 16'h14, 32'h0, "SG_LEN reset");
    wr(A_GATE + 16'd10 * 256 + 16'h18, 32'h0, 1);
    wr(A_GATE + 16'd10 * 256 + 16'h80, 32'h0, 1);
    rd(A_GATE + 16'd10 * 256 + 16'h28, data, 1);
    rd(A_GATE + 16'd10 * 256 + 16'hC0, data, 1);

    // refused changes
    wr(A_GATE + 16'd10 * 256 + 16'h14, 32'h2);
    wr(A_GATE + 16'd10 * 256, 32'h6, 1);
    wr(A_GATE + 16'd10 * 256 + 16'h0C, 32'd1000);
    wr(A_GATE + 16'd10 * 256 + 16'h14, 32'h0);
    wr(A_GATE + 16'd10 * 256, 32'h6, 1);
    wr(A_GATE + 16'd10 * 256 + 16'h14, 32'h2);
    wr(A_GATE + 16'd10 * 256 + 16'h40, {24'd600, 8'h01});
    wr(A_GATE + 16'd10 * 256 + 16'h44, {24'd499, 8'h00});
    wr(A_GATE + 16'd10 * 256, 32'h6, 1);
    wr(A_GATE + 16'd10 * 256 + 16'h44, {24'd500, 8'h00});
    wr(A_GATE + 16'd10 * 256 + 16'h0C, 32'd499);
    wr(A_GATE + 16'd10 * 256, 32'h6, 1);
    wr(A_GATE + 16'd10 * 256 + 16'h0C, 32'd1000);
    wr(A_GATE + 16'd10 * 256 + 16'h14, 32'd17);
    wr(A_GATE + 16'd10 * 256, 32'h6, 1);
    rd_check(A_GATE + 16'd10 * 256 + 16'h14, 32'd17, "SG_LEN");
    rd_check(A_GATE + 16'd10 * 256 + 16'h0C, 32'd1000, "SG_CYCLE");
    rd_check(A_GATE + 16'd10 * 256 + 16'h18, 32'h4, "SG_STATUS after refusals");
    wr(A_GATE + 16'd10 * 256 + 16'h48, 32'h1234_561F);
    rd_check(A_GATE + 16'd10 * 256 + 16'h48, 32'h1234_561F, "SG_ADMIN");
    wr(A_GATE + 16'd10 * 256 + 16'h10, 32'd77);
    wr(A_GATE + 16'd10 * 256 + 16'h20, 32'h0, 1);
    wr(A_GATE + 16'd10 * 256 + 16'h1C, 32'h0, 1);
    wr(A_GATE + 16'd10 * 256 + 16'h04, 32'hCAFE_F00D);
    wr(A_GATE + 16'd10 * 256 + 16'h08, 32'h0000_1234);
    rd_check(A_GATE + 16'd10 * 256 + 16'h04, 32'hCAFE_F00D, "SG_BASE_LO");
    rd_check(A_GATE + 16'd10 * 256 + 16'h08, 32'h0000_1234, "SG_BASE_HI");
    rd_check(A_GATE + 16'd10 * 256 + 16'h10, 32'd77, "SG_CYCLE_EXT");
  endtask

  task automatic test_gates();
    sg_entry_t        list_a     [$];
    sg_entry_t        list_b     [$];
    sg_entry_t        list_c     [$];
    longint           base;
    longint           now;
    logic      [31:0] data;
    int               irq_before;

    list_a = '{'{1, 1, 3'd5, 3000}, '{0, 0, 3'd0, 2000}, '{1, 0, 3'd0, 2500}, '{1, 1, 3'd2, 2500}};
    list_b = '{'{0, 0, 3'd0, 1500}, '{1, 1, 3'd7, 1500}, '{1, 0, 3'd0, 900}};
    list_c = '{
        '{1, 1, 3'd1, 4000},
        '{0, 0, 3'd0, 1000},
        '{1, 1, 3'd6, 4000},
        '{0, 0, 3'd0, 500},
        '{1, 0, 3'd0, 500}
    };

    handles.delete();
    set_meter(50, 3_000_000, 3_000, 1_000_000, 3_000, 1, 0, 0, 0);
    set_filter(600, 1, 1, 10, 0, 0, 0, 0);
    set_filter(601, 1, 1, 10, 1, 50, 1, 1000);
    set_filter(602, 1, 0, 0, 0, 0, 0, 0);
    set_filter(603, 1, 1, 11, 0, 0, 0, 0);
    set_filter(604, 1, 1, 12, 0, 0, 0, 0);
    handles = '{600, 601, 602, 603, 604};

    // gate 10 starts closed, gate 12 disabled with a list
    sg_ctrl(10, 1, 0, 0, 0);
    sg_ctrl(11, 1, 1, 1, 3'd4);
    traffic(400, 50, 1518);
    irq_before = irq_count;
    now = longint'(time_ns);
    base = now + 20_000;
    sg_list(10, list_a, base, 10_000);
    sg_list(11, list_b, now - 777_777, 5_000);
    sg_list(12, list_c, now + 3_000, 10_000);

    // frozen while pending
    rd_check(A_GATE + 16'd10 * 256 + 16'h18, 32'h1, "SG_STATUS pending closed");
    rd_check(A_GATE + 16'd10 * 256 + 16'h20, base[31:0], "SG_CHANGE_LO");
    rd_check(A_GATE + 16'd10 * 256 + 16'h24, base[63:32], "SG_CHANGE_HI");
    wr(A_GATE + 16'd10 * 256 + 16'h40, 32'h0, 1);
    wr(A_GATE + 16'd10 * 256 + 16'h0C, 32'h0, 1);
    wr(A_GATE + 16'd10 * 256, 32'h3, 1);

    traffic(30_000, 50, 1518);
    finish_frames();
    foreach (handles[i]) check_counters(handles[i]);
    sg_retire(10);
    sg_retire(11);
    sg_retire(12);
    if (irq_count - irq_before != 3) begin
      $error("%0d gate interrupts, expected 3", irq_count - irq_before);
      errors++;
    end
    rd_check(A_GATE + 16'd10 * 256 + 16'h1C, 32'd10_000, "SG_OPER_CYCLE");
    rd_check(A_GATE + 16'd10 * 256 + 16'h84, {24'd2000, 8'h0}, "SG_OPER[1]");
    rd_check(A_GATE + 16'd11 * 256 + 16'h84, {24'd1500, 8'h1F}, "SG_OPER[1]");
    rd(A_GATE + 16'd10 * 256 + 16'h18, data);
    if (data[0] || data[1]) begin
      $error("gate 10 status %h after the change", data);
      errors++;
    end

    // swap gate 10 to a new list under traffic, at its next cycle boundary
    fork
      traffic(20_000, 50, 1518);
      begin
        repeat (3000) @(posedge clk);
        while (((longint'(time_ns) - base) % 10_000) < 3_000 ||
               ((longint'(time_ns) - base) % 10_000) > 6_000) begin
          @(posedge clk);
        end
        #0.2;
        sg_list(10, list_c, base, 10_000);
      end
    join
    finish_frames();
    foreach (handles[i]) check_counters(handles[i]);

    // time steps, forward and back
    // and back before the list bases, with a change pending on gate 11
    now = longint'(time_ns);
    sg_list(11, list_a, now + 5_000_000, 10_000);
    for (int step = 0; step < 3; step++) begin
      fork
        traffic(8_000, 50, 1518);
        begin
          repeat (2000) @(posedge clk);
          sg_retire(10);
          case (step)
            0: time_jump = 64'sd1_234_567;
            1: time_jump = -64'sd345_678;
            default: time_jump = -64'sd1_900_000;
          endcase
          gate_quiet_until = longint'(time_ns) + time_jump + 4_000;
          hold_at = longint'(time_ns) - 1;
          hold_from = longint'(time_ns) + time_jump;
          hold_to = hold_from + 120;
        end
      join
      finish_frames();
      foreach (handles[i]) check_counters(handles[i]);
    end
    rd(A_GATE + 16'd11 * 256 + 16'h18, data);
    if (data[1:0] != 2'b01) begin
      $error("gate 11 status %h, expected pending and not restarting", data);
      errors++;
    end
    rd_check(A_GATE + 16'd11 * 256 + 16'h20, sg_change[11][31:0], "SG_CHANGE_LO kept");

    // disabled gates are open without IPV
    sg_ctrl(10, 0, 0, 0, 0);
    sg_ctrl(11, 0, 0, 0, 0);
    traffic(2000, 50, 1518);
    finish_frames();
    foreach (handles[i]) check_counters(handles[i]);
    $display("gate drops %0d %0d %0d %0d, IPV classes %0d", f_count[600][C_GATE_DROP],
             f_count[601][C_GATE_DROP], f_count[603][C_GATE_DROP], f_count[604][C_GATE_DROP],
             ipv_count);
  endtask

  // change times off the cycle boundary: extended and shortened cycles
  task automatic test_gate_changes();
    sg_entry_t list_d[$];
    sg_entry_t list_e[$];
    sg_entry_t list_f[$];
    longint    base;
    longint    start;

    list_d = '{'{1, 1, 3'd3, 3000}, '{0, 0, 3'd0, 3000}, '{1, 0, 3'd0, 4000}};
    list_e = '{'{1, 1, 3'd1, 2000}, '{1, 1, 3'd6, 3000}};

    // Entries 3 and 4 lie past the nominal cycle end, so they run only in
    // the cycle that the change extends.
    list_f = '{
        '{1, 1, 3'd2, 3000},
        '{0, 0, 3'd0, 3000},
        '{1, 0, 3'd0, 3000},
        '{0, 0, 3'd0, 2000},
        '{1, 1, 3'd4, 1500}
    };
    set_filter(610, 1, 1, 20, 0, 0, 0, 0);
    set_filter(611, 1, 1, 21, 0, 0, 0, 0);
    set_filter(612, 1, 1, 22, 0, 0, 0, 0);
    handles = '{610, 611, 612, 602};
    sg_ctrl(20, 1, 1, 0, 0);
    sg_ctrl(21, 1, 1, 0, 0);
    sg_ctrl(22, 1, 1, 0, 0);
    base = longint'(time_ns) + 5_000;
    sg_list(20, list_d, base, 10_000, 4_000);
    sg_list(21, list_d, base, 10_000, 4_000);
    sg_list(22, list_f, base, 9_000, 4_000);
    traffic(3000, 50, 1518);
    sg_retire(20);
    sg_retire(21);
    sg_retire(22);

    start = base + ((longint'(time_ns) - base) / 10_000 + 4) * 10_000;
    sg_list(20, list_e, start + 2_500, 5_000);
    sg_list(21, list_e, start + 6_000, 5_000);
    start = base + ((longint'(time_ns) - base) / 9_000 + 4) * 9_000;
    sg_list(22, list_e, start + 3_700, 5_000);
    traffic(12_000, 50, 1518);
    finish_frames();
    foreach (handles[i]) check_counters(handles[i]);
  endtask

  // every gate runs a list of its own, then all restart after a step
  task automatic test_many_gates();
    sg_entry_t list[$];
    longint    cycle;
    longint    now;
    handles.delete();
    now = longint'(time_ns);
    for (int g = 0; g < NUM_SGATES; g++) begin
      if (sg_pending[g]) continue;
      list.delete();
      cycle = 0;
      for (int i = 0; i < $urandom_range(1, 16); i++) begin
        list.push_back('{$urandom_range(0, 3) != 0, $urandom_range(0, 1), 3'($urandom),
                       $urandom_range(2_500, 8_000)});
        cycle += list[i].gap;
      end
      cycle += $urandom_range(
          0, 1
      ) ? -longint'($urandom_range(
          0, 2_000
      )) : $urandom_range(
          0, 2_000
      );
      set_filter(800 + g, 1, 1, g, 0, 0, 0, 0);
      handles.push_back(800 + g);
      sg_ctrl(g, 1, $urandom_range(0, 1), 0, 0);
      sg_list(g, list, now + longint'($urandom_range(0, 40_000)) - 20_000, cycle);
    end
    traffic(20_000, 50, 1518);
    fork
      traffic(20_000, 50, 1518);
      begin
        repeat (3000) @(posedge clk);
        for (int g = 0; g < NUM_SGATES; g++) sg_retire(g);
        time_jump = 64'sd10_000_000;
        gate_quiet_until = longint'(time_ns) + time_jump + 25_000;
        hold_at = longint'(time_ns) - 1;
        hold_from = longint'(time_ns) + time_jump;
        hold_to = hold_from + 120;
      end
    join
    finish_frames();
    foreach (handles[i]) check_counters(handles[i]);
  endtask

  // counter reads wait for the datapath and never go backwards
  task automatic test_reads_under_traffic();
    logic [31:0] data;
    logic [31:0] last;
    handles.delete();
    set_meter(70, 2_000_000, 3_000, 1_000_000, 3_000, 0, 0, 0, 0);
    set_filter(900, 1, 0, 0, 1, 70, 0, 0);
    set_filter(901, 1, 0, 0, 0, 0, 0, 1200);
    handles = '{900, 901};
    last = 0;
    fork
      traffic(4000, 70, 1518);
      begin
        for (int i = 0; i < 60; i++) begin
          rd(A_FILTER + 16'd900 * 32 + 8, data);
          if (data < last) begin
            $error("MATCHING went back from %0d to %0d", last, data);
            errors++;
          end
          last = data;
          rd(A_METER + 16'd70 * 32 + 16'h04, data);
          wr(A_FILTER + 16'd901 * 32 + 4, 32'd1200);
        end
      end
    join
    finish_frames();
    check_counters(900);
    check_counters(901);
    if (last == 0 || last > f_count[900][C_MATCHING]) begin
      $error("MATCHING read %0d under traffic, %0d at the end", last, f_count[900][C_MATCHING]);
      errors++;
    end
  endtask

  // A gap of exactly 2^17 cycles at rate 2^31 gives a refill of 2^48,
  // whose low bits are all zero, so only the saturation fills the bucket.
  task automatic test_refill_saturation();
    evt_t e;
    set_meter(80, 64'h8000_0000, 1000, 0, 0, 0, 0, 0, 0);
    set_filter(920, 1, 0, 0, 1, 80, 0, 0);
    drain();
    for (int i = 0; i < 3; i++) begin
      e = '0;
      e.kind = EVT_START;
      e.port = 2;
      e.hit = 1;
      e.handle = 920;
      send(e);
      e.kind   = EVT_END;
      e.length = 1000;
      send(e);
      idle((1 << 17) - 2);
    end
    drain();
    check_counters(920);
    if (f_count[920][C_PASSING] != 3) begin
      $error("saturated refill: %0d frames passed, expected 3", f_count[920][C_PASSING]);
      errors++;
    end
  endtask

  // A stream gate that runs a list when reset comes is disabled, open and
  // idle in the first cycle after initialization, and closes again once set.
  task automatic test_gate_reset();
    sg_entry_t        list [$];
    evt_t             e;
    logic      [31:0] data;
    logic      [15:0] at;
    at   = A_GATE + 16'd30 * 256;
    list = '{'{0, 0, 3'd0, 4000}, '{1, 1, 3'd5, 1000}};
    handles.delete();
    set_filter(710, 1, 1, 30, 0, 0, 0, 0);
    handles = '{710};
    sg_ctrl(30, 1, 0, 0, 0);
    sg_list(30, list, longint'(time_ns) + 2_000, 5_000);
    traffic(2000, 50, 1518);
    sg_retire(30);
    rd(at + 16'h18, data);
    if (data[0] || data[1]) begin
      $error("gate 30 status %h before reset, expected its list running", data);
      errors++;
    end
    fork
      traffic(100_000, 60, 1518);
    join_none
    repeat (777) @(posedge clk);
    disable fork;
    do_reset(3);

    // a status read waiting from reset, and a frame in the first cycle after initialization
    fork
      rd_check(at + 16'h18, 32'h4, "SG_STATUS after reset");
      begin
        while (!init_done) @(posedge clk);
        #0.2;
        e        = '0;
        e.kind   = EVT_START;
        e.port   = 3;
        e.hit    = 1'b1;
        e.handle = 710;
        send(e);
        e.kind   = EVT_END;
        e.length = 500;
        send(e);
      end
    join
    rd_check(at, 32'h4, "SG_CTRL after reset");
    rd_check(at + 16'h14, 32'h0, "SG_LEN after reset");
    rd_check(at + 16'h1C, 32'h0, "SG_OPER_CYCLE after reset");
    rd_check(at + 16'h20, 32'h0, "SG_CHANGE_LO after reset");
    rd_check(at + 16'h80, 32'h0, "SG_OPER[0] after reset");
    drain();

    set_filter(710, 1, 1, 30, 0, 0, 0, 0);
    traffic(400, 50, 1518);
    sg_ctrl(30, 1, 0, 0, 0);
    traffic(400, 50, 1518);
    finish_frames();
    check_counters(710);
    if (f_count[710][C_GATE_DROP] == 0 || f_count[710][C_PASSING] == 0) begin
      $error("gate 30 after reset: %0d passed, %0d dropped", f_count[710][C_PASSING],
             f_count[710][C_GATE_DROP]);
      errors++;
    end
    sg_ctrl(30, 0, 1, 0, 0);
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
    $display("one stream");
    test_one_stream();
    $display("refill saturation");
    test_refill_saturation();
    $display("meter profiles");
    test_meter_profiles();
    $display("random filters");
    test_random_filters(3);
    $display("reads under traffic");
    test_reads_under_traffic();
    $display("meter change");
    test_meter_change();
    $display("gate registers");
    test_gate_registers();
    $display("gates");
    test_gates();
    $display("gate changes");
    test_gate_changes();
    $display("many gates");
    test_many_gates();
    $display("reset");
    test_reset();
    $display("gate reset");
    test_gate_reset();
    $display("counter wrap");
    test_counter_wrap();

    $display("%0d gate samples while restarting", held_samples);
    $display("%0d events checked, colors green %0d yellow %0d red %0d", checked, colors[0],
             colors[1], colors[2]);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  end

endmodule
