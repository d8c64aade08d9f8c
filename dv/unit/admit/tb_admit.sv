// ============================================================================
// tb_admit.sv : admission controller unit testbench
// ============================================================================
`timescale 1ns / 1ps

module tb_admit;
  import rbt_pkg::*;

  // --------------------------------------------------------------------------
  // Constants of the specification
  // --------------------------------------------------------------------------
  localparam longint DELAY = 10000;
  localparam longint SAT = 64'hFFFF_FFFE;
  localparam longint INF = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam longint INF_IMAGE = 64'hFFFF_FFFF;
  localparam int WATCHDOG = 4_000_000;

  localparam logic [15:0] A_HANDLE = 16'h000, A_CTRL = 16'h004, A_MAXF = 16'h008, A_FPI = 16'h00C;
  localparam logic [15:0] A_ACC = 16'h010, A_BUDGET = 16'h014, A_PUSH = 16'h018, A_STATUS = 16'h020;
  localparam logic [15:0] A_BOPER = 16'h024, A_BPEND = 16'h028, A_POP = 16'h02C, A_DELAY = 16'h030;
  localparam logic [15:0] A_ACCEPTED = 16'h040, A_LIST_OK = 16'h064, A_LIST_REFUSED = 16'h068;
  localparam int NUM_REASONS = 9;

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  logic                                                    clk = 1'b0;
  logic                                                    rst_n;
  logic                                                    sel_valid;
  logic      [   HANDLE_W-1:0]                             sel_handle;
  logic      [  NUM_PORTS-1:0]                             sel_admitted;
  logic                                                    flip;
  logic                                                    flip_pending;
  logic                                                    table_restore;
  logic                                                    table_busy;
  logic                                                    sum_req;
  logic      [     PORT_W-1:0]                             sum_port;
  bank_e                                                   sum_bank;
  list_sum_t [NUM_CLASSES-1:0]                             sum;
  logic                                                    swap_req;
  logic      [     PORT_W-1:0]                             swap_port;
  logic                                                    swap_ack;
  logic      [     PORT_W-1:0]                             swap_ack_port;
  logic                                                    swap_ok;
  logic      [  NUM_PORTS-1:0]                             port_reserved;
  logic      [  NUM_PORTS-1:0][NUM_CLASSES-1:0]            express_map;
  logic      [  NUM_PORTS-1:0][NUM_CLASSES-1:0][LEN_W-1:0] qmax_sdu;
  logic      [  NUM_PORTS-1:0][NUM_CLASSES-1:0]            shaped_map;
  logic      [  NUM_PORTS-1:0][NUM_CLASSES-1:0]            reserved_classes;
  logic      [  NUM_PORTS-1:0][    CLASS_W-1:0]            be_class;
  logic                                                    init_done;
  cfg_req_t                                                cfg_req;
  cfg_rsp_t                                                cfg_rsp;
  logic                                                    irq;

  always #1 clk = ~clk;

  rbt_admit #(
      .PREEMPT_EN(1'b1)
  ) dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_sel_valid       (sel_valid),
      .i_sel_handle      (sel_handle),
      .o_sel_admitted    (sel_admitted),
      .o_flip            (flip),
      .o_flip_pending    (flip_pending),
      .o_table_restore   (table_restore),
      .i_table_busy      (table_busy),
      .o_sum_req         (sum_req),
      .o_sum_port        (sum_port),
      .o_sum_bank        (sum_bank),
      .i_sum             (sum),
      .i_swap_req        (swap_req),
      .i_swap_port       (swap_port),
      .o_swap_ack        (swap_ack),
      .o_swap_ack_port   (swap_ack_port),
      .o_swap_ok         (swap_ok),
      .o_port_reserved   (port_reserved),
      .i_express_map     (express_map),
      .i_qmax_sdu        (qmax_sdu),
      .i_shaped_map      (shaped_map),
      .i_reserved_classes(reserved_classes),
      .i_be_class        (be_class),
      .o_init_done       (init_done),
      .i_cfg_req         (cfg_req),
      .o_cfg_rsp         (cfg_rsp),
      .o_irq_admit       (irq)
  );

  // --------------------------------------------------------------------------
  // Scheduler summary model
  // --------------------------------------------------------------------------
  list_sum_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] oper_sum;
  list_sum_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] admin_sum;

  always_ff @(posedge clk) begin
    if (sum_req) begin
      sum <= (sum_bank == BANK_ADMIN) ? admin_sum[sum_port] : oper_sum[sum_port];
    end
  end

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------
  typedef struct {
    bit       used;
    bit [7:0] ports;
    int       tclass;
    int       max_frame;
    int       fpi;
    longint   acc;
    longint   budget;
  } rsv_t;

  rsv_t   model                 [NUM_STREAMS];
  int     model_class_new;
  longint bound_model           [  NUM_PORTS] [NUM_CLASSES];
  int     flip_count = 0;
  int     restore_count = 0;
  longint residue               [  NUM_PORTS];
  longint ungated_cycle         [  NUM_PORTS];
  int     errors = 0;
  int     checked = 0;
  int     accepted_count = 0;

  // decisions seen, by reason, and list changes
  int     reason_seen           [NUM_REASONS];
  int     list_ok_seen = 0;
  int     list_refused_seen = 0;

  function automatic longint wire_units(int bytes, int port);
    int padded = (bytes < 60) ? 60 : bytes;
    return longint'(padded + 24) * ((port < 2) ? 8 : 80);
  endfunction

  function automatic longint burst_at(int port, int tclass, int new_handle, int new_class,
                                      longint new_burst);
    longint total = 0;
    for (int h = 0; h < NUM_STREAMS; h++) begin
      if (model[h].used && model[h].ports[port] && model[h].tclass >= tclass) begin
        total += longint'(model[h].fpi) * wire_units(model[h].max_frame, port);
      end
    end
    if (new_handle >= 0 && new_class >= tclass) total += new_burst;
    return total;
  endfunction

  function automatic longint block_at(int port, int tclass);
    longint all_max = 0;
    longint express_max = 0;
    bit any_pre = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) if (!express_map[port][c]) any_pre = 1'b1;
    for (int c = 0; c < tclass; c++) begin
      longint w = wire_units(int'(qmax_sdu[port][c]) + 10, port);
      if (w > all_max) all_max = w;
      if (express_map[port][c] && w > express_max) express_max = w;
    end
    if (express_map[port][tclass] && any_pre)
      return wire_units(int'(residue[port]), port) + express_max;
    return all_max;
  endfunction

  // Bursts that meet within the wait: the smallest n from 2 to 8 whose wait of
  // n bursts fits n - 1 cycles. Returns the wait without the bridge delay, or
  // INF when no n fits.
  function automatic longint bursts_wait(longint rest, longint b, longint cycle_ns);
    for (int n = 2; n <= 8; n++) begin
      longint wait_n = longint'(n) * b + rest;
      if (wait_n <= longint'(n - 1) * 10 * cycle_ns) return wait_n;
    end
    return INF;
  endfunction

  // Returns INF when infinite. A finite bound is kept whole and saturates
  // only where it is reported.
  function automatic longint list_bound(list_sum_t s, longint cycle_ns, longint b, longint k,
                                        longint g);
    longint gate = (s.gated && s.closed_max != 0) ? 10 * longint'(s.closed_max) + g + k : 0;
    longint wait_n;
    if (s.gated && (10 * longint'(s.open_min) < b + k)) return INF;
    wait_n = bursts_wait(k + gate, b, cycle_ns);
    if (wait_n == INF) return INF;
    return wait_n + DELAY;
  endfunction

  function automatic longint reported(longint bound);
    if (bound == INF) return INF_IMAGE;
    return (bound > SAT) ? SAT : bound;
  endfunction

  // A port without gate control counts FPI in its UNGATED_CYCLE.
  function automatic void bounds(int port, int tclass, int new_handle, longint new_burst,
                                 output longint oper, output longint pend);
    list_sum_t so = oper_sum[port][tclass];
    list_sum_t sa = admin_sum[port][tclass];
    longint cycle_oper = so.gated ? longint'(so.cycle_time) : ungated_cycle[port];
    longint cycle_admin = so.gated ? longint'(sa.cycle_time) : ungated_cycle[port];
    longint b = burst_at(
        port, tclass, new_handle, (new_handle >= 0) ? model_class_new : 0, new_burst
    );
    longint k = block_at(port, tclass);
    longint g = wire_units(int'(qmax_sdu[port][tclass]) + 10, port);
    oper = list_bound(so, cycle_oper, b, k, g);
    pend = 0;
    if (sa.valid) begin
      longint admin_bound = list_bound(sa, cycle_admin, b, k, g);
      longint j_ns = longint'(so.trail_closed) + longint'(so.cycle_ext) + longint'(sa.lead_closed);
      longint j = 10 * j_ns;
      longint junction = bursts_wait(k + ((so.gated && j != 0) ? j + g + k : 0), b, cycle_oper);
      if (junction != INF) junction = junction + DELAY;
      if (admin_bound == INF || junction == INF) pend = INF;
      else pend = (admin_bound > junction) ? admin_bound : junction;
    end
  endfunction

  function automatic longint force_bound(longint oper, longint pend);
    if (oper == INF || pend == INF) return INF;
    return (pend > oper) ? pend : oper;
  endfunction

  function automatic longint headroom(int port, int tclass);
    longint least = INF;
    for (int h = 0; h < NUM_STREAMS; h++) begin
      if (model[h].used && model[h].ports[port] && model[h].tclass == tclass
          && (model[h].budget - model[h].acc) < least) begin
        least = model[h].budget - model[h].acc;
      end
    end
    return least;
  endfunction

  function automatic bit has_reservations(int port);
    for (int h = 0; h < NUM_STREAMS; h++) if (model[h].used && model[h].ports[port]) return 1'b1;
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Bounds in force after an accepted decision
  // --------------------------------------------------------------------------
  function automatic void update_bound_model(int port);
    longint oper, pend;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      bounds(port, c, -1, 0, oper, pend);
      bound_model[port][c] = reported(force_bound(oper, pend));
    end
  endfunction

  task automatic check_bounds(input int port, input string tag);
    logic [31:0] value;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      rd(16'h0200 + 16'(4 * (8 * port + c)), value);
      if (longint'(value) != bound_model[port][c]) begin
        $error("%s: BOUND[%0d][%0d] %0d, expected %0d", tag, port, c, value, bound_model[port][c]);
        errors++;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Register access
  // --------------------------------------------------------------------------
  task automatic cfg_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    @(posedge clk);
    cfg_req <= '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
    do @(posedge clk); while (!cfg_rsp.ready);
    rdata = cfg_rsp.rdata;
    err   = cfg_rsp.err;
    cfg_req <= '0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input bit expect_err = 1'b0);
    logic [31:0] unused;
    bit err;
    cfg_access(1'b1, addr, data, unused, err);
    if (err != expect_err) begin
      $error("write %h: err %0d, expected %0d", addr, err, expect_err);
      errors++;
    end
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data, input bit expect_err = 1'b0);
    bit err;
    cfg_access(1'b0, addr, '0, data, err);
    if (err != expect_err) begin
      $error("read %h: err %0d, expected %0d", addr, err, expect_err);
      errors++;
    end
  endtask

  // --------------------------------------------------------------------------
  // One request against the model
  // --------------------------------------------------------------------------
  task automatic request(input int handle, input int port, input int tclass, input bit remove,
                         input int max_frame, input int fpi, input longint acc,
                         input longint budget, input bit flip_table, input string tag,
                         input int expect_reason = -1, input longint expect_oper = -1);
    logic   [31:0] status;
    logic   [31:0] bound_oper;
    logic   [31:0] bound_pend;
    int            reason;
    longint        exp_oper = 0;
    longint        exp_pend = 0;
    longint        shown_oper;
    longint        shown_pend;
    bit            exp_calc = 1'b0;
    int            exp_reason = 0;
    longint        new_burst = longint'(fpi) * wire_units(max_frame, port);
    int            flips_before = flip_count;
    int            restores_before = restore_count;

    // expected decision
    if (!remove) begin
      model_class_new = tclass;
      if (!reserved_classes[port][tclass] || tclass <= int'(be_class[port]) || fpi == 0)
        exp_reason = 8;
      else if (|(shaped_map[port] & ~((8'(1) << tclass) - 1))) exp_reason = 3;
      else if (model[handle].used && (model[handle].ports[port] || model[handle].tclass != tclass
               || model[handle].max_frame != max_frame || model[handle].fpi != fpi
               || model[handle].acc != acc || model[handle].budget != budget))
        exp_reason = 4;
      else begin
        longint b_oper, b_pend, force_b;
        exp_calc = 1'b1;
        bounds(port, tclass, handle, new_burst, exp_oper, exp_pend);
        force_b = force_bound(exp_oper, exp_pend);
        if (force_b == INF) exp_reason = 7;
        else if (acc + force_b > budget) exp_reason = 1;
        else begin
          for (int c = 0; c <= tclass; c++) begin
            longint h = headroom(port, c);
            if (h != INF) begin
              bounds(port, c, handle, new_burst, b_oper, b_pend);
              if (force_bound(b_oper, b_pend) == INF || force_bound(b_oper, b_pend) > h)
                exp_reason = 2;
            end
          end
        end
      end
    end else begin
      if (!(model[handle].used && model[handle].ports[port])) exp_reason = 5;
      else exp_calc = 1'b1;
    end

    if (expect_reason >= 0 && expect_reason != exp_reason) begin
      $error("%s: model reason %0d, test expected %0d", tag, exp_reason, expect_reason);
      errors++;
    end

    // apply removal to the model before the bound check, as the design does
    if (remove && exp_reason == 0) begin
      model[handle].ports[port] = 1'b0;
      if (model[handle].ports == 0) model[handle].used = 1'b0;
      model_class_new = model[handle].tclass;
      bounds(port, model[handle].tclass, -1, 0, exp_oper, exp_pend);
    end

    wr(A_HANDLE, 32'(handle));
    wr(A_CTRL, 32'(port) | (32'(tclass) << 4) | (32'(remove) << 8) | (32'(flip_table) << 9));
    wr(A_MAXF, 32'(max_frame));
    wr(A_FPI, 32'(fpi));
    wr(A_ACC, 32'(acc));
    wr(A_BUDGET, 32'(budget));
    wr(A_PUSH, 32'd1);
    do rd(A_STATUS, status); while (!status[0]);
    rd(A_BOPER, bound_oper);
    rd(A_BPEND, bound_pend);
    wr(A_POP, 32'd1);
    reason = int'(status[7:4]);
    reason_seen[exp_reason]++;
    checked++;

    if (reason != exp_reason || status[1] != (exp_reason == 0)) begin
      $error("%s: handle %0d port %0d class %0d remove %0d: reason %0d, expected %0d", tag, handle,
             port, tclass, remove, reason, exp_reason);
      errors++;
    end
    shown_oper = reported(exp_oper);
    shown_pend = reported(exp_pend);
    if (exp_calc && (longint'(bound_oper) != shown_oper || longint'(bound_pend) != shown_pend)) begin
      $error("%s: bounds %0d/%0d, expected %0d/%0d", tag, bound_oper, bound_pend, shown_oper,
             shown_pend);
      errors++;
    end
    if (expect_oper >= 0 && (shown_oper != expect_oper || longint'(bound_oper) != expect_oper)) begin
      $error("%s: RES_BOUND_OPER %0d, model %0d, expected %0d", tag, bound_oper, exp_oper,
             expect_oper);
      errors++;
    end

    if (!remove && exp_reason == 0) begin
      model[handle].used        = 1'b1;
      model[handle].ports[port] = 1'b1;
      model[handle].tclass      = tclass;
      model[handle].max_frame   = max_frame;
      model[handle].fpi         = fpi;
      model[handle].acc         = acc;
      model[handle].budget      = budget;
      accepted_count++;
    end
    if (exp_reason == 0) update_bound_model(port);
    check_bounds(port, tag);

    repeat (2) @(posedge clk);
    if (flip_table && exp_reason == 0 && flip_count != flips_before + 1) begin
      $error("%s: no stream table flip on accept", tag);
      errors++;
    end
    if (flip_table && exp_reason != 0 && remove == 0 && restore_count != restores_before + 1) begin
      $error("%s: no stream table restore on refusal", tag);
      errors++;
    end
    if (port_reserved[port] != has_reservations(port)) begin
      $error("%s: port_reserved %0d, expected %0d", tag, port_reserved[port], has_reservations(port
             ));
      errors++;
    end
  endtask

  always @(posedge clk) begin
    if (flip) flip_count++;
    if (table_restore) restore_count++;
    if (flip && table_busy) begin
      $error("flip while the table copy runs");
      errors++;
    end
  end

  // --------------------------------------------------------------------------
  // List change through the queue
  // --------------------------------------------------------------------------
  task automatic swap(input int port, input int expect_ok, input int expect_reason,
                      input string tag);
    int seen = -1;
    @(posedge clk);
    swap_req  <= 1'b1;
    swap_port <= PORT_W'(port);
    @(posedge clk);
    swap_req <= 1'b0;
    fork
      begin
        while (seen < 0) begin
          @(posedge clk);
          if (swap_ack) begin
            if (swap_ack_port != PORT_W'(port)) begin
              $error("%s: swap ack for port %0d", tag, swap_ack_port);
              errors++;
            end
            seen = swap_ok;
          end
        end
      end
    join
    begin
      logic [31:0] status;
      rd(A_STATUS, status);
      if (!status[0] || status[9:8] != 2'd2) begin
        $error("%s: no swap result", tag);
        errors++;
      end
      if (int'(status[7:4]) != expect_reason) begin
        $error("%s: swap reason %0d, expected %0d", tag, status[7:4], expect_reason);
        errors++;
      end
      wr(A_POP, 1);
    end
    reason_seen[expect_reason]++;
    if (expect_ok == 1) list_ok_seen++;
    else list_refused_seen++;
    if (seen != expect_ok) begin
      $error("%s: swap ok %0d, expected %0d", tag, seen, expect_ok);
      errors++;
    end
    if (expect_ok == 1) update_bound_model(port);
    check_bounds(port, tag);
    checked++;
  endtask

  // --------------------------------------------------------------------------
  // Decision counters
  // --------------------------------------------------------------------------
  // Read while no request is queued or under way, so every count is final.
  task automatic check_decisions(input string tag);
    logic [31:0] value;
    for (int r = 0; r < NUM_REASONS; r++) begin
      rd(A_ACCEPTED + 16'(4 * r), value);
      if (value != 32'(reason_seen[r])) begin
        $error("%s: decision counter of reason %0d reads %0d, expected %0d", tag, r, value,
               reason_seen[r]);
        errors++;
      end
      wr(A_ACCEPTED + 16'(4 * r), 32'd0, 1'b1);
    end
    rd(A_LIST_OK, value);
    if (value != 32'(list_ok_seen)) begin
      $error("%s: LIST_ACCEPTED reads %0d, expected %0d", tag, value, list_ok_seen);
      errors++;
    end
    rd(A_LIST_REFUSED, value);
    if (value != 32'(list_refused_seen)) begin
      $error("%s: LIST_REFUSED reads %0d, expected %0d", tag, value, list_refused_seen);
      errors++;
    end
    wr(A_LIST_OK, 32'd0, 1'b1);
    wr(A_LIST_REFUSED, 32'd0, 1'b1);
  endtask

  // --------------------------------------------------------------------------
  // Stimulus helpers
  // --------------------------------------------------------------------------
  function automatic list_sum_t open_list();
    list_sum_t s = '0;
    return s;
  endfunction

  function automatic list_sum_t gated_list(int cycle, int closed, int open_min, int lead, int trail,
                                           bit valid);
    list_sum_t s = '0;
    s.valid        = valid;
    s.gated        = 1'b1;
    s.cycle_time   = 32'(cycle);
    s.closed_max   = 32'(closed);
    s.open_min     = 32'(open_min);
    s.lead_closed  = 32'(lead);
    s.trail_closed = 32'(trail);
    return s;
  endfunction

  // --------------------------------------------------------------------------
  // Locks held by an add from its push to its result
  // --------------------------------------------------------------------------
  task automatic expect_locked(input int port, input bit locked, input string tag);
    logic [31:0] value;
    if (port_reserved[port] != locked) begin
      $error("%s: port_reserved %0d, expected %0d", tag, port_reserved[port], locked);
      errors++;
    end
    wr(16'h0140 + 16'(4 * port), 32'd10000, locked);
    if (!locked) wr(16'h0140 + 16'(4 * port), 32'(ungated_cycle[port]));
    rd(16'h0140 + 16'(4 * port), value);
    if (longint'(value) != ungated_cycle[port]) begin
      $error("%s: UNGATED_CYCLE[%0d] %0d, expected %0d", tag, port, value, ungated_cycle[port]);
      errors++;
    end
    wr(16'h0100 + 16'(4 * port), 32'd300, locked);
    if (!locked) wr(16'h0100 + 16'(4 * port), 32'(residue[port]));
    rd(16'h0100 + 16'(4 * port), value);
    if (longint'(value) != residue[port]) begin
      $error("%s: RESIDUE[%0d] %0d, expected %0d", tag, port, value, residue[port]);
      errors++;
    end
  endtask

  task automatic push_add(input int handle, input int port, input int tclass, input int max_frame,
                          input int fpi, input longint budget, input bit flip_table);
    wr(A_HANDLE, 32'(handle));
    wr(A_CTRL, 32'(port) | (32'(tclass) << 4) | (32'(flip_table) << 9));
    wr(A_MAXF, 32'(max_frame));
    wr(A_FPI, 32'(fpi));
    wr(A_ACC, 32'd0);
    wr(A_BUDGET, 32'(budget));
    wr(A_PUSH, 32'd1);
  endtask

  task automatic pop_result(input int handle, input int expect_reason, input string tag,
                            input longint expect_oper = -1);
    logic [31:0] status;
    logic [31:0] bound_oper;
    do rd(A_STATUS, status); while (!status[0]);
    rd(A_BOPER, bound_oper);
    wr(A_POP, 32'd1);
    if (int'(status[7:4]) != expect_reason || status[1] != (expect_reason == 0)
        || status[21:12] != 10'(handle)) begin
      $error("%s: status %h, expected handle %0d reason %0d", tag, status, handle, expect_reason);
      errors++;
    end
    if (expect_oper >= 0 && longint'(bound_oper) != expect_oper) begin
      $error("%s: RES_BOUND_OPER %0d, expected %0d", tag, bound_oper, expect_oper);
      errors++;
    end
    reason_seen[expect_reason]++;
    checked++;
  endtask

  // Port 7 holds no reservation and has its gates off with UNGATED_CYCLE
  // 30,000 ns. A class 7 add of two 200-byte frames has the bound 205,840
  // (0.1 ns) under that cycle. The settings that its bound reads must stay
  // locked from its push on, or the add commits a bound for settings that no
  // longer hold.
  task automatic test_add_lock();
    $display("settings locked from the push of an add to its result");
    wr(16'h0140 + 16'(4 * 7), 32'd30000);
    ungated_cycle[7] = 30000;
    expect_locked(7, 1'b0, "free port before the add");

    push_add(21, 7, 7, 200, 2, 1000000, 1'b0);
    expect_locked(7, 1'b1, "add being decided");
    pop_result(21, 0, "add under the lock", 205840);
    model[21] = '{
        used: 1'b1,
        ports: 8'h80,
        tclass: 7,
        max_frame: 200,
        fpi: 2,
        acc: 0,
        budget: 1000000
    };
    accepted_count++;
    update_bound_model(7);
    check_bounds(7, "add under the lock");
    expect_locked(7, 1'b1, "add committed");
    request(21, 7, 7, 1, 0, 0, 0, 0, 1'b0, "removal after the lock", 0);
    expect_locked(7, 1'b0, "last reservation removed");

    // The second add waits in the queue behind a refused flipping request
    // that cannot restore the table while the copy runs. Both are refused,
    // and the port is free again once the second result is written.
    table_busy = 1'b1;
    push_add(22, 0, 2, 100, 1, 1000000, 1'b1);
    push_add(23, 7, 2, 100, 1, 1000000, 1'b0);
    repeat (200) @(posedge clk);
    expect_locked(7, 1'b1, "add queued");
    table_busy = 1'b0;
    pop_result(22, 8, "flipping add ahead");
    pop_result(23, 8, "queued add refused");
    repeat (2) @(posedge clk);
    expect_locked(7, 1'b0, "refused add written");
    restore_count = 0;
    wr(16'h0140 + 16'(4 * 7), 32'd1000000);
    ungated_cycle[7] = 1000000;
  endtask

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  initial begin
    logic [31:0] value;
    int seed = 7;

    if ($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    rst_n       = 1'b0;
    cfg_req     = '0;
    sel_valid   = 1'b0;
    sel_handle  = '0;
    table_busy  = 1'b0;
    swap_req    = 1'b0;
    swap_port   = '0;
    express_map = '1;
    shaped_map  = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      reserved_classes[p] = 8'hF0;
      be_class[p]         = 3'd0;
      residue[p]          = 143;
      ungated_cycle[p]    = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        qmax_sdu[p][c]  = LEN_W'(1518);
        oper_sum[p][c]  = open_list();
        admin_sum[p][c] = open_list();
      end
    end
    for (int h = 0; h < NUM_STREAMS; h++) model[h] = '{default: 0};
    for (int r = 0; r < NUM_REASONS; r++) reason_seen[r] = 0;
    for (int p = 0; p < NUM_PORTS; p++)
    for (int c = 0; c < NUM_CLASSES; c++) bound_model[p][c] = INF_IMAGE;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // access in the first cycle after reset waits for initialization
    rd(A_DELAY, value);
    if (!init_done || value != 32'(DELAY)) begin
      $error("BRIDGE_DELAY %0d before init done", value);
      errors++;
    end
    check_decisions("after reset");
    rd(A_LIST_REFUSED + 16'h4, value, 1'b1);

    // ---------------- directed cases ----------------
    // every port counts FPI per 1 ms while its gates are off
    for (int p = 0; p < NUM_PORTS; p++) begin
      rd(16'h0140 + 16'(4 * p), value);
      if (value != 0) begin
        $error("UNGATED_CYCLE[%0d] reset value %0d", p, value);
        errors++;
      end
      wr(16'h0140 + 16'(4 * p), 32'd1000000);
      ungated_cycle[p] = 1000000;
    end
    // plain admission on an ungated 10 Gb/s port
    request(1, 0, 6, 0, 300, 2, 1000, 200000, 1'b1, "plain", 0);
    // duplicate on the same port, and differing parameters elsewhere
    request(1, 0, 6, 0, 300, 2, 1000, 200000, 1'b0, "duplicate", 4);
    request(1, 1, 6, 0, 400, 2, 1000, 200000, 1'b1, "differing", 4);
    request(1, 1, 6, 0, 300, 2, 1000, 200000, 1'b0, "second port", 0);
    // class outside the reserved set, zero frames
    request(2, 0, 2, 0, 300, 1, 0, 100000, 1'b0, "bad class", 8);
    request(2, 0, 6, 0, 300, 0, 0, 100000, 1'b0, "zero frames", 8);
    // shaped class above the request
    shaped_map[3] = 8'h80;
    request(3, 3, 5, 0, 300, 1, 0, 900000, 1'b0, "shaped above", 3);
    shaped_map[3] = 8'h00;
    // budget too small
    request(4, 2, 7, 0, 1500, 4, 0, 50000, 1'b1, "budget", 1);
    // a later stream at a higher class that breaks an earlier one
    request(5, 2, 5, 0, 1000, 1, 0, 700000, 1'b0, "tight class 5", -1);
    request(6, 2, 7, 0, 1500, 30, 0, 9000000, 1'b0, "breaks class 5", 2);
    // removal of an unknown reservation and a real one
    request(7, 2, 5, 1, 0, 0, 0, 0, 1'b0, "unknown removal", 5);
    request(5, 2, 5, 1, 0, 0, 0, 0, 1'b0, "removal", 0);

    // express residue with preemption: classes 6 and 7 express on port 4
    express_map[4] = 8'hC0;
    request(8, 4, 7, 0, 200, 1, 0, 2000000, 1'b0, "express block", -1);

    // gated port: 1 ms cycle, class 6 closed 500 us
    for (int c = 0; c < NUM_CLASSES; c++)
    oper_sum[5][c] = gated_list(1000000, 500000, 500000, 0, 500000, 1'b1);
    request(9, 5, 6, 0, 500, 2, 0, 8000000, 1'b0, "gated", 0);
    // junction: admin list closed at its start, same cycle (refused as BREAKS)
    for (int c = 0; c < NUM_CLASSES; c++)
    admin_sum[5][c] = gated_list(1000000, 500000, 500000, 500000, 0, 1'b1);
    request(10, 5, 6, 0, 500, 1, 0, 5500000, 1'b0, "junction tight", -1);
    swap(5, 0, 2, "junction swap refused");
    // another cycle time is refused while reservations exist
    for (int c = 0; c < NUM_CLASSES; c++)
    admin_sum[5][c] = gated_list(250000, 100000, 150000, 0, 0, 1'b1);
    swap(5, 0, 6, "cycle change refused");
    // same cycle, mild list: accepted
    for (int c = 0; c < NUM_CLASSES; c++)
    admin_sum[5][c] = gated_list(1000000, 1000, 999000, 0, 1000, 1'b1);
    swap(5, 1, 0, "same cycle accepted");
    for (int c = 0; c < NUM_CLASSES; c++) admin_sum[5][c] = open_list();
    // a port without reservations takes any change
    for (int c = 0; c < NUM_CLASSES; c++)
    admin_sum[6][c] = gated_list(250000, 1000, 1000, 0, 0, 1'b1);
    swap(6, 1, 0, "free port");
    for (int c = 0; c < NUM_CLASSES; c++) admin_sum[6][c] = open_list();

    // bursts of every cycle that a wait spans, 18 us cycle with no class closed
    for (int c = 0; c < NUM_CLASSES; c++) begin
      oper_sum[3][c]  = gated_list(18000, 0, -1, 0, 0, 1'b1);
      admin_sum[3][c] = gated_list(18000, 0, -1, 300, 0, 1'b1);
    end
    request(11, 3, 7, 0, 64, 1, 0, 2000000, 1'b0, "junction of four bursts", 0);
    swap(3, 1, 0, "junction of four bursts swapped");
    for (int c = 0; c < NUM_CLASSES; c++) admin_sum[3][c] = open_list();
    request(12, 3, 7, 0, 201, 4, 0, 4000000, 1'b0, "four bursts", 0);
    request(13, 3, 6, 0, 273, 2, 0, 4000000, 1'b0, "six bursts", 0);
    request(14, 3, 7, 0, 1500, 2, 0, 40000000, 1'b0, "burst above the cycle", 7);

    // without a cycle an ungated port admits nothing, and the cycle is locked
    // while the port holds reservations
    wr(16'h0140 + 16'(4 * 6), 32'd0);
    ungated_cycle[6] = 0;
    request(15, 6, 6, 0, 100, 1, 0, 1000000, 1'b0, "ungated without a cycle", 7);
    wr(16'h0140 + 16'(4 * 6), 32'd20000);
    ungated_cycle[6] = 20000;
    request(15, 6, 6, 0, 100, 1, 0, 1000000, 1'b0, "ungated 20 us cycle", 0);
    wr(16'h0140 + 16'(4 * 6), 32'd1000000, 1'b1);
    rd(16'h0140 + 16'(4 * 6), value);
    if (value != 32'd20000) begin
      $error("UNGATED_CYCLE[6] %0d after a locked write", value);
      errors++;
    end

    // residue is locked while the port holds reservations
    wr(16'h0100 + 16'(4 * 0), 32'd200, 1'b1);
    wr(16'h0100 + 16'(4 * 7), 32'd200, 1'b0);
    residue[7] = 200;
    // unmapped and read-only
    wr(A_STATUS, 32'd0, 1'b1);
    rd(16'h3000, value, 1'b1);

    // ---------------- gates off, and bounds above 32 bits ----------------
    // Port 7 is a 1 Gb/s port without reservations. Class 7 has K = G =
    // W(1528) = 124,160.

    // The oper list closes classes 6 and 7 for 1.5 us of 30 us, but the port
    // has GATE_ENABLE clear, so Gate is 0 and T is 10 x UNGATED_CYCLE.
    // B = 2 x W(200) = 35,840 and n = 2: 71,680 + 124,160 <= 300,000.
    for (int c = 0; c < NUM_CLASSES; c++) begin
      oper_sum[7][c] = gated_list(30000, (c >= 6) ? 1500 : 0, (c >= 6) ? 28500 : -1, 0, 0, 1'b1);
      oper_sum[7][c].gated = 1'b0;
    end
    wr(16'h0140 + 16'(4 * 7), 32'd30000);
    ungated_cycle[7] = 30000;
    request(16, 7, 7, 0, 200, 2, 0, 1000000, 1'b0, "gates off, closed list", 0, 205840);
    request(16, 7, 7, 1, 0, 0, 0, 0, 1'b0, "gates off, removal", 0);
    for (int c = 0; c < NUM_CLASSES; c++) oper_sum[7][c] = open_list();

    // B = 65,535 x W(2047) = 10,857,838,800 and T = 42,949,672,950, so n = 2
    // and the bound is 21,715,811,760, above any BUDGET.
    wr(16'h0140 + 16'(4 * 7), 32'hFFFF_FFFF);
    ungated_cycle[7] = 64'hFFFF_FFFF;
    request(17, 7, 7, 0, 2047, 65535, 0, 64'hFFFF_FFFF, 1'b0, "bound above 32 bits", 1, SAT);
    // B = 65,535 x W(1522) = 8,105,368,800, bound 16,210,871,760
    request(17, 7, 7, 0, 1522, 65535, 0, 64'hFFFF_FFFF, 1'b0, "bound above 32 bits, 1522", 1, SAT);

    // With T = 10^10 the burst alone exceeds T, so no n fits.
    wr(16'h0140 + 16'(4 * 7), 32'd1000000000);
    ungated_cycle[7] = 1000000000;
    request(17, 7, 7, 0, 2047, 65535, 0, 64'hFFFF_FFFF, 1'b0, "burst above the cycle, 34 bits", 7);

    // Class 6 holds HEADROOM 0xFFFFFFFF. T = 2 x B(7) + K for the new class 7
    // stream, so its own bound is T + D = 3,976,454,160 with n = 2, while
    // class 6 needs n = 3 for B = 1,988,169,920 and gets 5,964,643,920.
    wr(16'h0140 + 16'(4 * 7), 32'd397644416);
    ungated_cycle[7] = 397644416;
    request(18, 7, 6, 0, 100, 1, 0, 64'hFFFF_FFFF, 1'b0, "class 6 with all headroom", 0, 154000);
    request(19, 7, 7, 0, 2047, 12000, 0, 64'hFFFF_FFFF, 1'b0, "class 6 above 32 bits", 2,
            3976454160);
    request(18, 7, 6, 1, 0, 0, 0, 0, 1'b0, "class 6 removal", 0);

    // A pending list whose junction run exceeds 2^32 ns: J = 10 x (0.4 s +
    // 4 s + 0.4 s) = 48,000,000,000 is above 7T = 45,500,000,000, so the
    // junction bound is infinite.
    for (int c = 0; c < NUM_CLASSES; c++) begin
      oper_sum[7][c] = gated_list(650000000, 400000000, 250000000, 0, 400000000, 1'b1);
      oper_sum[7][c].cycle_ext = 32'd4000000000;
      admin_sum[7][c] = gated_list(650000000, 400000000, 250000000, 400000000, 0, 1'b1);
    end
    request(20, 7, 7, 0, 100, 1, 0, 64'hFFFF_FFFF, 1'b0, "junction above 32 bits", 7);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      oper_sum[7][c]  = open_list();
      admin_sum[7][c] = open_list();
    end
    wr(16'h0140 + 16'(4 * 7), 32'd1000000);
    ungated_cycle[7] = 1000000;

    test_add_lock();

    // request queue full answers SLVERR; refused flipping requests wait for the table
    wr(A_CTRL, 32'd0 | (32'd2 << 4) | (32'd1 << 9));
    wr(A_FPI, 32'd1);
    wr(A_MAXF, 32'd100);
    wr(A_BUDGET, 32'd100000000);
    table_busy = 1'b1;
    restore_count = 0;
    for (int i = 0; i < 6; i++) begin
      wr(A_HANDLE, 32'(900 + i));
      wr(A_PUSH, 1, (i == 5));
    end
    if (!flip_pending) begin
      $error("flip pending not shown while flipping requests wait");
      errors++;
    end
    repeat (50) @(posedge clk);
    if (restore_count != 0) begin
      $error("restore while the table copy runs");
      errors++;
    end
    table_busy = 1'b0;
    for (int i = 0; i < 5; i++) begin
      do rd(A_STATUS, value); while (!value[0]);
      if (value[1] || value[7:4] != 4'd8 || value[21:12] != 10'(900 + i)) begin
        $error("queued request %0d: status %h", i, value);
        errors++;
      end
      reason_seen[8]++;
      wr(A_POP, 1);
    end
    repeat (4) @(posedge clk);
    check_decisions("after the directed cases");
    if (flip_pending || restore_count != 5) begin
      $error("flip pending %0d, restores %0d after the queue drained", flip_pending, restore_count);
      errors++;
    end
    restore_count = 0;

    // ---------------- random requests ----------------
    for (int p = 0; p < NUM_PORTS; p++) begin
      express_map[p] = ($urandom_range(0, 1) != 0) ? 8'hF0 : 8'hFF;
      for (int c = 0; c < NUM_CLASSES; c++) qmax_sdu[p][c] = LEN_W'($urandom_range(64, 1518));
    end
    // only ports without reservations may change their settings
    for (int i = 0; i < 400; i++) begin
      int h = $urandom_range(0, 63);
      int p = $urandom_range(0, NUM_PORTS - 1);
      if (model[h].used && $urandom_range(0, 2) == 0) begin
        int ports[$];
        for (int q = 0; q < NUM_PORTS; q++) if (model[h].ports[q]) ports.push_back(q);
        request(h, ports[$urandom_range(0, ports.size()-1)], model[h].tclass, 1, 0, 0, 0, 0, 1'b0,
                "random removal");
      end else if (model[h].used) begin
        request(h, p, model[h].tclass, 0, model[h].max_frame, model[h].fpi, model[h].acc,
                model[h].budget, $urandom_range(0, 1), "random second port");
      end else begin
        request(h, p, $urandom_range(3, 7), 0, $urandom_range(64, 1518), $urandom_range(1, 8),
                $urandom_range(0, 200000), $urandom_range(50000, 4000000), $urandom_range(0, 1),
                "random add");
      end
    end

    // admitted masks through the lookup port and the register
    for (int h = 0; h < 64; h++) begin
      logic [31:0] mask;
      @(posedge clk);
      sel_valid  <= 1'b1;
      sel_handle <= HANDLE_W'(h);
      @(posedge clk);
      sel_valid <= 1'b0;
      @(posedge clk);
      if (sel_admitted != (model[h].used ? model[h].ports : 8'h00)) begin
        $error("lookup handle %0d: %b, expected %b", h, sel_admitted, model[h].ports);
        errors++;
      end
      rd(16'h0600 + 16'(4 * h), mask);
      if (mask[7:0] != (model[h].used ? model[h].ports : 8'h00)) begin
        $error("ADMITTED %0d: %b", h, mask[7:0]);
        errors++;
      end
    end

    check_decisions("at the end");
    $display("admission: %0d requests checked, %0d accepted", checked, accepted_count);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "TEST FAILED: cycle watchdog");
  end

endmodule
