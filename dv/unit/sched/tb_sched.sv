// ============================================================================
// tb_sched.sv : scheduler unit testbench with list and wire models
// ============================================================================
`timescale 1ns / 1ps
module tb_sched
  import rbt_pkg::*;
#(
    parameter bit PREEMPT_EN = 1'b1
);

  localparam longint CYCLE_FS = 2_083_333;
  localparam int WATCHDOG = 1_500_000;
  localparam longint START_LAT_NS = 64;
  localparam int MAX_SEGS = 32;
  localparam int DEQ_LAT_MAX = 32;

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  logic                                                     clk = 1'b0;
  logic                                                     rst_n;
  logic      [      TIME_W-1:0]                             time_ns;
  logic      [      TIME_W-1:0]                             time_sampled;
  logic                                                     time_step;
  head_t     [  NUM_QUEUES-1:0]                             head;
  logic      [NUM_CHANNELS-1:0]                             deq_valid;
  logic      [NUM_CHANNELS-1:0]                             deq_discard;
  logic      [NUM_CHANNELS-1:0][    CLASS_W-1:0]            deq_class;
  logic      [NUM_CHANNELS-1:0]                             rd_busy;
  logic      [NUM_CHANNELS-1:0]                             tx_done;
  logic      [NUM_CHANNELS-1:0]                             chan_idle;
  logic      [NUM_CHANNELS-1:0]                             cut_len_valid;
  logic      [NUM_CHANNELS-1:0][      LEN_W-1:0]            cut_len;
  logic      [NUM_CHANNELS-1:0]                             cut_started;
  logic      [NUM_CHANNELS-1:0]                             cut_drop;
  logic      [   NUM_PORTS-1:0][NUM_CLASSES-1:0]            express_map;
  logic      [   NUM_PORTS-1:0][NUM_CLASSES-1:0][LEN_W-1:0] qmax_sdu;
  logic      [   NUM_PORTS-1:0][NUM_CLASSES-1:0]            shaped_map;
  logic      [   NUM_PORTS-1:0]                             untag_en;
  logic      [   NUM_PORTS-1:0][      VID_W-1:0]            untag_vid;
  logic      [   NUM_PORTS-1:0]                             mm_hold;
  logic      [   NUM_PORTS-1:0][NUM_CLASSES-1:0]            gate_state;
  logic                                                     sum_req;
  logic      [      PORT_W-1:0]                             sum_port;
  bank_e                                                    sum_bank;
  list_sum_t [ NUM_CLASSES-1:0]                             sum;
  logic                                                     swap_req;
  logic      [      PORT_W-1:0]                             swap_port;
  logic                                                     swap_ack;
  logic      [      PORT_W-1:0]                             swap_ack_port;
  logic                                                     swap_ok;
  logic      [   NUM_PORTS-1:0]                             port_reserved;
  logic                                                     init_done;
  cfg_req_t                                                 cfg_req;
  cfg_rsp_t                                                 cfg_rsp;
  logic                                                     irq_swap;

  always #1.0417 clk = ~clk;

  rbt_sched #(
      .PREEMPT_EN(PREEMPT_EN)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_time_ns      (time_ns),
      .o_time_ns      (time_sampled),
      .o_time_step    (time_step),
      .i_head         (head),
      .o_deq_valid    (deq_valid),
      .o_deq_discard  (deq_discard),
      .o_deq_class    (deq_class),
      .i_rd_busy      (rd_busy),
      .i_tx_done      (tx_done),
      .o_chan_idle    (chan_idle),
      .i_cut_len_valid(cut_len_valid),
      .i_cut_len      (cut_len),
      .i_cut_started  (cut_started),
      .i_cut_drop     (cut_drop),
      .o_express_map  (express_map),
      .o_qmax_sdu     (qmax_sdu),
      .o_shaped_map   (shaped_map),
      .i_untag_en     (untag_en),
      .i_untag_vid    (untag_vid),
      .o_mm_hold      (mm_hold),
      .o_gate_state   (gate_state),
      .i_sum_req      (sum_req),
      .i_sum_port     (sum_port),
      .i_sum_bank     (sum_bank),
      .o_sum          (sum),
      .o_swap_req     (swap_req),
      .o_swap_port    (swap_port),
      .i_swap_ack     (swap_ack),
      .i_swap_ack_port(swap_ack_port),
      .i_swap_ok      (swap_ok),
      .i_port_reserved(port_reserved),
      .o_init_done    (init_done),
      .i_cfg_req      (cfg_req),
      .o_cfg_rsp      (cfg_rsp),
      .o_irq_swap     (irq_swap)
  );

  int errors;
  int cycles;

  `define CHECK(cond, msg) \
    if (!(cond)) begin errors++; $error msg; end

  // --------------------------------------------------------------------------
  // Time model
  // --------------------------------------------------------------------------
  longint unsigned time_fs;
  longint          step_to_ns;
  bit              step_req;
  longint          raw_hist        [           4];
  longint          wire_free       [NUM_CHANNELS];
  longint          done_at         [NUM_CHANNELS] [$];
  int              steps_driven;
  int              step_pulses;
  int              last_step_cycle;
  longint          move_ns;
  bit              move_req;
  bit              moved;
  int              moves_driven;
  longint          sent            [           7];

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog expired at cycle %0d", cycles);
    raw_hist[3] = raw_hist[2];
    raw_hist[2] = raw_hist[1];
    raw_hist[1] = raw_hist[0];
    raw_hist[0] = longint'(time_ns);
    for (int k = 6; k > 0; k--) sent[k] = sent[k-1];
    sent[0] = longint'(time_ns);
    // A move below the threshold waits for six advances of 2 ns before it,
    // so that it counts as 3 ns in a window of 15 ns.
    moved   = 1'b0;
    if (move_req && sent[0] - sent[6] <= 12) begin
      step_to_ns = sent[0] + move_ns;
      move_req   = 1'b0;
      moved      = 1'b1;
      moves_driven++;
    end
    if (step_req || moved) begin
      // frames on the wire keep their place relative to the new time
      automatic longint delta_ps = longint'(step_to_ns) * 1000 - longint'(time_fs / 1000);
      foreach (wire_free[ch]) begin
        wire_free[ch] += delta_ps;
        foreach (done_at[ch][i]) done_at[ch][i] += delta_ps;
      end
      time_fs = longint'(step_to_ns) * 1_000_000;
      if (step_req) begin
        steps_driven++;
        last_step_cycle = cycles;
      end
      step_req = 1'b0;
    end else begin
      time_fs = time_fs + CYCLE_FS;
    end
    time_ns <= time_fs / 1_000_000;
    if (rst_n && time_step) step_pulses++;
  end

  function automatic longint now();
    return longint'(time_ns);
  endfunction

  // --------------------------------------------------------------------------
  // Register bus
  // --------------------------------------------------------------------------
  task automatic cfg_access(input bit write, input int addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    int waited;
    @(negedge clk);
    cfg_req.valid = 1'b1;
    cfg_req.write = write;
    cfg_req.addr = CFG_ADDR_W'(addr);
    cfg_req.wdata = wdata;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > 5000) $fatal(1, "register access %h hangs", addr);
    end while (!cfg_rsp.ready);
    rdata = cfg_rsp.rdata;
    err   = cfg_rsp.err;
    @(negedge clk);
    cfg_req.valid = 1'b0;
  endtask

  task automatic wr(input int addr, input logic [31:0] data, input bit expect_err = 1'b0);
    logic [31:0] rd;
    bit          err;
    cfg_access(1'b1, addr, data, rd, err);
    `CHECK(err == expect_err, ("write %h: err %0d, expected %0d", addr, err, expect_err))
  endtask

  task automatic rd(input int addr, output logic [31:0] data, input bit expect_err = 1'b0);
    bit err;
    cfg_access(1'b0, addr, '0, data, err);
    `CHECK(err == expect_err, ("read %h: err %0d, expected %0d", addr, err, expect_err))
  endtask

  task automatic rd_check(input int addr, input logic [31:0] expected);
    logic [31:0] data;
    rd(addr, data);
    `CHECK(data === expected, ("read %h = %h, expected %h", addr, data, expected))
  endtask

  function automatic int padr(input int p, input int offset);
    return p * 32'h1000 + offset;
  endfunction

  // --------------------------------------------------------------------------
  // Admission model: answers every swap request after a delay
  // --------------------------------------------------------------------------
  bit refuse_next;
  int swap_reqs;
  int irq_pulses;

  initial begin
    swap_ack      = 1'b0;
    swap_ack_port = '0;
    swap_ok       = 1'b0;
    forever begin
      @(posedge clk);
      if (swap_req) begin
        automatic logic [PORT_W-1:0] p = swap_port;
        swap_reqs++;
        repeat (20) @(posedge clk);
        @(negedge clk);
        swap_ack      = 1'b1;
        swap_ack_port = p;
        swap_ok       = !refuse_next;
        refuse_next   = 1'b0;
        @(negedge clk);
        swap_ack = 1'b0;
      end
    end
  end

  always @(posedge clk) if (rst_n && irq_swap) irq_pulses++;

  // --------------------------------------------------------------------------
  // Gate list model
  // --------------------------------------------------------------------------
  typedef struct {
    longint     base;
    longint     cycle;
    longint     ext;
    int         len;
    logic [7:0] gates[LIST_LEN];
    logic [1:0] op[LIST_LEN];
    longint     intv[LIST_LEN];
  } list_t;

  // Segment 0 is the state before any list runs. Segment i runs from its
  // change time.
  list_t        seg_list  [NUM_PORTS] [MAX_SEGS];
  longint       seg_time  [NUM_PORTS] [MAX_SEGS];
  longint       seg_commit[NUM_PORTS] [MAX_SEGS];
  int           num_segs  [NUM_PORTS];
  logic   [7:0] idle_gates[NUM_PORTS];
  bit           gate_en   [NUM_PORTS];
  list_t        admin_m   [NUM_PORTS];

  function automatic longint modulo(input longint a, input longint b);
    longint r;
    r = a % b;
    if (r < 0) r += b;
    return r;
  endfunction

  function automatic int entry_at(input list_t l, input longint t);
    longint pos;
    longint acc;
    pos = modulo(t - l.base, l.cycle);
    acc = 0;
    for (int i = 0; i < l.len; i++) begin
      acc += l.intv[i];
      if (pos < acc || i == l.len - 1) return i;
    end
    return l.len - 1;
  endfunction

  function automatic longint list_next_boundary(input list_t l, input longint t);
    longint pos;
    longint acc;
    longint start;
    pos   = modulo(t - l.base, l.cycle);
    start = t - pos;
    acc   = 0;
    for (int i = 0; i < l.len - 1; i++) begin
      acc += l.intv[i];
      if (acc > pos && acc < l.cycle) return start + acc;
    end
    return start + l.cycle;
  endfunction

  // A list that has taken over stays in force when time later steps back
  // before its change time.
  int seg_floor[NUM_PORTS];

  function automatic int seg_at(input int p, input longint t);
    int s;
    s = seg_floor[p];
    for (int i = seg_floor[p] + 1; i < num_segs[p]; i++) if (t >= seg_time[p][i]) s = i;
    return s;
  endfunction

  // The cycle before a change is extended when the change falls less than
  // the extension after the cycle boundary before it.
  function automatic logic [7:0] expect_gates(input int p, input longint t);
    int     s;
    longint boundary;
    longint pos;
    if (!gate_en[p]) return 8'hFF;
    s = seg_at(p, t);
    if (s + 1 < num_segs[p] && s > 0) begin
      list_t l;
      l        = seg_list[p][s];
      pos      = modulo(seg_time[p][s+1] - l.base, l.cycle);
      boundary = seg_time[p][s+1] - pos;
      // The extension needs the change pending before the boundary, and the
      // approval lands up to a few microseconds after the commit.
      if (pos != 0 && pos < l.ext && t >= boundary) begin
        if (boundary >= seg_commit[p][s+1] + 3000) return l.gates[l.len-1];
        if (boundary >= seg_commit[p][s+1]) return 8'hxx;
      end
    end
    if (s == 0) return idle_gates[p];
    return seg_list[p][s].gates[entry_at(seg_list[p][s], t)];
  endfunction

  // Hold follows the last hold or release operation at or before the
  // current entry, looking back through the cycle.
  function automatic bit expect_hold(input int p, input longint t, input bit prev);
    int s;
    int e;
    if (!gate_en[p] || !PREEMPT_EN) return 1'b0;
    s = seg_at(p, t);
    if (s == 0) return prev;
    e = entry_at(seg_list[p][s], t);
    for (int k = 0; k < seg_list[p][s].len; k++) begin
      automatic int i = (e - k + seg_list[p][s].len) % seg_list[p][s].len;
      if (seg_list[p][s].op[i] == 2'd1) return 1'b1;
      if (seg_list[p][s].op[i] == 2'd2) return 1'b0;
    end
    return prev;
  endfunction

  function automatic longint next_change(input int p, input longint t);
    int     s;
    longint n;
    s = seg_at(p, t);
    n = t + 1_000_000;
    if (s > 0) n = list_next_boundary(seg_list[p][s], t);
    if (s + 1 < num_segs[p] && seg_time[p][s+1] < n) n = seg_time[p][s+1];
    return n;
  endfunction

  function automatic longint close_time(input int p, input int c, input longint t);
    longint tt;
    tt = t;
    for (int k = 0; k < 4000; k++) begin
      if (!expect_gates(p, tt) [c]) return tt;
      tt = next_change(p, tt);
      if (tt > t + 100_000) return tt;
    end
    return tt;
  endfunction

  function automatic bit late_match(input int p, input logic [7:0] g, input longint t);
    for (int k = 0; k <= 8; k++) if (g === expect_gates(p, t - 25 * k)) return 1'b1;
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Gate edge checker
  // --------------------------------------------------------------------------
  bit gate_check_en[NUM_PORTS];
  bit hold_check_en[NUM_PORTS];
  int gate_checks;
  logic [7:0] exp_now;
  logic [7:0] exp_late;

  always @(posedge clk) begin
    if (rst_n && init_done) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (seg_at(p, raw_hist[3]) > seg_floor[p]) seg_floor[p] = seg_at(p, raw_hist[3]);
        if (gate_check_en[p]) begin
          exp_now  = expect_gates(p, raw_hist[1]);
          exp_late = expect_gates(p, raw_hist[2]);
          if (cycles - last_step_cycle < 12
              || (cycles - last_step_cycle < 3000 && (gate_state[p] === 8'h00
                  || late_match(
                  p, gate_state[p], raw_hist[1]
              )))) begin
            // step not yet seen, the list restarting after it, or catching up
            // through the edges that passed while it restarted
          end else if ($isunknown(exp_now) || $isunknown(exp_late)) begin
            // extension of the cycle before the change cannot be told
          end else if (gate_state[p] !== exp_now && gate_state[p] !== exp_late) begin
            errors++;
            if (errors < 20)
              $error(
                  "port %0d t=%0d gates %h expected %h or %h",
                  p,
                  raw_hist[1],
                  gate_state[p],
                  exp_now,
                  exp_late
              );
          end
          gate_checks++;
          if (hold_check_en[p] && cycles - last_step_cycle > 3000) begin
            if (mm_hold[p] !== expect_hold(
                    p, raw_hist[1], mm_hold[p]
                ) && mm_hold[p] !== expect_hold(
                    p, raw_hist[2], mm_hold[p]
                )) begin
              errors++;
              if (errors < 20) $error("port %0d t=%0d hold %b", p, raw_hist[1], mm_hold[p]);
            end
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Buffer, reader and wire models
  // --------------------------------------------------------------------------
  typedef struct {
    int          length;
    logic [11:0] vid;
    bit          seq;
    bit          cut;
    int          id;
    int          stored;  // length a cut-through reader reports, 0 for none
    longint      ended;   // time at which a cut-through frame has ended good, 0 for never
  } frame_t;

  frame_t queue_m            [  NUM_QUEUES] [          $];
  int     reload             [  NUM_QUEUES];
  int     start_cnt          [NUM_CHANNELS];
  int     len_cnt            [NUM_CHANNELS];
  int     len_value          [NUM_CHANNELS];
  longint deq_ns             [NUM_CHANNELS];
  longint true_end_ps        [NUM_CHANNELS];
  int     busy_cnt           [NUM_CHANNELS];
  bit     busy_hold          [NUM_CHANNELS];
  bit     guard_check_en     [   NUM_PORTS];
  bit     prio_check_en      [   NUM_PORTS];
  int     deq_count          [   NUM_PORTS] [NUM_CLASSES];
  longint deq_bytes          [   NUM_PORTS] [NUM_CLASSES];
  int     gaps               [NUM_CHANNELS];
  bit     gap_check_en       [NUM_CHANNELS];
  int     guard_checks;
  int     cut_len_delay = 12;
  longint last_start_ps      [NUM_CHANNELS];
  int     last_deq_id        [NUM_CHANNELS];
  int     next_id;
  bit     valid_d            [  NUM_QUEUES];
  int     order_last         [  NUM_QUEUES];
  // copies discarded above QMAX_SDU, and whether the wire was still busy
  int     discards           [   NUM_PORTS] [NUM_CLASSES];
  int     discard_cycle      [   NUM_PORTS] [NUM_CLASSES];
  bit     discard_busy       [   NUM_PORTS] [NUM_CLASSES];
  int     sdu_drops_m        [   NUM_PORTS];
  // next cut-through copy dropped by its reader before its first beat
  bit     drop_next          [NUM_CHANNELS];
  int     drop_cnt           [NUM_CHANNELS];

  // Interface Specification 4.6: a stored copy longer than QMAX_SDU of its
  // class is discarded at the head of its queue.
  function automatic bit above_qmax(input int p, input int c, input frame_t f);
    return !f.cut && f.length > int'(qmax_sdu[p][c]);
  endfunction

  function automatic longint wire_bytes(input int p, input frame_t f, input int c);
    longint n;
    n = (f.cut && f.stored == 0) ? longint'(qmax_sdu[p][c]) : (f.cut ? f.stored : f.length);
    if (!(untag_en[p] && untag_vid[p] == f.vid)) n += 4;
    if (f.seq) n += 6;
    if (n < 60) n = 60;
    return n + 24;
  endfunction

  // wire time in ps
  function automatic longint wire_ps(input int p, input longint bytes);
    return (p < NUM_FAST_PORTS) ? bytes * 800 : bytes * 8000;
  endfunction

  task automatic push_frame(input int p, input int c, input int length,
                            input logic [11:0] vid = 12'd1, input bit seq = 1'b0,
                            input bit cut = 1'b0, input int stored = 0,
                            input longint ended = 0);
    frame_t f;
    f.length = length;
    f.stored = stored;
    f.ended  = ended;
    f.vid    = vid;
    f.seq    = seq;
    f.cut    = cut;
    f.id     = next_id++;
    queue_m[p*NUM_CLASSES+c].push_back(f);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      head          <= '0;
      rd_busy       <= '0;
      tx_done       <= '0;
      cut_len_valid <= '0;
      cut_len       <= '0;
      cut_started   <= '0;
      cut_drop      <= '0;
      foreach (start_cnt[ch]) start_cnt[ch] = 0;
      foreach (drop_cnt[ch]) drop_cnt[ch] = 0;
      foreach (len_cnt[ch]) len_cnt[ch] = 0;
    end else begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (deq_valid[ch] && deq_discard[ch]) begin
          automatic int     p = ch % NUM_PORTS;
          automatic int     c = deq_class[ch];
          automatic int     q = p * NUM_CLASSES + c;
          automatic frame_t f;
          `CHECK(!rd_busy[ch], ("discard on busy channel %0d", ch))
          `CHECK(head[q].valid && queue_m[q].size() > 0, ("discard of empty queue %0d", q))
          `CHECK(express_map[p][c] == (ch < NUM_PORTS), ("class %0d on wrong channel %0d", c, ch))
          if (queue_m[q].size() > 0) begin
            f = queue_m[q].pop_front();
            `CHECK(f.id > order_last[q], ("queue %0d out of order", q))
            order_last[q] = f.id;
            `CHECK(above_qmax(p, c, f), ("port %0d class %0d discarded a frame of %0d bytes%s", p, c,
                                         f.length, f.cut ? ", cut through" : ""))
          end
          discards[p][c]++;
          sdu_drops_m[p]++;
          discard_cycle[p][c] = cycles;
          discard_busy[p][c]  = wire_free[ch] > now() * 1000;
          reload[q]           = 2;
          busy_cnt[ch]        = 2;
        end
        if (deq_valid[ch] && !deq_discard[ch]) begin
          automatic int     p = ch % NUM_PORTS;
          automatic int     c = deq_class[ch];
          automatic int     q = p * NUM_CLASSES + c;
          automatic frame_t f;
          automatic longint start_ps;
          automatic longint end_ps;
          automatic longint bytes;
          `CHECK(!rd_busy[ch], ("deq on busy channel %0d", ch))
          `CHECK(head[q].valid && queue_m[q].size() > 0, ("deq of empty queue %0d", q))
          `CHECK(express_map[p][c] == (ch < NUM_PORTS), ("class %0d on wrong channel %0d", c, ch))
          for (int other = ch + 1; other < NUM_CHANNELS; other++) begin
            `CHECK(!(deq_valid[other] && other % NUM_PORTS == p && deq_class[other] == c),
                   ("two channels on queue %0d", q))
          end
          if (prio_check_en[p]) begin
            for (int h = c + 1; h < NUM_CLASSES; h++) begin
              if (express_map[p][h] == express_map[p][c] && valid_d[p*NUM_CLASSES+h]
                  && gate_state[p][h]) begin
                errors++;
                $error("port %0d dequeued class %0d over ready class %0d", p, c, h);
              end
            end
          end
          if (queue_m[q].size() > 0) begin
            f = queue_m[q].pop_front();
            `CHECK(f.id > order_last[q], ("queue %0d out of order", q))
            order_last[q] = f.id;
            `CHECK(!above_qmax(p, c, f), ("port %0d class %0d sent a stored frame of %0d bytes", p, c,
                                          f.length))
            bytes    = wire_bytes(p, f, c);
            start_ps = (now() + START_LAT_NS) * 1000;
            if (wire_free[ch] > start_ps) start_ps = wire_free[ch];
            else if (gap_check_en[ch]) begin
              gaps[ch]++;
              if (gaps[ch] < 4)
                $display(
                    "gap on channel %0d: deq at %0d ns, wire free at %0d ps",
                    ch,
                    now(),
                    wire_free[ch]
                );
            end
            end_ps            = start_ps + wire_ps(p, bytes);
            wire_free[ch]     = end_ps;
            last_start_ps[ch] = start_ps;
            last_deq_id[ch]   = f.id;
            if (!(f.cut && drop_next[ch])) done_at[ch].push_back(end_ps);
            deq_count[p][c]++;
            deq_bytes[p][c] += bytes;
            if (guard_check_en[p] && ch < NUM_PORTS && cycles - last_step_cycle > 24) begin
              automatic longint close;
              close = close_time(p, c, start_ps / 1000);
              guard_checks++;
              if (close * 1000 < end_ps) begin
                errors++;
                $error(
                    "port %0d class %0d frame of %0d bytes ends at %0d ps after its gate closes at %0d ns",
                    p, c, bytes, end_ps, close);
              end
            end
          end
          reload[q]    = 2;
          busy_cnt[ch] = 2 + f.length / 32;
          deq_ns[ch]   = now();
          // a cut-through reader passes its first word a few cycles after
          // the dequeue and reports the stored length once the frame ends
          if (f.cut) begin
            busy_cnt[ch]    = 16 + f.stored / 32;
            start_cnt[ch]   = 4;
            len_cnt[ch]     = (f.stored > 0) ? cut_len_delay : 0;
            len_value[ch]   = f.stored;
            true_end_ps[ch] = end_ps;
            // the drop pulse follows the started pulse of a dropped copy
            drop_cnt[ch]    = drop_next[ch] ? 5 : 0;
            drop_next[ch]   = 1'b0;
          end
        end
      end

      // head valid in the cycle the dequeue was decided
      for (int q = 0; q < NUM_QUEUES; q++) valid_d[q] = head[q].valid;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (reload[q] > 0) reload[q]--;
        head[q].valid <= (reload[q] == 0) && (queue_m[q].size() > 0)
                         && !(deq_valid[q % NUM_PORTS + ((q / NUM_CLASSES) * 0)] && 1'b0);
        if (queue_m[q].size() > 0) begin
          // a cut-through head shows its stored length once its frame has ended
          automatic bit ended = queue_m[q][0].cut && queue_m[q][0].ended != 0
                              && now() >= queue_m[q][0].ended;
          head[q].length    <= queue_m[q][0].cut ? (ended ? LEN_W'(queue_m[q][0].stored) : '0)
                                                 : LEN_W'(queue_m[q][0].length);
          head[q].vid       <= queue_m[q][0].vid;
          head[q].seq_valid <= queue_m[q][0].seq;
          head[q].cut       <= queue_m[q][0].cut;
          head[q].ended     <= ended;
        end
      end
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (deq_valid[ch]) begin
          automatic int q = (ch % NUM_PORTS) * NUM_CLASSES + deq_class[ch];
          head[q].valid <= 1'b0;
        end
        if (busy_cnt[ch] > 0) busy_cnt[ch]--;
        cut_started[ch]   <= (start_cnt[ch] == 1);
        cut_drop[ch]      <= (drop_cnt[ch] == 1);
        if (drop_cnt[ch] > 0) drop_cnt[ch]--;
        cut_len_valid[ch] <= (len_cnt[ch] == 1);
        cut_len[ch]       <= LEN_W'(len_value[ch]);
        if (start_cnt[ch] > 0) start_cnt[ch]--;
        if (len_cnt[ch] > 0) len_cnt[ch]--;
        rd_busy[ch] <= (busy_cnt[ch] > 0) || deq_valid[ch] || busy_hold[ch];
        tx_done[ch] <= 1'b0;
        if (done_at[ch].size() > 0 && done_at[ch][0] <= now() * 1000) begin
          void'(done_at[ch].pop_front());
          tx_done[ch] <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Head to dequeue latency
  // --------------------------------------------------------------------------
  int head_rise  [NUM_QUEUES];
  bit head_prev  [NUM_QUEUES];
  int deq_latency[NUM_QUEUES];

  always @(posedge clk) begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (rst_n && deq_valid[ch]) begin
        automatic int q = (ch % NUM_PORTS) * NUM_CLASSES + deq_class[ch];
        deq_latency[q] = cycles - head_rise[q];
      end
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (head[q].valid && !head_prev[q]) head_rise[q] = cycles;
      head_prev[q] = head[q].valid;
    end
  end

  // --------------------------------------------------------------------------
  // List programming
  // --------------------------------------------------------------------------
  task automatic write_list(input int p, input longint base, input longint cyc, input longint ext,
                            input int n, input logic [7:0] gates[], input longint intvs[],
                            input logic [1:0] ops[] = '{});
    admin_m[p].base  = base;
    admin_m[p].cycle = cyc;
    admin_m[p].ext   = ext;
    admin_m[p].len   = n;
    for (int i = 0; i < n; i++) begin
      admin_m[p].gates[i] = gates[i];
      admin_m[p].op[i]    = (ops.size() > i) ? ops[i] : 2'd0;
      admin_m[p].intv[i]  = intvs[i];
      wr(padr(p, 'h800 + 8 * i), {22'd0, admin_m[p].op[i], gates[i]});
      wr(padr(p, 'h804 + 8 * i), 32'(intvs[i]));
    end
    wr(padr(p, 'h004), base[31:0]);
    wr(padr(p, 'h008), base[63:32]);
    wr(padr(p, 'h00C), 32'(cyc));
    wr(padr(p, 'h010), 32'(ext));
    wr(padr(p, 'h014), n);
  endtask

  // Commits the admin list and checks the change time it gets.
  task automatic commit_list(input int p, input bit expect_future, input bit refuse = 1'b0);
    logic   [31:0] lo;
    logic   [31:0] hi;
    logic   [31:0] status;
    longint        t0;
    longint        ct;
    int            polls;
    bit            checking;
    // The gate check pauses until the change time is known, because a change
    // time already reached while polling cannot be read back.
    checking         = gate_check_en[p];
    gate_check_en[p] = 1'b0;
    refuse_next      = refuse;
    t0               = now();
    wr(padr(p, 'h000), {16'd0, idle_gates[p], 6'd0, 2'b11});
    gate_en[p] = 1'b1;
    polls = 0;
    do begin
      rd(padr(p, 'h018), status);
      `CHECK(status[0] || !status[3],
             ("port %0d change time valid without pending, status %h", p, status))
      polls++;
    end while (polls < 400 && status[0] && !status[3]);
    if (refuse) begin
      `CHECK(!status[0] && !status[3] && status[2],
             ("port %0d refused change status %h", p, status))
      gate_check_en[p] = checking;
      return;
    end
    lo = '0;
    hi = '0;
    if (status[3]) begin
      rd(padr(p, 'h030), lo);
      rd(padr(p, 'h034), hi);
      rd(padr(p, 'h018), status);
      `CHECK(!status[3] || {hi, lo} != 0, ("port %0d CHANGE reads 0 with the change time valid", p))
    end
    ct = longint'({hi, lo});
    if ({hi, lo} == 0) begin
      ct = admin_m[p].base;
      if (ct < t0) ct = t0 + modulo(admin_m[p].base - t0, admin_m[p].cycle);
    end
    if (expect_future) begin
      `CHECK(ct == admin_m[p].base,
             ("port %0d change time %0d, expected base %0d", p, ct, admin_m[p].base))
    end else begin
      `CHECK(modulo(ct - admin_m[p].base, admin_m[p].cycle
             ) == 0 && ct >= t0 && ct <= t0 + admin_m[p].cycle + 2000,
             ("port %0d change time %0d is not the next cycle of base %0d after %0d", p, ct,
              admin_m[p].base, t0))
    end
    $display("[%0d] port %0d change at %0d ns, committed at %0d", cycles, p, ct, t0);
    seg_list[p][num_segs[p]]   = admin_m[p];
    seg_time[p][num_segs[p]]   = ct;
    seg_commit[p][num_segs[p]] = t0;
    num_segs[p]++;
    repeat (4) @(posedge clk);
    gate_check_en[p] = checking;
  endtask

  task automatic do_step(input longint to_ns);
    step_to_ns = to_ns;
    step_req   = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic do_move(input longint ns);
    move_ns  = ns;
    move_req = 1'b1;
    while (move_req) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  task automatic wait_ns(input longint ns);
    longint t_end;
    t_end = now() + ns;
    while (now() < t_end) @(posedge clk);
  endtask

  task automatic wait_swap(input int p);
    int polls;
    logic [31:0] status;
    polls = 0;
    do begin
      rd(padr(p, 'h018), status);
      polls++;
    end while (status[0] && polls < 5000);
    `CHECK(!status[0], ("port %0d change never happened", p))
  endtask

  // --------------------------------------------------------------------------
  // Summary model
  // --------------------------------------------------------------------------
  task automatic check_summary(input int p, input bank_e bank, input list_t l);
    longint dur          [LIST_LEN];
    longint cum;
    longint runs_len     [       $];
    bit     runs_open    [       $];
    longint closed_max;
    longint open_min;
    longint lead_closed;
    longint trail_closed;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cum = 0;
      runs_len.delete();
      runs_open.delete();
      for (int i = 0; i < l.len; i++) begin
        longint e;
        e = (i == l.len - 1) ? l.cycle : ((cum + l.intv[i] > l.cycle) ? l.cycle : cum + l.intv[i]);
        dur[i] = (e > cum) ? e - cum : 0;
        if (e > cum) cum = e;
        if (dur[i] > 0) begin
          if (runs_len.size() > 0 && runs_open[$] == l.gates[i][c]) runs_len[$] += dur[i];
          else begin
            runs_len.push_back(dur[i]);
            runs_open.push_back(l.gates[i][c]);
          end
        end
      end
      lead_closed  = runs_open[0] ? 0 : runs_len[0];
      trail_closed = runs_open[$] ? 0 : runs_len[$];
      if (runs_len.size() == 1) begin
        closed_max = runs_open[0] ? 0 : 64'hFFFF_FFFF;
        open_min   = runs_open[0] ? 64'hFFFF_FFFF : 0;
      end else begin
        if (runs_open[0] == runs_open[$]) begin
          runs_len[0] += runs_len[$];
          void'(runs_len.pop_back());
          void'(runs_open.pop_back());
        end
        closed_max = 0;
        open_min   = 64'hFFFF_FFFF;
        foreach (runs_len[k]) begin
          if (runs_open[k] && runs_len[k] < open_min) open_min = runs_len[k];
          if (!runs_open[k] && runs_len[k] > closed_max) closed_max = runs_len[k];
        end
      end
      @(negedge clk);
      sum_req  = 1'b1;
      sum_port = PORT_W'(p);
      sum_bank = bank;
      @(negedge clk);
      sum_req = 1'b0;
      `CHECK(sum[c].valid, ("port %0d bank %0d summary not valid", p, bank))
      `CHECK(sum[c].cycle_time == l.cycle, ("summary cycle %0d", sum[c].cycle_time))
      `CHECK(
          sum[c].closed_max == closed_max && sum[c].open_min == open_min
             && sum[c].lead_closed == lead_closed && sum[c].trail_closed == trail_closed,
          ("port %0d bank %0d class %0d summary %0d %0d %0d %0d expected %0d %0d %0d %0d", p, bank,
              c, sum[c].closed_max, sum[c].open_min, sum[c].lead_closed, sum[c].trail_closed,
              closed_max, open_min, lead_closed, trail_closed))
      rd_check(padr(p, (bank == BANK_OPER ? 'h100 : 'h200) + 'h10 * c), 32'(closed_max));
      rd_check(padr(p, (bank == BANK_OPER ? 'h104 : 'h204) + 'h10 * c), 32'(open_min));
    end
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task automatic test_registers();
    logic [31:0] data;
    $display("[%0d] registers", cycles);
    rd_check(padr(0, 'h000), 32'hFF00);
    rd_check(padr(3, 'h018), 32'hFF00);
    rd_check(padr(5, 'h040), 32'hFF);
    rd_check(padr(6, 'h044), 32'd0);
    wr(padr(6, 'h044), 32'd1, 1'b1);
    rd_check(padr(7, 'h07C), 32'd1518);
    rd_check('h8000, 32'd16);
    rd_check('h800C, 32'd0);
    // TIME_STEP_THRESH takes 0 to 16
    wr('h8000, 32'd17, 1'b1);
    wr('h8000, 32'hFFFF_FFFF, 1'b1);
    rd_check('h8000, 32'd16);
    wr('h8000, 32'd3);
    rd_check('h8000, 32'd3);
    wr('h8000, 32'd16);
    rd_check('h8000, 32'd16);
    rd(padr(2, 'h050), data, 1'b1);
    rd('h8010, data, 1'b1);
    rd('h9000, data, 1'b1);
    wr(padr(2, 'h018), 32'h1, 1'b1);
    wr('h8004, 32'h1, 1'b1);
    wr(padr(2, 'hC00), 32'h1, 1'b1);
    wr(padr(4, 'h068), 32'd800);
    rd_check(padr(4, 'h068), 32'd800);
    `CHECK(qmax_sdu[4][2] == 800, ("QMAX_SDU not exported"))
    // QMAX_SDU takes 60 to 2047 bytes, bits 31:11 ignored
    wr(padr(4, 'h068), 32'd59, 1'b1);
    wr(padr(4, 'h068), 32'd0, 1'b1);
    wr(padr(4, 'h068), 32'h800, 1'b1);
    rd_check(padr(4, 'h068), 32'd800);
    wr(padr(4, 'h068), 32'd60);
    rd_check(padr(4, 'h068), 32'd60);
    wr(padr(4, 'h068), 32'hFFFF_F83C);
    rd_check(padr(4, 'h068), 32'd60);
    wr(padr(4, 'h068), 32'd1518);
    // a change needs a cycle time and a length of 1 to 128
    wr(padr(6, 'h00C), 32'd0);
    wr(padr(6, 'h014), 32'd3);
    wr(padr(6, 'h000), 32'hFF03, 1'b1);
    wr(padr(6, 'h00C), 32'd1000);
    wr(padr(6, 'h014), 32'd0);
    wr(padr(6, 'h000), 32'hFF03, 1'b1);
    wr(padr(6, 'h014), 32'd129);
    wr(padr(6, 'h000), 32'hFF03, 1'b1);
    // and a cycle time and every interval of the list of at least 16 ns
    wr(padr(6, 'h804), 32'd16);
    wr(padr(6, 'h80C), 32'd15);
    wr(padr(6, 'h00C), 32'd15);
    wr(padr(6, 'h014), 32'd1);
    wr(padr(6, 'h000), 32'hFF03, 1'b1);
    wr(padr(6, 'h00C), 32'd1000);
    wr(padr(6, 'h014), 32'd2);
    wr(padr(6, 'h000), 32'hFF03, 1'b1);
    // time readback latches the high word
    rd(('h8004), data);
    rd(('h8008), data);
    `CHECK(data == 0, ("TIME_HI %h", data))
    // shaper writes refused on a port with reservations
    port_reserved[3] = 1'b1;
    wr(padr(3, 'h080), 32'h105, 1'b1);
    port_reserved[3] = 1'b0;
    wr(padr(3, 'h080), 32'h105);
    `CHECK(shaped_map[3] == 8'h20, ("shaped map %h", shaped_map[3]))
    wr(padr(3, 'h080), 32'h0);
    test_gate_enable_lock();
    // entry readback
    wr(padr(6, 'h808), 32'h2A5);
    wr(padr(6, 'h80C), 32'd4321);
    rd_check(padr(6, 'h808), 32'h2A5);
    rd_check(padr(6, 'h80C), 32'd4321);
    wr(padr(6, 'h80C), 32'd99);
    rd_check(padr(6, 'h808), 32'h2A5);
  endtask

  // A port with reservations refuses every PORT_CTRL write that changes
  // GATE_ENABLE, with or without CONFIG_CHANGE, and takes the others.
  task automatic test_gate_enable_lock();
    logic [31:0] data;
    $display("[%0d] GATE_ENABLE locked by reservations on port 3", cycles);
    wr(padr(3, 'h800), 32'hFF);
    wr(padr(3, 'h804), 32'd1000);
    wr(padr(3, 'h00C), 32'd1000);
    wr(padr(3, 'h014), 32'd1);
    port_reserved[3] = 1'b1;
    wr(padr(3, 'h000), 32'hFF01, 1'b1);
    rd_check(padr(3, 'h000), 32'hFF00);
    `CHECK(gate_state[3] == 8'hFF, ("port 3 gates %h after a refused write", gate_state[3]))
    wr(padr(3, 'h000), 32'hFF03, 1'b1);
    rd(padr(3, 'h018), data);
    `CHECK(data[0] == 1'b0, ("change pending after a refused CONFIG_CHANGE"))
    rd_check(padr(3, 'h000), 32'hFF00);
    wr(padr(3, 'h000), 32'h7F00);
    rd_check(padr(3, 'h000), 32'h7F00);
    wr(padr(3, 'h000), 32'h7F01, 1'b1);
    rd_check(padr(3, 'h000), 32'h7F00);
    wr(padr(3, 'h000), 32'hFF00);
    port_reserved[3] = 1'b0;
    wr(padr(3, 'h000), 32'hFF01);
    rd_check(padr(3, 'h000), 32'hFF01);
    port_reserved[3] = 1'b1;
    wr(padr(3, 'h000), 32'hFF00, 1'b1);
    rd_check(padr(3, 'h000), 32'hFF01);
    port_reserved[3] = 1'b0;
    wr(padr(3, 'h000), 32'hFF00);
    wr(padr(3, 'h014), 32'd0);
    wr(padr(3, 'h00C), 32'd0);
  endtask

  // Stored copies longer than QMAX_SDU leave the head of their queue without
  // waiting for their gate, the wire or the shaper, and are charged nothing.
  // A frame of exactly QMAX_SDU and a cut-through head are sent.
  task automatic test_sdu_discard();
    int q;
    int expected;
    int sent;
    $display("[%0d] stored frames above QMAX_SDU", cycles);

    // closed gates on port 7
    q = 7 * NUM_CLASSES + 3;
    sent = deq_count[7][3];
    wr(padr(7, 'h06C), 32'd200);
    wr(padr(7, 'h000), 32'h0001);
    push_frame(7, 3, 500);
    push_frame(7, 3, 201);
    push_frame(7, 3, 200);
    wait_ns(100);
    `CHECK(deq_latency[q] == 6, ("first copy discarded %0d cycles after its head", deq_latency[q]))
    wait_ns(400);
    `CHECK(discards[7][3] == 2 && deq_count[7][3] == sent && queue_m[q].size() == 1,
           ("closed gate: %0d discarded, %0d sent, %0d left", discards[7][3],
            deq_count[7][3] - sent, queue_m[q].size()))
    rd_check(padr(7, 'h044), 32'd2);
    wr(padr(7, 'h044), 32'd0, 1'b1);
    wr(padr(7, 'h000), 32'hFF00);
    wait_ns(3000);
    `CHECK(deq_count[7][3] == sent + 1 && queue_m[q].size() == 0,
           ("frame of QMAX_SDU bytes not sent"))
    wr(padr(7, 'h06C), 32'd1518);

    // a discard behind a frame on the wire is not charged, so the frame
    // behind it follows without a gap
    q = 0 * NUM_CLASSES + 5;
    wr(padr(0, 'h000), 32'hFF00);
    wr(padr(0, 'h074), 32'd300);
    gaps[0] = 0;
    push_frame(0, 5, 300);
    push_frame(0, 5, 1000);
    push_frame(0, 5, 120);
    while (queue_m[q].size() > 2) @(posedge clk);
    gap_check_en[0] = 1'b1;
    while (queue_m[q].size() > 0) @(posedge clk);
    gap_check_en[0] = 1'b0;
    `CHECK(discards[0][5] == 1 && gaps[0] == 0,
           ("discard on a busy wire: %0d discarded, %0d gaps", discards[0][5], gaps[0]))
    `CHECK(discard_busy[0][5], ("discard waited for the wire"))
    wait_ns(3000);

    // no shaper charge: the frame behind the discarded one finds credit 0
    wr(padr(0, 'h078), 32'd200);
    wr(padr(0, 'h084), 32'd8533);
    wr(padr(0, 'h088), 32'd76800);
    wr(padr(0, 'h08C), 32'd4_000_000);
    wr(padr(0, 'h090), -32'sd50_000_000);
    wr(padr(0, 'h080), 32'h106);
    wait_ns(200);
    sent = deq_count[0][6];
    push_frame(0, 6, 1000);
    push_frame(0, 6, 100);
    wait_ns(200);
    `CHECK(discards[0][6] == 1 && deq_count[0][6] == sent + 1,
           ("shaped class: %0d discarded, %0d sent", discards[0][6], deq_count[0][6] - sent))
    wr(padr(0, 'h080), 32'h0);
    wr(padr(0, 'h078), 32'd1518);
    wr(padr(0, 'h074), 32'd1518);
    wait_ns(3000);

    // order on the preemptable channel, with a cut-through head above the
    // limit first and an express class beside it
    q = 5 * NUM_CLASSES + 2;
    sent = deq_count[5][2];
    wr(padr(5, 'h040), 32'hC0);
    wr(padr(5, 'h068), 32'd500);
    expected = 0;
    push_frame(5, 2, 0, 12'd1, 1'b0, 1'b1, 900);
    for (int i = 0; i < 30; i++) begin
      automatic int length = 60 + (i * 137) % 941;
      push_frame(5, 2, length, 12'd1, 1'(i % 2));
      if (length > 500) expected++;
      if (i % 3 == 0) push_frame(5, 7, 1518);
    end
    while (queue_m[q].size() > 0 || queue_m[5*NUM_CLASSES+7].size() > 0) @(posedge clk);
    wait_ns(20_000);
    `CHECK(discards[5][2] == expected && deq_count[5][2] - sent == 31 - expected,
           ("port 5: %0d discarded, %0d sent, expected %0d and %0d", discards[5][2],
            deq_count[5][2] - sent, expected, 31 - expected))
    rd_check(padr(5, 'h044), 32'(sdu_drops_m[5]));
    rd_check(padr(0, 'h044), 32'(sdu_drops_m[0]));
    rd_check(padr(7, 'h044), 32'(sdu_drops_m[7]));
    rd_check(padr(1, 'h044), 32'd0);
    wr(padr(5, 'h068), 32'd1518);
    wr(padr(5, 'h040), 32'hFF);
  endtask

  task automatic test_priority();
    $display("[%0d] strict priority and back-to-back", cycles);
    prio_check_en[0] = 1'b1;
    prio_check_en[2] = 1'b1;
    for (int i = 0; i < 20; i++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        push_frame(0, c, 64 + 97 * ((i + c) % 15));
        push_frame(2, c, 60 + 13 * i);
      end
    end
    gaps[0] = 0;
    gaps[2] = 0;
    wait_ns(3000);
    gap_check_en[0] = 1'b1;
    gap_check_en[2] = 1'b1;
    while (queue_m[0*8+0].size() > 1 || queue_m[2*8+0].size() > 1) @(posedge clk);
    gap_check_en[0] = 1'b0;
    gap_check_en[2] = 1'b0;
    while (queue_m[0*8+0].size() > 0 || queue_m[2*8+0].size() > 0) @(posedge clk);
    wait_ns(20_000);
    `CHECK(gaps[0] == 0 && gaps[2] == 0,
           ("wire idle between queued frames: %0d %0d", gaps[0], gaps[2]))
    `CHECK(chan_idle[0] && chan_idle[2], ("channels not idle after traffic"))
    // higher class frames arriving while lower ones flow
    for (int i = 0; i < 60; i++) begin
      push_frame(0, i % 3, 64 + 50 * (i % 5));
      push_frame(2, i % 3, 64);
    end
    for (int i = 0; i < 40; i++) begin
      wait_ns(97 + 31 * (i % 7));
      push_frame(0, 6, 64);
      push_frame(2, 5, 64);
    end
    while (queue_m[0*8+0].size() > 0 || queue_m[2*8+0].size() > 0) @(posedge clk);
    wait_ns(5000);
    prio_check_en[0] = 1'b0;
    prio_check_en[2] = 1'b0;
  endtask

  // A cut-through head on an idle channel leaves one cycle after it becomes
  // valid and a stored head AGE_MIN + 1 cycles after. Once the reader reports
  // the stored length of a cut-through copy, its true wire time replaces the
  // charge at QMAX_SDU, so the frame behind it finds no idle wire and the
  // channel turns idle when the copy has been sent.
  task automatic test_cut_charge(input int p);
    int q;
    int ch;
    int lengths[4] = '{64, 200, 60, 1000};
    q  = p * NUM_CLASSES + 7;
    ch = p;
    $display("[%0d] cut-through charge and dequeue timing on port %0d", cycles, p);
    gaps[ch] = 0;
    for (int i = 0; i < 4; i++) begin
      push_frame(p, 7, 0, 12'd5, 1'(i % 2), 1'b1, lengths[i]);
      while (queue_m[q].size() > 0) @(posedge clk);
      @(posedge clk);
      `CHECK(deq_latency[q] == 1,
             ("cut-through head dequeued %0d cycles after it was valid", deq_latency[q]))
      // a stored frame right behind it
      gap_check_en[ch] = 1'b1;
      push_frame(p, 7, 100 + 300 * i, 12'd5, 1'b0);
      while (queue_m[q].size() > 0) @(posedge clk);
      gap_check_en[ch] = 1'b0;
      while (now() * 1000 < wire_free[ch] + 100_000) @(posedge clk);
      `CHECK(chan_idle[ch], ("channel %0d not idle after its frames were sent", ch))
    end
    `CHECK(gaps[ch] == 0, ("wire idle %0d times behind a cut-through copy", gaps[ch]))

    // a run of corrected cut-through copies keeps the wire busy as stored
    // frames would
    for (int i = 0; i < 40; i++) push_frame(p, 7, 0, 12'd5, 1'b0, 1'b1, 60);
    while (queue_m[q].size() > 37) @(posedge clk);
    gap_check_en[ch] = 1'b1;
    while (queue_m[q].size() > 1) @(posedge clk);
    gap_check_en[ch] = 1'b0;
    while (queue_m[q].size() > 0) @(posedge clk);
    `CHECK(gaps[ch] == 0, ("wire idle %0d times in a run of cut-through copies", gaps[ch]))
    while (now() * 1000 < wire_free[ch] + 100_000) @(posedge clk);

    // a stored head on an idle channel
    push_frame(p, 6, 300, 12'd5, 1'b0);
    while (queue_m[p*NUM_CLASSES+6].size() > 0) @(posedge clk);
    @(posedge clk);
    `CHECK(deq_latency[p*NUM_CLASSES+6] == 6,
           ("stored head dequeued %0d cycles after it was valid", deq_latency[p*NUM_CLASSES+6]))
    wait_ns(5000);
  endtask

  // Interface Specification 4.7: a cut-through copy discarded before its
  // first beat gets no transmit done. Its drop pulse ends it instead, so the
  // channel turns idle once its charge has run out and the next head on it
  // leaves as on an idle channel.
  task automatic test_cut_drop(input int p);
    int q;
    int ch;
    q  = p * NUM_CLASSES + 7;
    ch = p;
    $display("[%0d] cut-through copy dropped without a beat on port %0d", cycles, p);
    `CHECK(chan_idle[ch], ("channel %0d not idle before the dropped copy", ch))

    // The reader reports the one word it let go as the stored length.
    drop_next[ch] = 1'b1;
    push_frame(p, 7, 0, 12'd5, 1'b0, 1'b1, WORD_BYTES);
    while (queue_m[q].size() > 0) @(posedge clk);
    `CHECK(!chan_idle[ch], ("channel %0d idle with a cut-through copy in flight", ch))
    while (now() * 1000 < wire_free[ch] + 100_000) @(posedge clk);
    `CHECK(drop_cnt[ch] == 0 && done_at[ch].size() == 0, ("drop model of channel %0d", ch))
    `CHECK(chan_idle[ch], ("channel %0d not idle after its copy was dropped", ch))

    // a stored head behind it finds an idle channel
    push_frame(p, 6, 300, 12'd5, 1'b0);
    while (queue_m[p*NUM_CLASSES+6].size() > 0) @(posedge clk);
    @(posedge clk);
    `CHECK(deq_latency[p*NUM_CLASSES+6] == 6,
           ("stored head dequeued %0d cycles after it was valid behind a dropped copy",
            deq_latency[p*NUM_CLASSES+6]))
    while (now() * 1000 < wire_free[ch] + 100_000) @(posedge clk);
    `CHECK(chan_idle[ch], ("channel %0d not idle after the frame behind the dropped copy", ch))
    wait_ns(5000);
  endtask

  task automatic test_preempt();
    $display("[%0d] express and preemptable channels", cycles);
    wr(padr(5, 'h040), 32'hC0);
    prio_check_en[5] = 1'b1;
    for (int i = 0; i < 10; i++) begin
      for (int c = 0; c < NUM_CLASSES; c++) push_frame(5, c, 200);
    end
    while (queue_m[5*8+0].size() > 0 || queue_m[5*8+7].size() > 0) @(posedge clk);
    `CHECK(deq_count[5][7] == 10 && deq_count[5][0] == 10, ("preempt counts"))
    wait_ns(30_000);
    prio_check_en[5] = 1'b0;
    wr(padr(5, 'h040), 32'hFF);
  endtask

  // Ports 3 and 5 each have the other's express reader at NUM_PORTS - p, so
  // a preemptable channel that reads the wrong busy line shows on either.
  task automatic test_reader_busy();
    int ports[2] = '{3, 5};
    int held [2];
    if (!PREEMPT_EN) return;
    $display("[%0d] preemptable readers busy on ports 3 and 5", cycles);
    foreach (ports[i]) wr(padr(ports[i], 'h040), 32'hC0);

    // own reader busy, express readers idle
    foreach (ports[i]) busy_hold[NUM_PORTS+ports[i]] = 1'b1;
    repeat (2) @(posedge clk);
    foreach (ports[i]) push_frame(ports[i], 2, 300);
    held = '{0, 0};
    repeat (200) begin
      @(posedge clk);
      foreach (ports[i]) begin
        `CHECK(!rd_busy[ports[i]], ("express reader of port %0d busy", ports[i]))
        if (deq_valid[NUM_PORTS+ports[i]]) held[i]++;
      end
    end
    foreach (ports[i]) begin
      `CHECK(held[i] == 0,
             ("port %0d dequeued %0d frames to its busy preemptable reader", ports[i], held[i]))
    end
    @(negedge clk);
    foreach (ports[i]) busy_hold[NUM_PORTS+ports[i]] = 1'b0;
    wait_ns(10_000);
    foreach (ports[i]) begin
      `CHECK(queue_m[ports[i]*NUM_CLASSES+2].size() == 0,
             ("port %0d frame left after its preemptable reader freed", ports[i]))
    end

    // express readers busy, own readers free
    foreach (ports[i]) busy_hold[ports[i]] = 1'b1;
    repeat (2) @(posedge clk);
    foreach (ports[i]) push_frame(ports[i], 4, 300);
    held = '{-1, -1};
    for (int waited = 0; waited < 1000 && (held[0] < 0 || held[1] < 0); waited++) begin
      @(posedge clk);
      foreach (ports[i]) if (held[i] < 0 && deq_valid[NUM_PORTS+ports[i]]) held[i] = waited;
    end
    foreach (ports[i]) begin
      `CHECK(held[i] >= 0 && held[i] <= DEQ_LAT_MAX,
             ("port %0d preemptable frame dequeued after %0d cycles with the express reader busy",
              ports[i], held[i]))
    end

    @(negedge clk);
    foreach (ports[i]) busy_hold[ports[i]] = 1'b0;
    foreach (ports[i]) queue_m[ports[i]*NUM_CLASSES+4].delete();
    wait_ns(10_000);
    foreach (ports[i]) wr(padr(ports[i], 'h040), 32'hFF);
  endtask

  task automatic test_gates();
    logic   [7:0] g1[] = '{8'h81, 8'h42, 8'h24, 8'hFF};
    longint       i1[] = '{3000, 2500, 1500, 3000};
    logic   [1:0] o1[] = '{2'd1, 2'd0, 2'd2, 2'd0};
    logic   [7:0] g2[] = '{8'h0F, 8'hF0, 8'h3C};
    longint       i2[] = '{4000, 4000, 2000};
    logic   [7:0] g3[] = '{8'h11, 8'hEE};
    longint       i3[] = '{6000, 6000};
    $display("[%0d] gate lists and changes on port 1", cycles);
    gate_check_en[1]  = 1'b1;
    guard_check_en[1] = 1'b1;

    // base in the future
    write_list(1, now() + 20_000, 10_000, 0, 4, g1, i1, o1);
    commit_list(1, 1'b1);
    check_summary(1, BANK_ADMIN, admin_m[1]);
    for (int i = 0; i < 30; i++) begin
      for (int c = 0; c < NUM_CLASSES; c++) push_frame(1, c, 60 + 211 * ((i * 3 + c) % 7));
    end
    // a pending list is frozen
    wr(padr(1, 'h808), 32'h1, 1'b1);
    wr(padr(1, 'h00C), 32'd5000, 1'b1);
    wr(padr(1, 'h004), 32'd5000, 1'b1);
    wr(padr(1, 'h000), 32'hFF03, 1'b1);
    wr(padr(1, 'h000), 32'h0F01, 1'b1);
    rd_check(padr(1, 'h80C), 32'd2500);
    wait_swap(1);
    hold_check_en[1] = 1'b1;
    check_summary(1, BANK_OPER, admin_m[1]);
    rd_check(padr(1, 'h200), 32'd0);
    rd_check(padr(1, 'hC08), 32'h42);
    rd_check(padr(1, 'h02C), 32'd4);
    // cut-through heads are charged at the class limit
    wr(padr(1, 'h06C), 32'd900);
    for (int i = 0; i < 6; i++) push_frame(1, 3, 0, 12'd5, 1'b0, 1'b1);
    wait_ns(25_000);
    wr(padr(1, 'h06C), 32'd1518);

    // base in the past, extension of the oper list 0
    write_list(1, 1234, 10_000, 4000, 3, g2, i2);
    commit_list(1, 1'b0);
    for (int i = 0; i < 30; i++) begin
      for (int c = 0; c < NUM_CLASSES; c++) push_frame(1, c, 1500 - 97 * ((i + c) % 9));
    end
    wait_swap(1);
    wait_ns(30_000);

    // base in the past, the oper extension of 4000 ns applies when in reach
    write_list(1, 777, 12_000, 0, 2, g3, i3);
    commit_list(1, 1'b0);
    wait_swap(1);
    wait_ns(40_000);

    // the oper cycle before the change is extended when the change falls
    // less than the extension after a cycle boundary
    write_list(1, now() + 15_000, 10_000, 3000, 3, g2, i2);
    commit_list(1, 1'b1);
    wait_swap(1);
    wait_ns(12_000);
    write_list(1,
               seg_time[1][num_segs[1]-1] + 10_000 * ((now() - seg_time[1][num_segs[1]-1]) / 10_000 + 3) + 1200,
               12_000, 0, 2, g3, i3);
    commit_list(1, 1'b1);
    wait_swap(1);
    wait_ns(20_000);

    // refused change leaves nothing pending
    write_list(1, now() + 5000, 12_000, 0, 2, g3, i3);
    commit_list(1, 1'b1, 1'b1);
    wait_ns(10_000);
    while (queue_m[1*8+0].size() > 0 || queue_m[1*8+4].size() > 0) @(posedge clk);
  endtask

  task automatic test_guard_swap();
    logic   [7:0] g1[] = '{8'h08, 8'h01};
    longint       i1[] = '{9000, 3000};
    logic   [7:0] g2[] = '{8'h01, 8'h08};
    longint       i2[] = '{2000, 8000};
    $display("[%0d] change during a guard band on port 0", cycles);
    gate_check_en[0]  = 1'b1;
    guard_check_en[0] = 1'b1;
    write_list(0, 0, 12_000, 0, 2, g1, i1);
    commit_list(0, 1'b0);
    wait_swap(0);
    for (int i = 0; i < 60; i++) push_frame(0, 3, 1518);
    for (int i = 0; i < 60; i++) push_frame(0, 0, 1200);
    wait_ns(30_000);
    // the change lands inside the open window of class 3, which the new list
    // closes first
    write_list(0, now() + 6000 - modulo(now(), 12_000) + 24_000, 12_000, 0, 2, g2, i2);
    commit_list(0, 1'b1);
    wait_swap(0);
    wait_ns(40_000);
  endtask

  task automatic test_steps();
    logic   [ 7:0] g1     [] = '{8'h03, 8'h0C, 8'h30, 8'hC0};
    longint        i1     [] = '{1000, 2000, 3000, 4000};
    logic   [31:0] count;
    logic   [31:0] status;
    $display("[%0d] time steps on port 6", cycles);
    gate_check_en[6] = 1'b1;
    write_list(6, 500, 10_000, 0, 4, g1, i1);
    commit_list(6, 1'b0);
    wait_swap(6);
    wait_ns(15_000);
    do_step(now() + 3_456_789);
    wait_ns(20_000);
    do_step(now() - 1_234_567);
    wait_ns(20_000);
    // a forward step of 700 ns closes the gates from its first sample
    do_step(now() + 700);
    repeat (3) @(posedge clk);
    `CHECK(gate_state[6] === 8'h00,
           ("gates %h after a step of 700 ns, closed expected", gate_state[6]))
    rd(padr(6, 'h018), status);
    `CHECK(status[1], ("LIST_STATUS %h after a step of 700 ns, restarting expected", status))
    wait_ns(20_000);
    // a forward move of exactly the threshold is ordinary time, which the
    // gate checker follows without a restart
    do_move(16);
    rd(padr(6, 'h018), status);
    `CHECK(!status[1], ("LIST_STATUS %h after a move of 16 ns, running expected", status))
    rd('h800C, count);
    `CHECK(count == 3 && step_pulses == 3 && moves_driven == 1,
           ("steps counted %0d, pulses %0d after a move of 16 ns", count, step_pulses))
    wait_ns(5_000);
    // a pending change keeps its time across a step
    write_list(6, now() + 30_000, 10_000, 0, 4, g1, i1);
    commit_list(6, 1'b1);
    wait_ns(5_000);
    do_step(now() - 4_000);
    wait_swap(6);
    wait_ns(20_000);
    rd('h800C, count);
    `CHECK(count == 4 && step_pulses == 4, ("steps counted %0d, pulses %0d", count, step_pulses))
  endtask

  task automatic test_cbs();
    int     f0;
    longint b0;
    longint t0;
    longint rate;
    $display("[%0d] credit-based shaper on port 0", cycles);
    gate_en[0] = 1'b0;
    gate_check_en[0] = 1'b0;
    guard_check_en[0] = 1'b0;
    wr(padr(0, 'h000), 32'hFF00);
    // class 5 at 1 Gb/s on a 10 Gb/s port
    wr(padr(0, 'h084), 32'd8533);
    wr(padr(0, 'h088), 32'd76800);
    // hiCredit covers one best-effort frame, loCredit one maximum frame
    wr(padr(0, 'h08C), 32'd4_000_000);
    wr(padr(0, 'h090), -32'sd50_000_000);
    wr(padr(0, 'h080), 32'h105);
    for (int i = 0; i < 80; i++) push_frame(0, 5, 500);
    for (int i = 0; i < 400; i++) push_frame(0, 1, 1000);
    wait_ns(10_000);
    b0 = deq_bytes[0][5];
    t0 = now();
    wait_ns(150_000);
    rate = (deq_bytes[0][5] - b0) * 8 * 1000 / (now() - t0);
    $display("class 5 rate %0d Mb/s", rate);
    `CHECK(rate > 880 && rate < 1120, ("shaped rate %0d Mb/s, expected 1000", rate))
    wr(padr(0, 'h080), 32'h0);
    foreach (queue_m[q]) if (q / NUM_CLASSES == 0) queue_m[q].delete();
    wait_ns(20_000);
  endtask

  // Negative credit left by a burst returns to 0 while no frame waits, so a
  // frame offered after the recovery time starts without a credit wait.
  task automatic test_cbs_recovery();
    longint idle_slope = 8533;
    longint send_slope = 76800;
    longint lo_credit = 50_000_000;
    longint wire_units;
    longint deficit;
    longint recover_ps;
    longint ready_ps;
    int     waited;
    $display("[%0d] credit recovery without a waiting frame on port 0", cycles);
    wr(padr(0, 'h084), 32'(idle_slope));
    wr(padr(0, 'h088), 32'(send_slope));
    wr(padr(0, 'h08C), 32'd4_000_000);
    wr(padr(0, 'h090), 32'(-lo_credit));
    wr(padr(0, 'h080), 32'h105);

    for (int i = 0; i < 3; i++) push_frame(0, 5, 1500);
    while (queue_m[0*8+5].size() > 0) @(posedge clk);

    // The last frame starts at a credit of 0 or more and spends the send
    // slope for each cycle of its wire time, in units of 1/60 ns.
    wire_units = wire_bytes(0, '{length: 1500, vid: 12'd1, seq: 1'b0, cut: 1'b0, id: 0, stored: 0, ended: 0}, 5) * 48;
    deficit    = send_slope * ((wire_units + 124) / 125);
    if (deficit > lo_credit) deficit = lo_credit;
    recover_ps = ((deficit + idle_slope - 1) / idle_slope) * (CYCLE_FS / 1000);
    ready_ps   = wire_free[0] + recover_ps + 200_000;
    $display("  credit down to -%0d, back to 0 by %0d ns", deficit, ready_ps / 1000);
    while (now() * 1000 < ready_ps) @(posedge clk);

    push_frame(0, 5, 200);
    waited = 0;
    while (queue_m[0*8+5].size() > 0 && waited < 20_000) begin
      @(posedge clk);
      waited++;
    end
    `CHECK(waited <= DEQ_LAT_MAX, ("frame after credit recovery waited %0d cycles", waited))
    wait_ns(5000);
    wr(padr(0, 'h080), 32'h0);
  endtask

  // A cut-through frame of a shaped class spends credit for its own wire time
  // once the reader reports its length, as a stored frame of that length
  // would. The expected credit follows 802.1Qav: it rises at the idle slope
  // while a frame waits and the class does not send, falls at the send slope
  // while the class sends, and the next frame leaves once it is back at 0.
  // The report comes during the start latency or, with a longer delay, while
  // the frame is on the wire.
  task automatic test_cbs_cut(input int p, input int report_delay);
    longint rate_mbps = (p < NUM_FAST_PORTS) ? 10_000 : 1_000;
    longint idle_slope = (rate_mbps / 10) * 4096 / 480;
    longint send_slope = (rate_mbps - rate_mbps / 10) * 4096 / 480;
    longint hi_credit = 4_000_000;
    longint lo_credit = 50_000_000;
    int     q = p * NUM_CLASSES + 7;
    frame_t cut;
    longint start_cycles;
    longint send_cycles;
    longint credit;
    longint recover_cycles;
    longint first_deq;
    longint expected;
    longint seen;
    $display("[%0d] shaper credit of a cut-through frame on port %0d, length after %0d cycles",
             cycles, p, report_delay);
    gate_en[p]        = 1'b0;
    gate_check_en[p]  = 1'b0;
    guard_check_en[p] = 1'b0;
    wr(padr(p, 'h000), 32'hFF00);
    wr(padr(p, 'h084), 32'(idle_slope));
    wr(padr(p, 'h088), 32'(send_slope));
    wr(padr(p, 'h08C), 32'(hi_credit));
    wr(padr(p, 'h090), 32'(-lo_credit));
    wr(padr(p, 'h080), 32'h107);
    wait_ns(5_000);

    // a 60-byte cut-through frame, then a stored frame that waits for credit
    cut_len_delay = report_delay;
    push_frame(p, 7, 0, 12'd5, 1'b0, 1'b1, 60);
    while (queue_m[q].size() > 0) @(posedge clk);
    first_deq = cycles;
    push_frame(p, 7, 200, 12'd5, 1'b0);

    cut = '{length: 0, vid: 12'd5, seq: 1'b0, cut: 1'b1, id: 0, stored: 60, ended: 0};
    start_cycles = (START_LAT_NS * 1_000_000 + CYCLE_FS - 1) / CYCLE_FS;
    send_cycles = (wire_ps(p, wire_bytes(p, cut, 7)) * 1000 + CYCLE_FS - 1) / CYCLE_FS;
    credit = idle_slope * start_cycles;
    if (credit > hi_credit) credit = hi_credit;
    credit -= send_slope * send_cycles;
    if (credit < -lo_credit) credit = -lo_credit;
    recover_cycles = (-credit + idle_slope - 1) / idle_slope;
    expected = first_deq + start_cycles + send_cycles + recover_cycles;

    while (queue_m[q].size() > 0) @(posedge clk);
    seen = cycles;
    $display("  credit down to %0d, next frame at cycle %0d, expected %0d", credit,
             seen - first_deq, expected - first_deq);
    `CHECK(
        seen >= expected - 40 && seen <= expected + 40,
        ("frame after a cut-through frame left %0d cycles after it, expected %0d", seen - first_deq, expected - first_deq))
    cut_len_delay = 12;
    wait_ns(10_000);
    wr(padr(p, 'h080), 32'h0);
  endtask

  // A random list and random traffic on a 1 Gb/s port, drawn from the seed.
  task automatic test_random();
    logic   [7:0] gates [];
    longint       intvs [];
    longint       total;
    int           n;
    int           p;
    p = 3;
    n = $urandom_range(2, 6);
    gates = new[n];
    intvs = new[n];
    total = 0;
    for (int i = 0; i < n; i++) begin
      gates[i] = 8'($urandom_range(1, 255));
      intvs[i] = $urandom_range(2000, 20000);
      total += intvs[i];
    end
    $display("[%0d] random list of %0d entries on port %0d", cycles, n, p);
    gate_check_en[p]  = 1'b1;
    guard_check_en[p] = 1'b1;
    write_list(p, $urandom_range(0, 100_000), total + $urandom_range(0, 4000) - 2000, 0, n, gates,
               intvs);
    commit_list(p, 1'b0);
    for (int i = 0; i < n; i++)
      $display("  entry %0d gates %h interval %0d", i, gates[i], intvs[i]);
    $display("  cycle %0d base %0d", admin_m[p].cycle, admin_m[p].base);
    // every fourth frame is a cut-through copy that reports its length
    for (int i = 0; i < 80; i++) begin
      automatic int length = $urandom_range(60, 1518);
      if (i % 4 == 3) begin
        push_frame(p, $urandom_range(0, 7), 0, 12'($urandom_range(1, 2)), 1'($urandom_range(0, 1)),
                   1'b1, length);
      end else begin
        push_frame(p, $urandom_range(0, 7), length, 12'($urandom_range(1, 2)), 1'($urandom_range(
                   0, 1)));
      end
    end
    wait_ns(100_000);

    // a second random list while frames wait, its base in the future or past
    for (int i = 0; i < n; i++) begin
      gates[i] = 8'($urandom_range(1, 255));
      intvs[i] = $urandom_range(2000, 20000);
    end
    if ($urandom_range(0, 1)) begin
      write_list(p, now() + $urandom_range(8000, 40000), total, $urandom_range(0, 8000), n, gates,
                 intvs);
      commit_list(p, 1'b1);
    end else begin
      write_list(p, $urandom_range(0, 100_000), total, 0, n, gates, intvs);
      commit_list(p, 1'b0);
    end
    for (int i = 0; i < n; i++)
      $display("  entry %0d gates %h interval %0d", i, gates[i], intvs[i]);
    wait_ns(150_000);
    gate_check_en[p]  = 1'b0;
    guard_check_en[p] = 1'b0;
    wr(padr(p, 'h000), 32'hFF00);
    gate_en[p] = 1'b0;
    while (queue_m[p*8+0].size() + queue_m[p*8+1].size() + queue_m[p*8+2].size()
           + queue_m[p*8+3].size() + queue_m[p*8+4].size() + queue_m[p*8+5].size()
           + queue_m[p*8+6].size() + queue_m[p*8+7].size() > 0)
      @(posedge clk);
  endtask

  // A change time some cycles ahead of the running list, with the new list
  // closing class 4 first. A class 4 frame of 1,200 bytes (982.4 ns on the
  // wire) made ready 960 ns before the change cannot end before it, so it
  // waits for the second entry of the new list (Interface Specification,
  // section 4.6). With an extension, the cycle before the change runs on to
  // it, and with an entry past the nominal cycle end that closes class 4,
  // class 4 already closes at the nominal end.
  task automatic test_guard_change_ahead(input longint ext, input bit past_end);
    logic   [7:0] run_gates[] = '{8'h10, 8'h00};
    longint       run_intvs[] = '{1000, 200};
    logic   [7:0] new_gates[] = '{8'h00, 8'h10};
    longint       new_intvs[] = '{300, 1700};
    longint       change;
    int           id;
    $display("[%0d] frame ahead of a change past the next cycle start, extension %0d, entry past the end %0d",
             cycles, ext, past_end);
    gate_check_en[0]  = 1'b1;
    guard_check_en[0] = 1'b1;
    write_list(0, 0, 1000, ext, past_end ? 2 : 1, run_gates, run_intvs);
    commit_list(0, 1'b0);
    wait_swap(0);
    change = (now() / 1000 + 12) * 1000 + (past_end ? 150 : 40);
    write_list(0, change, 2000, 0, 2, new_gates, new_intvs);
    commit_list(0, 1'b1);
    while (now() < change - 960) @(posedge clk);
    push_frame(0, 4, 1200);
    id = next_id - 1;
    while (queue_m[4].size() > 0 && now() < change + 4000) @(posedge clk);
    `CHECK(queue_m[4].size() == 0, ("frame ahead of the change never left"))
    `CHECK(last_deq_id[0] == id && last_start_ps[0] >= (change + 300) * 1000
           && last_start_ps[0] <= (change + 500) * 1000,
           ("frame ready %0d ns before the change started at %0d ps, expected from %0d ns",
            960, last_start_ps[0], change + 300))
    wait_swap(0);
    wait_ns(3000);
  endtask

  // Two running entries of 1,719 and 536 ns with class 4 open, and a new list
  // that opens class 4 for only 495 ns from a change time 91 ns into a
  // running cycle. A class 4 frame of 1,491 bytes (1,215.2 ns on the wire)
  // made ready 150, 333 or 600 ns before the change never fits while the new
  // list stands. The running list of the next round lets it go.
  task automatic test_guard_change_short();
    logic   [7:0] run_gates[] = '{8'h10, 8'h10};
    longint       run_intvs[] = '{1719, 536};
    logic   [7:0] new_gates[] = '{8'h10, 8'h52, 8'h00};
    longint       new_intvs[] = '{276, 219, 1760};
    longint       lead     [] = '{150, 333, 600};
    longint       change;
    gate_check_en[0]  = 1'b1;
    guard_check_en[0] = 1'b1;
    foreach (lead[i]) begin
      $display("[%0d] frame %0d ns ahead of a change into a short window", cycles, lead[i]);
      write_list(0, 0, 2255, 0, 2, run_gates, run_intvs);
      commit_list(0, 1'b0);
      wait_swap(0);
      while (queue_m[4].size() > 0) @(posedge clk);
      change = (now() / 2255 + 6) * 2255 + 91;
      write_list(0, change, 2255, 0, 3, new_gates, new_intvs);
      commit_list(0, 1'b1);
      while (now() < change - lead[i]) @(posedge clk);
      push_frame(0, 4, 1491);
      wait_swap(0);
      while (now() < change + 3 * 2255) @(posedge clk);
      `CHECK(queue_m[4].size() == 1, ("frame made ready %0d ns before the change left", lead[i]))
    end
    write_list(0, 0, 2255, 0, 2, run_gates, run_intvs);
    commit_list(0, 1'b0);
    wait_swap(0);
    while (queue_m[4].size() > 0) @(posedge clk);
    wait_ns(2000);
  endtask

  // While the change time is being computed the change is taken to happen at
  // once, so no class 4 frame leaves when the new list closes class 4 first.
  // The running list keeps every gate open and class 4 has a backlog of
  // 100-byte frames. The base lies in the past, so the change time is
  // divided out, which takes the longest.
  bit computing_watch;
  int computing_cycles;
  int computing_releases;
  bit computing_seen;

  always @(posedge clk) begin
    automatic bit computing = dut.g_port[0].u_port.u_engine.o_computing;
    if (computing_watch && computing && computing_seen) begin
      computing_cycles++;
      if (deq_valid[0] && deq_class[0] == 3'd4) computing_releases++;
    end
    computing_seen <= computing;
  end

  task automatic test_guard_computing();
    logic   [7:0] run_gates[] = '{8'hFF};
    longint       run_intvs[] = '{1000};
    logic   [7:0] new_gates[] = '{8'h00, 8'hFF};
    longint       new_intvs[] = '{300, 700};
    $display("[%0d] release while a change time is computed", cycles);
    gate_check_en[0]  = 1'b1;
    guard_check_en[0] = 1'b1;
    write_list(0, 0, 1000, 0, 1, run_gates, run_intvs);
    commit_list(0, 1'b0);
    wait_swap(0);
    for (int i = 0; i < 200; i++) push_frame(0, 4, 100);
    wait_ns(2000);
    write_list(0, 500, 1000, 0, 2, new_gates, new_intvs);
    computing_cycles   = 0;
    computing_releases = 0;
    computing_watch    = 1'b1;
    commit_list(0, 1'b0);
    computing_watch = 1'b0;
    `CHECK(computing_cycles > 20, ("change time computed in %0d cycles", computing_cycles))
    `CHECK(computing_releases == 0,
           ("%0d class 4 frames released while the change time was computed", computing_releases))
    wait_swap(0);
    while (queue_m[4].size() > 0) @(posedge clk);
    wait_ns(2000);
  endtask

  // A 100-byte cut-through frame of class 6 queued while class 6 is closed
  // is timed at its own wire time (128 bytes, 102.4 ns) once it has ended,
  // so it and the two stored frames behind it leave in the next 600 ns
  // window, which a frame timed at QMAX_SDU (1,552 bytes) never fits
  // (Interface Specification, section 4.7).
  task automatic test_cut_ended();
    logic   [7:0] gates[] = '{8'hBF, 8'h40};
    longint       intvs[] = '{2400, 600};
    longint       window;
    $display("[%0d] cut-through head timed at its length once ended", cycles);
    gate_check_en[0]  = 1'b1;
    guard_check_en[0] = 1'b1;
    write_list(0, 0, 3000, 0, 2, gates, intvs);
    commit_list(0, 1'b0);
    wait_swap(0);
    while (modulo(now(), 3000) < 100 || modulo(now(), 3000) > 200) @(posedge clk);
    window = now() - modulo(now(), 3000) + 2400;
    push_frame(0, 6, 0, 12'd1, 1'b0, 1'b1, 100, now() + 80);
    push_frame(0, 6, 100);
    push_frame(0, 6, 100);
    while (now() < window + 600) @(posedge clk);
    `CHECK(queue_m[6].size() == 0,
           ("%0d class 6 frames left after the window behind an ended cut-through frame",
            queue_m[6].size()))
    `CHECK(last_start_ps[0] >= window * 1000 && last_start_ps[0] <= (window + 600) * 1000,
           ("last class 6 frame started at %0d ps, outside the window from %0d ns", last_start_ps[0],
            window))
    // a cut-through frame that has not ended keeps the QMAX_SDU charge
    while (modulo(now(), 3000) < 100 || modulo(now(), 3000) > 200) @(posedge clk);
    window = now() - modulo(now(), 3000) + 2400;
    push_frame(0, 6, 0, 12'd1, 1'b0, 1'b1, 100);
    while (now() < window + 600) @(posedge clk);
    `CHECK(queue_m[6].size() == 1, ("cut-through frame that has not ended left in a short window"))
    queue_m[6][0].ended = now();
    while (queue_m[6].size() > 0) @(posedge clk);
    wait_ns(2000);
  endtask

  // Reset under traffic, then an access in the first cycle after the
  // initialization sweep.
  task automatic test_reset();
    logic [31:0] data;
    bit          err;
    $display("[%0d] reset under traffic", cycles);
    for (int i = 0; i < 20; i++) push_frame(2, 4, 700);
    wait_ns(3000);
    @(negedge clk);
    rst_n = 1'b0;
    foreach (gate_check_en[p]) gate_check_en[p] = 1'b0;
    foreach (hold_check_en[p]) hold_check_en[p] = 1'b0;
    foreach (guard_check_en[p]) guard_check_en[p] = 1'b0;
    @(posedge clk);
    repeat (3) begin
      @(posedge clk);
      `CHECK(deq_valid == '0 && gate_state == '1 && mm_hold == '0 && !swap_req && !irq_swap,
             ("outputs active in reset"))
    end
    foreach (queue_m[q]) queue_m[q].delete();
    foreach (done_at[ch]) done_at[ch].delete();
    foreach (wire_free[ch]) wire_free[ch] = 0;
    foreach (order_last[q]) order_last[q] = 0;
    @(negedge clk);
    cfg_req.valid = 1'b1;
    cfg_req.write = 1'b0;
    cfg_req.addr = CFG_ADDR_W'(padr(1, 'h018));
    rst_n = 1'b1;
    while (!init_done) begin
      @(posedge clk);
      `CHECK(!cfg_rsp.ready, ("register answered during initialization"))
    end
    do @(posedge clk); while (!cfg_rsp.ready);
    `CHECK(cfg_rsp.rdata == 32'hFF00 && !cfg_rsp.err, ("LIST_STATUS after reset %h", cfg_rsp.rdata))
    @(negedge clk);
    cfg_req.valid = 1'b0;
    rd_check(padr(1, 'h02C), 32'd0);
    rd_check('h800C, 32'd0);
    rd_check(padr(5, 'h044), 32'd0);
    `CHECK(chan_idle == '1 && gate_state == '1, ("state after reset"))
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    time_fs         = 64'd5_000_000_000;
    time_ns         = 5000;
    step_req        = 1'b0;
    move_req        = 1'b0;
    moves_driven    = 0;
    sent            = '{default: 0};
    rst_n           = 1'b0;
    cfg_req         = '0;
    sum_req         = 1'b0;
    sum_port        = '0;
    sum_bank        = BANK_OPER;
    port_reserved   = '0;
    untag_en        = '0;
    untag_vid       = '0;
    untag_en[1]     = 1'b1;
    untag_vid[1]    = 12'd1;
    errors          = 0;
    cycles          = 0;
    next_id         = 1;
    refuse_next     = 1'b0;
    last_step_cycle = -100000;
    for (int p = 0; p < NUM_PORTS; p++) begin
      num_segs[p]   = 1;
      idle_gates[p] = 8'hFF;
      gate_en[p]    = 1'b0;
    end
    foreach (order_last[q]) order_last[q] = 0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);
    `CHECK(gate_state == '1 && mm_hold == '0, ("outputs after reset"))

    test_registers();
    test_priority();
    test_cut_charge(4);
    test_cut_charge(1);
    test_cut_drop(4);
    test_cut_drop(1);
    test_preempt();
    test_reader_busy();
    test_gates();
    test_guard_swap();
    test_steps();
    test_cbs();
    test_cbs_recovery();
    test_cbs_cut(0, 12);
    test_cbs_cut(0, 45);
    test_cbs_cut(6, 12);
    test_cbs_cut(6, 200);
    test_sdu_discard();
    test_random();
    test_guard_change_ahead(0, 1'b0);
    test_guard_change_ahead(500, 1'b0);
    test_guard_change_ahead(500, 1'b1);
    test_guard_change_short();
    test_guard_computing();
    test_cut_ended();

    `CHECK(swap_reqs >= 10, ("only %0d swap requests", swap_reqs))
    `CHECK(irq_pulses == swap_reqs, ("%0d swap interrupts for %0d requests", irq_pulses, swap_reqs))
    `CHECK(guard_checks > 100, ("only %0d guard checks", guard_checks))
    test_reset();
    $display("cycles %0d, gate checks %0d, guard checks %0d, errors %0d", cycles, gate_checks,
             guard_checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
