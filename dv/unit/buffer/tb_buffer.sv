// ============================================================================
// tb_buffer.sv : rbt_buffer unit testbench
// ============================================================================
`timescale 1ns / 1ps

module tb_buffer;
  import rbt_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int WATCHDOG = 600000;
  localparam int EVT_LATENCY = 2;  // admission output to enqueue input
  localparam int HOLD_CYCLES = 300;  // parked frames wait this long
  localparam int EDGE_LENGTHS[8] = '{319, 320, 321, 352, 353, 800, 1000, 1518};
  localparam int UNALIGNED_LENGTHS[4] = '{288, 300, 301, 330};
  localparam int PAIR_LENGTHS[3] = '{200, 200, 1518};
  localparam int STOP_LIMITS[7] = '{512, 500, 496, 723, 1000, 1518, 60};
  localparam int STOP_EXTRAS[3] = '{0, 1, 40};
  localparam int MAX_STORED = 1536;  // 12 cells

  localparam int R_CELL_RES = 'h0000;
  localparam int R_CELL_SHR = 'h0004;
  localparam int R_NODE_RES = 'h0008;
  localparam int R_NODE_SHR = 'h000C;
  localparam int R_BE_CLASS = 'h0100;
  localparam int R_RESERVED = 'h0104;
  localparam int R_BUF_CTRL = 'h0200;
  localparam int R_FREE_CELLS = 'h0204;
  localparam int R_FREE_NODES = 'h0208;
  localparam int R_CELLS_USED = 'h0300;
  localparam int R_NODES_USED = 'h0304;
  localparam int R_DROPS = 'h0308;
  localparam int R_DEPTH = 'h0400;
  localparam int R_QUEUE_DROPS = 'h0500;
  localparam int R_READ_WAIT_MAX = 'h020C;
  localparam int READ_WAIT_LIMIT = 341;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic     [   NUM_PORTS-1:0]                             wr_valid;
  logic     [   NUM_PORTS-1:0]                             wr_ready;
  wr_word_t [   NUM_PORTS-1:0]                             wr_word;
  logic                                                    adm_in_valid;
  evt_t                                                    adm_in;
  logic                                                    adm_out_valid;
  evt_t                                                    adm_out;
  logic                                                    sel_recovery;
  logic     [   NUM_PORTS-1:0]                             sel_admitted;
  logic                                                    enq_valid;
  evt_t                                                    enq;
  logic                                                    rel_rd_valid;
  logic     [      CELL_W-1:0]                             rel_rd_frame;
  logic     [   NUM_PORTS-1:0][NUM_CLASSES-1:0]            express_map;
  logic     [NUM_CHANNELS-1:0]                             chan_idle;
  logic     [   NUM_PORTS-1:0][NUM_CLASSES-1:0][LEN_W-1:0] qmax_sdu;
  head_t    [  NUM_QUEUES-1:0]                             head;
  logic     [NUM_CHANNELS-1:0]                             deq_valid;
  logic     [NUM_CHANNELS-1:0]                             deq_discard;
  logic     [NUM_CHANNELS-1:0][    CLASS_W-1:0]            deq_class;
  logic     [NUM_CHANNELS-1:0]                             rd_busy;
  logic     [NUM_CHANNELS-1:0]                             cut_len_valid;
  logic     [NUM_CHANNELS-1:0][      LEN_W-1:0]            cut_len;
  logic     [NUM_CHANNELS-1:0]                             cut_started;
  logic     [NUM_CHANNELS-1:0]                             cut_drop;
  logic     [NUM_CHANNELS-1:0]                             rd_valid;
  logic     [NUM_CHANNELS-1:0]                             rd_ready;
  rd_word_t [NUM_CHANNELS-1:0]                             rd_word;
  logic                                                    init_done;
  cfg_req_t                                                cfg_req;
  cfg_rsp_t                                                cfg_rsp;

  logic     [   NUM_PORTS-1:0][NUM_CLASSES-1:0]            reserved_classes;
  logic     [   NUM_PORTS-1:0][    CLASS_W-1:0]            be_class;
  logic     [   NUM_PORTS-1:0]                             port_reserved = '0;

  rbt_buffer dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_wr_valid        (wr_valid),
      .o_wr_ready        (wr_ready),
      .i_wr_word         (wr_word),
      .i_adm_evt_valid   (adm_in_valid),
      .i_adm_evt         (adm_in),
      .o_adm_evt_valid   (adm_out_valid),
      .o_adm_evt         (adm_out),
      .i_sel_recovery    (sel_recovery),
      .i_sel_admitted    (sel_admitted),
      .i_enq_evt_valid   (enq_valid),
      .i_enq_evt         (enq),
      .i_rel_rd_valid    (rel_rd_valid),
      .i_rel_rd_frame    (rel_rd_frame),
      .i_express_map     (express_map),
      .i_chan_idle       (chan_idle),
      .i_qmax_sdu        (qmax_sdu),
      .o_head            (head),
      .i_deq_valid       (deq_valid),
      .i_deq_discard     (deq_discard),
      .i_deq_class       (deq_class),
      .o_rd_busy         (rd_busy),
      .o_cut_len_valid   (cut_len_valid),
      .o_cut_len         (cut_len),
      .o_cut_started     (cut_started),
      .o_cut_drop        (cut_drop),
      .o_rd_valid        (rd_valid),
      .i_rd_ready        (rd_ready),
      .o_rd_word         (rd_word),
      .o_reserved_classes(reserved_classes),
      .o_be_class        (be_class),
      .i_port_reserved   (port_reserved),
      .o_init_done       (init_done),
      .i_cfg_req         (cfg_req),
      .o_cfg_rsp         (cfg_rsp)
  );

  // --------------------------------------------------------------------------
  // Frames
  // --------------------------------------------------------------------------
  class frame_c;
    int           id;
    int           port;
    int           len;
    int           tclass;
    bit    [ 7:0] mask;
    int           handle;
    bit           hit;
    bit    [11:0] vid;
    byte          data                                            [];
    drop_e        start_drop;  // set by the filter model at START
    drop_e        end_drop;  // set upstream at END
    bit           frer_drop;  // discarded by elimination at END
    bit           held;  // parked in a recovery window
    bit           seq_valid;
    // decided by the buffer
    bit           seen_start;
    bit           admitted;
    bit           cut;
    bit    [ 7:0] out_mask;
    int           frame_cell;
    int           qclass                                          [NUM_PORTS];
    int           copies_left;
    bit           dequeued                                        [NUM_PORTS];
    int           first_in;
    int           enqueued;  // cycle of the enqueue event
  endclass

  frame_c frames  [int];
  int     next_id;

  function automatic byte pattern(int id, int index);
    if (index == 0) return byte'(id);
    if (index == 1) return byte'(id >> 8);
    return byte'((id * 7) + (index * 13) + (index >> 8));
  endfunction

  function automatic frame_c make_frame(int port, int len, int tclass, bit [7:0] mask, int handle,
                                        bit hit);
    frame_c f;
    f    = new();
    f.id = next_id;
    next_id++;
    f.port       = port;
    f.len        = len;
    f.tclass     = tclass;
    f.mask       = mask & ~(8'(1) << port);
    f.handle     = handle;
    f.hit        = hit;
    f.vid        = 12'($urandom_range(1, 4094));
    f.seq_valid  = $urandom_range(0, 1);
    f.start_drop = DROP_NONE;
    f.end_drop   = DROP_NONE;
    f.data       = new[len];
    for (int i = 0; i < len; i++) begin
      f.data[i] = pattern(f.id, i);
    end
    frames[f.id] = f;
    return f;
  endfunction

  // --------------------------------------------------------------------------
  // Model state and settings
  // --------------------------------------------------------------------------
  int errors;
  int cycle;
  frame_c port_q[NUM_PORTS][$];  // frames waiting to be sent
  frame_c drv_frame[NUM_PORTS];
  int drv_word[NUM_PORTS];
  int drv_gap[NUM_PORTS];
  int port_gap[NUM_PORTS];  // cycles between words
  evt_t evt_q[$];  // events toward the admission stage
  evt_t frer_pipe[EVT_LATENCY];
  bit frer_pipe_v[EVT_LATENCY];
  evt_t release_q[$];
  // a release given its descriptor read in the last cycle, emitted in this one
  bit rel_go;
  evt_t rel_evt;
  int rel_id;
  int release_at[$];
  int exp_q[NUM_QUEUES][$];  // expected frame ids per queue
  bit gate_open[NUM_PORTS];
  int ready_pct;
  bit serial_mode;  // one frame at a time, for exact limits
  int serial_wait;
  bit deq_block[NUM_CHANNELS];
  bit [7:0] admitted_ports[int];
  bit recovery_tab[int];
  bit ed_busy[NUM_CHANNELS];
  byte ed_data[NUM_CHANNELS][$];
  edit_desc_t ed_desc[NUM_CHANNELS];
  int pace[NUM_PORTS];
  int pace_cnt[NUM_PORTS];
  // editor with an input FIFO, drained at the exact line rate of its port
  localparam int EDIT_FIFO_WORDS = 4;
  localparam int RATE_STEP = 125;  // per cycle, against the word times below
  localparam int WORD_COST_FAST = 768;  // 6.144 cycles per word at 10 Gb/s
  localparam int WORD_COST_SLOW = 7680;  // 61.44 cycles per word at 1 Gb/s
  bit edit_fifo;
  bit ed_fifo_last[NUM_CHANNELS][$];
  bit tx_in_frame[NUM_CHANNELS];
  int tx_credit[NUM_PORTS];
  int dry_fifo[NUM_CHANNELS];
  int dry_events;
  int dry_cut;
  int overload_drops;
  // Microarchitecture, Queues and Readers: first word of a stored frame
  localparam int FIRST_WORD_LIMIT = 12;
  int cut_latency_max;
  int deq_cycle[NUM_CHANNELS];
  bit deq_alone[NUM_CHANNELS];
  int first_word_max;
  int first_word_samples;
  int first_word_late;
  int release_batch;
  int frames_out;
  int frames_aborted;
  int frames_vanished;
  int cut_frames;
  int sdu_stops;
  // stored lengths reported by the readers, and started pulses without a word
  int len_reports[NUM_CHANNELS][$];
  int started_alone;
  // drop pulses, and started pulses without a word in the cycle before
  int drop_pulses;
  bit started_alone_d[NUM_CHANNELS];
  // stored copies above QMAX_SDU, discarded by the scheduler model
  bit sdu_mode;
  int sdu_discards;
  int sdu_discards_sending;
  int sdu_discards_held;
  int sdu_discards_demoted;
  int sdu_discards_multicast;

  // buffer settings mirrored by the model
  int cfg_cell_res[NUM_CLASSES];
  int cfg_cell_shr[NUM_CLASSES];
  int cfg_node_res[NUM_CLASSES];
  int cfg_node_shr[NUM_CLASSES];
  int cfg_be[NUM_PORTS];
  bit [7:0] cfg_reserved[NUM_PORTS];
  bit cfg_cut_en;
  bit allow_drops;  // overload: refusals are accepted
  bit model_limits;  // predict admission from the model
  int m_cells[NUM_CLASSES];
  int m_nodes[NUM_CLASSES];
  int m_drops[NUM_CLASSES];
  int m_queue_drops[NUM_QUEUES];  // since the last reset

  // --------------------------------------------------------------------------
  // Register access
  // --------------------------------------------------------------------------
  task automatic cfg_access(input bit write, input int addr, input int wdata, output int rdata,
                            output bit err);
    cfg_req <= '{valid: 1'b1, write: write, addr: 16'(addr), wdata: wdata};
    do begin
      @(posedge clk);
    end while (!cfg_rsp.ready);
    rdata = cfg_rsp.rdata;
    err   = cfg_rsp.err;
    cfg_req <= '0;
    @(posedge clk);
  endtask

  task automatic cfg_write(input int addr, input int wdata, input bit expect_err = 1'b0);
    int rdata;
    bit err;
    cfg_access(1'b1, addr, wdata, rdata, err);
    if (err != expect_err) begin
      $error("register write 0x%0h = 0x%0h answered err=%0d", addr, wdata, err);
      errors++;
    end
  endtask

  task automatic cfg_read(input int addr, output int rdata);
    bit err;
    cfg_access(1'b0, addr, 0, rdata, err);
    if (err) begin
      $error("register read 0x%0h answered SLVERR", addr);
      errors++;
    end
  endtask

  task automatic cfg_expect(input int addr, input int value, input string name);
    int rdata;
    cfg_read(addr, rdata);
    if (rdata != value) begin
      $error("%s reads %0d, expected %0d", name, rdata, value);
      errors++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Model of demotion and class room
  // --------------------------------------------------------------------------
  function automatic int queue_class(frame_c f, int p);
    bit reserved_below;
    reserved_below = 1'b0;
    for (int c = 0; c <= f.tclass; c++) begin
      if (cfg_reserved[p][c]) reserved_below = 1'b1;
    end
    if (reserved_below && !(f.hit && admitted_ports.exists(
            f.handle
        ) && admitted_ports[f.handle][p])) begin
      return cfg_be[p];
    end
    return f.tclass;
  endfunction

  function automatic int room(int c, bit cells);
    int used, res, shr, total, pool, over_all, own, left, free;
    used     = cells ? m_cells[c] : m_nodes[c];
    res      = cells ? cfg_cell_res[c] : cfg_node_res[c];
    shr      = cells ? cfg_cell_shr[c] : cfg_node_shr[c];
    total    = cells ? NUM_CELLS : NUM_NODES;
    pool     = total;
    over_all = 0;
    for (int k = 0; k < NUM_CLASSES; k++) begin
      int u, r;
      u = cells ? m_cells[k] : m_nodes[k];
      r = cells ? cfg_cell_res[k] : cfg_node_res[k];
      pool -= r;
      if (u > r) over_all += u - r;
    end
    own  = (res > used) ? res - used : 0;
    left = (shr > ((used > res) ? used - res : 0)) ? shr - ((used > res) ? used - res : 0) : 0;
    free = (pool > over_all) ? pool - over_all : 0;
    return own + ((left < free) ? left : free);
  endfunction

  // Expected admission of a START, applied to the model counters
  task automatic model_start(frame_c f, output bit admit, output bit [7:0] mask);
    int copies [NUM_CLASSES];
    bit refused[NUM_CLASSES];
    foreach (copies[c]) copies[c] = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (f.mask[p]) copies[queue_class(f, p)]++;
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      refused[c] = (copies[c] != 0) &&
          ((room(c, 1'b1) < MAX_FRAME_CELLS) || (room(c, 1'b0) < copies[c]));
    end
    mask = f.mask;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (f.mask[p] && refused[queue_class(f, p)]) mask[p] = 1'b0;
    end
    admit = !refused[f.tclass] && (mask != 0);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (refused[c]) m_drops[c]++;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (f.mask[p] && !(admit && mask[p])) m_queue_drops[p*NUM_CLASSES+queue_class(f, p)]++;
    end
    if (admit) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        int n;
        n = 0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (mask[p] && queue_class(f, p) == c) n++;
        end
        if (n != 0) begin
          m_cells[c] += MAX_FRAME_CELLS;
          m_nodes[c] += n;
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Cycle model: ingress, filter, elimination, scheduler and editor
  // --------------------------------------------------------------------------
  function automatic evt_t frame_event(frame_c f, evt_kind_e kind);
    evt_t e;
    e        = '0;
    e.kind   = kind;
    e.port   = PORT_W'(f.port);
    e.hit    = f.hit;
    e.handle = HANDLE_W'(f.handle);
    e.mask   = f.mask;
    e.vid    = f.vid;
    e.pcp    = PCP_W'(f.tclass);
    e.tclass = CLASS_W'(f.tclass);
    e.length = LEN_W'(f.len);
    e.seq_in = SEQ_W'(f.id);
    e.drop   = f.start_drop;
    // a receive error comes ahead of the filter and keeps its code
    if ((kind == EVT_END) && ((f.start_drop == DROP_NONE) || (f.end_drop == DROP_RX_ERR))) begin
      e.drop = f.end_drop;
    end
    return e;
  endfunction

  int cell_owner[NUM_CELLS];

  task automatic enqueue_copies(frame_c f);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (f.out_mask[p]) begin
        exp_q[p*NUM_CLASSES+f.qclass[p]].push_back(f.id);
      end
    end
    f.copies_left = $countones(f.out_mask);
  endtask

  // A cut-through copy whose END drop is known before its first line is read
  // leaves nothing on its channel.
  function automatic bit may_vanish(frame_c f);
    return f.cut && (f.end_drop != DROP_NONE);
  endfunction

  function automatic bit starts_like(int ch, frame_c f);
    int n;
    n = ed_data[ch].size();
    if (n > 12) n = 12;
    if (n > f.len) n = f.len;
    for (int i = 0; i < n; i++) begin
      if (ed_data[ch][i] != f.data[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit skip_head(int ch, int q);
    frame_c f;
    f = frames[exp_q[q][0]];
    return may_vanish(f) && !starts_like(ch, f);
  endfunction

  task automatic vanish(int q);
    frame_c f;
    f = frames[exp_q[q].pop_front()];
    frames_vanished++;
    f.copies_left--;
    if (f.copies_left == 0) cell_owner[f.frame_cell] = -1;
  endtask

  // The copy at the head of queue q is the first one not yet dequeued.
  function automatic int head_index(int q);
    foreach (exp_q[q][i]) begin
      if (!frames[exp_q[q][i]].dequeued[q/NUM_CLASSES]) return i;
    end
    return -1;
  endfunction

  // Interface Specification 4.6: a stored copy longer than QMAX_SDU of its
  // queue class on its port is discarded at the head of its queue.
  function automatic bit head_above_qmax(int port, int c);
    int     q;
    int     i;
    frame_c f;
    q = port * NUM_CLASSES + c;
    i = head_index(q);
    if (!sdu_mode || i < 0) return 1'b0;
    f = frames[exp_q[q][i]];
    return !f.cut && (f.len > int'(qmax_sdu[port][c]));
  endfunction

  task automatic dequeue_model(int ch, int c, bit discard);
    int     port;
    int     q;
    int     i;
    frame_c f;
    port = ch % NUM_PORTS;
    q    = port * NUM_CLASSES + c;
    i    = head_index(q);
    if (i < 0) return;
    f = frames[exp_q[q][i]];
    f.dequeued[port] = 1'b1;
    if (!discard) return;
    if (head[q].cut || (int'(head[q].length) != f.len)) begin
      $error("queue %0d: head of %0d bytes, cut %0d, where frame %0d of %0d bytes was expected", q,
             head[q].length, head[q].cut, f.id, f.len);
      errors++;
    end
    exp_q[q].delete(i);
    sdu_discards++;
    if (ed_busy[ch]) sdu_discards_sending++;
    if (f.held) sdu_discards_held++;
    if (c != f.tclass) sdu_discards_demoted++;
    if ($countones(f.out_mask) > 1) sdu_discards_multicast++;
    f.copies_left--;
    if (f.copies_left == 0) cell_owner[f.frame_cell] = -1;
  endtask

  task automatic check_frame(int ch);
    int     port;
    int     q;
    int     id;
    frame_c f;
    bit     abort;
    bit     expect_abort;
    int     n;
    port  = ch % NUM_PORTS;
    q     = port * NUM_CLASSES + ed_desc[ch].tclass;
    abort = rd_word[ch].abort;
    if (exp_q[q].size() == 0) begin
      $error("channel %0d sent a frame for queue %0d that holds none", ch, q);
      errors++;
      return;
    end
    // a cut-through copy discarded without a beat reports one word
    while (exp_q[q].size() > 1 && skip_head(
        ch, q
    )) begin
      if (frames[exp_q[q][0]].cut && len_reports[ch].size() != 0
          && len_reports[ch][0] == WORD_BYTES) begin
        void'(len_reports[ch].pop_front());
      end
      vanish(q);
    end
    id = exp_q[q].pop_front();
    f = frames[id];
    expect_abort = f.cut && ((f.end_drop != DROP_NONE) || (f.len > qmax_sdu[port][f.qclass[port]]));
    if (abort != expect_abort) begin
      $error("frame %0d on channel %0d: abort %0d, expected %0d", id, ch, abort, expect_abort);
      errors++;
    end
    n = ed_data[ch].size();
    if (!abort && (n != f.len)) begin
      $error("frame %0d on channel %0d: %0d bytes, expected %0d", id, ch, n, f.len);
      errors++;
    end
    if (abort) n = (n > WORD_BYTES) ? n - WORD_BYTES : 0;
    // A copy cut at its class limit ends with tuser on the last 16-byte word
    // that ends at or below QMAX_SDU.
    // A copy that the END verdict aborts never runs past that word either,
    // when its frame is longer.
    if (abort && f.cut) begin
      int limit;
      int stop;
      bit wrong;
      limit = int'(qmax_sdu[port][f.qclass[port]]);
      stop  = limit / WORD_BYTES * WORD_BYTES;
      if (f.end_drop == DROP_NONE) wrong = (ed_data[ch].size() != stop);
      else wrong = (f.len > limit) && (ed_data[ch].size() > stop);
      if (wrong) begin
        $error("frame %0d of %0d bytes: %0d bytes sent with tuser on the last, limit %0d", id,
               f.len, ed_data[ch].size(), limit);
        errors++;
      end
      if (f.end_drop == DROP_NONE) sdu_stops++;
    end
    if (n > f.len) n = f.len;
    for (int i = 0; i < n; i++) begin
      if (ed_data[ch][i] != f.data[i]) begin
        $error("frame %0d on channel %0d: byte %0d is 0x%0h, expected 0x%0h", id, ch, i,
               ed_data[ch][i], f.data[i]);
        errors++;
        break;
      end
    end
    if ((ed_desc[ch].vid != f.vid) || (ed_desc[ch].length != (f.cut ? 0 : f.len))
        || (ed_desc[ch].seq_valid != f.seq_valid) || (f.seq_valid && ed_desc[ch].seq != SEQ_W'(f.id))) begin
      $error("frame %0d on channel %0d: descriptor fields differ", id, ch);
      errors++;
    end
    // An aborted cut-through copy reports at least the bytes it let go, tuser
    // word included, and at most 8 more, and a good one its stored length
    // before its last word. A copy stopped at QMAX_SDU after its frame ended
    // good reports the stored length, which came first.
    if (f.cut && abort) begin
      if (len_reports[ch].size() == 0 || ((len_reports[ch][0] < ed_data[ch].size()
          || len_reports[ch][0] > ed_data[ch].size() + 8)
          && !(f.end_drop == DROP_NONE && len_reports[ch][0] == f.len))) begin
        $error("frame %0d on channel %0d: %0d bytes sent before the abort, %0d reported", id, ch,
               ed_data[ch].size(), (len_reports[ch].size() != 0) ? len_reports[ch][0] : -1);
        errors++;
      end else begin
        void'(len_reports[ch].pop_front());
      end
    end else if (f.cut && f.end_drop == DROP_NONE
                 && f.len <= int'(qmax_sdu[port][f.qclass[port]])) begin
      if (len_reports[ch].size() == 0 || len_reports[ch][0] != f.len) begin
        $error("frame %0d on channel %0d: stored length %0d not reported", id, ch, f.len);
        errors++;
      end else begin
        void'(len_reports[ch].pop_front());
      end
    end else if (f.cut && f.end_drop == DROP_NONE && len_reports[ch].size() != 0
                 && len_reports[ch][0] == f.len) begin
      void'(len_reports[ch].pop_front());
    end
    if (((ch < NUM_PORTS) != express_map[port][f.qclass[port]])) begin
      $error("frame %0d left on the wrong channel %0d", id, ch);
      errors++;
    end
    frames_out++;
    if (abort) frames_aborted++;
    f.copies_left--;
    if (f.copies_left == 0) cell_owner[f.frame_cell] = -1;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
    end
    if (!rst_n) begin
      wr_valid     <= '0;
      adm_in_valid <= 1'b0;
      enq_valid    <= 1'b0;
      rel_rd_valid <= 1'b0;
      deq_valid    <= '0;
      deq_discard  <= '0;
      foreach (started_alone_d[ch]) started_alone_d[ch] = 1'b0;
    end else begin
      // ---------------- ingress words and events ----------------
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (wr_valid[p] && wr_ready[p]) begin
          frame_c f;
          f = drv_frame[p];
          if (drv_word[p] == 0) begin
            f.first_in = cycle;
          end
          if (drv_word[p] == 1) begin
            evt_q.push_back(frame_event(f, EVT_START));
          end
          if ((drv_word[p] + 1) * WORD_BYTES >= f.len) begin
            evt_q.push_back(frame_event(f, EVT_END));
            drv_frame[p] = null;
          end else begin
            drv_word[p]++;
          end
          drv_gap[p] = port_gap[p];
          wr_valid[p] <= 1'b0;
        end
        if (drv_frame[p] == null && port_q[p].size() != 0 && !(serial_mode && serial_wait > 0)) begin
          drv_frame[p] = port_q[p].pop_front();
          drv_word[p]  = 0;
          if (serial_mode) serial_wait = 1000000;
        end
        if (drv_frame[p] != null) begin
          if (drv_gap[p] > 0) begin
            drv_gap[p]--;
            if (!(wr_valid[p] && !wr_ready[p])) wr_valid[p] <= 1'b0;
          end else if (!(wr_valid[p] && !wr_ready[p])) begin
            frame_c f;
            wr_word_t w;
            int base;
            f       = drv_frame[p];
            base    = drv_word[p] * WORD_BYTES;
            w       = '0;
            w.last  = (base + WORD_BYTES >= f.len);
            w.bytes = w.last ? WBYTES_W'(f.len - base) : WBYTES_W'(WORD_BYTES);
            for (int i = 0; i < WORD_BYTES; i++) begin
              if (base + i < f.len) w.data[8*i+:8] = f.data[base+i];
            end
            wr_word[p]  <= w;
            wr_valid[p] <= 1'b1;
          end
        end
      end

      // ---------------- filter stage output and handle lookups ----------------
      // The lookups of a START are answered in the cycle of its filtered event.
      sel_recovery <= 1'b0;
      sel_admitted <= '0;
      if (evt_q.size() != 0) begin
        evt_t e;
        int   h;
        e = evt_q.pop_front();
        h = int'(e.handle);
        adm_in       <= e;
        adm_in_valid <= 1'b1;
        if (e.kind == EVT_START) begin
          sel_recovery <= recovery_tab.exists(h) ? recovery_tab[h] : 1'b0;
          sel_admitted <= admitted_ports.exists(h) ? admitted_ports[h] : 8'h00;
        end
      end else begin
        adm_in_valid <= 1'b0;
      end

      // ---------------- admission output, elimination model ----------------
      for (int k = EVT_LATENCY - 1; k > 0; k--) begin
        frer_pipe[k]   = frer_pipe[k-1];
        frer_pipe_v[k] = frer_pipe_v[k-1];
      end
      frer_pipe_v[0] = adm_out_valid;
      frer_pipe[0]   = adm_out;
      if (adm_out_valid) begin
        frame_c f;
        int     id;
        id = int'(adm_out.seq_in);
        if (!frames.exists(id)) begin
          $error("admission output names unknown frame %0d", id);
          errors++;
        end else begin
          f = frames[id];
          if (adm_out.kind == EVT_START) begin
            bit       exp_admit;
            bit [7:0] exp_mask;
            f.seen_start = 1'b1;
            f.admitted   = (adm_out.drop == DROP_NONE);
            f.cut        = adm_out.cut && f.admitted;
            f.frame_cell = int'(adm_out.frame);
            f.out_mask   = adm_out.mask;
            for (int p = 0; p < NUM_PORTS; p++) f.qclass[p] = queue_class(f, p);
            if (f.start_drop != DROP_NONE) begin
              exp_admit = 1'b0;
              exp_mask  = f.mask;
            end else if (model_limits) begin
              model_start(f, exp_admit, exp_mask);
            end else begin
              exp_admit = 1'b1;
              exp_mask  = f.mask;
            end
            if (allow_drops && !f.admitted && adm_out.drop == DROP_NOROOM) begin
              exp_admit = 1'b0;
              overload_drops++;
            end
            if (f.admitted != exp_admit || (exp_admit && adm_out.mask != exp_mask)) begin
              $error("frame %0d: admitted %0d mask %02h, expected %0d mask %02h", id, f.admitted,
                     adm_out.mask, exp_admit, exp_mask);
              errors++;
            end
            if (f.start_drop != DROP_NONE && adm_out.drop != f.start_drop) begin
              $error("frame %0d: filter drop code not kept", id);
              errors++;
            end
            if (f.cut) begin
              cut_frames++;
              for (int p = 0; p < NUM_PORTS; p++) begin
                if (f.out_mask[p] && (!express_map[p][f.qclass[p]]
                    || (f.port >= NUM_FAST_PORTS && p < NUM_FAST_PORTS))) begin
                  $error("frame %0d cut through against the rules", id);
                  errors++;
                end
              end
              if (!cfg_cut_en || (recovery_tab.exists(
                      f.handle
                  ) && recovery_tab[f.handle] && f.hit)) begin
                $error("frame %0d cut through while not allowed", id);
                errors++;
              end
            end
            if (f.admitted) begin
              if (cell_owner[f.frame_cell] >= 0) begin
                $error("frame %0d got cell %0d still held by frame %0d", id, f.frame_cell,
                       cell_owner[f.frame_cell]);
                errors++;
              end
              cell_owner[f.frame_cell] = id;
            end
          end else if (adm_out.kind == EVT_END) begin
            if (f.admitted && (adm_out.frame != cell_addr(
                    f.frame_cell
                ) || adm_out.cut != f.cut)) begin
              $error("frame %0d: END fields differ from START", id);
              errors++;
            end
            if (!f.admitted && adm_out.drop != DROP_FILTER && adm_out.drop != DROP_NOROOM) begin
              $error("frame %0d: END of a refused frame not marked", id);
              errors++;
            end
            if (model_limits && f.admitted && adm_out.drop == DROP_NONE && !f.cut) begin
              for (int c = 0; c < NUM_CLASSES; c++) begin
                bit charged;
                charged = 1'b0;
                for (int p = 0; p < NUM_PORTS; p++) begin
                  if (f.out_mask[p] && f.qclass[p] == c) charged = 1'b1;
                end
                if (charged)
                  m_cells[c] -= MAX_FRAME_CELLS - ((f.len + CELL_BYTES - 1) / CELL_BYTES);
              end
            end
          end
        end
      end

      // elimination marks and parked frames
      enq_valid <= 1'b0;
      if (frer_pipe_v[EVT_LATENCY-1]) begin
        evt_t   e;
        frame_c f;
        e           = frer_pipe[EVT_LATENCY-1];
        f           = frames[int'(e.seq_in)];
        e.seq_valid = f.seq_valid;
        e.seq       = SEQ_W'(f.id);
        if (e.kind == EVT_END && e.drop == DROP_NONE && !f.cut) begin
          if (f.frer_drop) begin
            e.drop = DROP_FRER;
          end else if (f.held) begin
            e.held = 1'b1;
            release_q.push_back(e);
            release_at.push_back((release_batch != 0) ? release_batch : cycle + HOLD_CYCLES);
          end
        end
        enq       <= e;
        enq_valid <= 1'b1;
        // enqueue order is the order seen here
        if (f.admitted) begin
          if ((e.kind == EVT_START && f.cut) || (e.kind == EVT_END && !f.cut && e.drop == DROP_NONE && !e.held)) begin
            f.enqueued = cycle;
            enqueue_copies(f);
          end
          if (e.kind == EVT_END && !f.cut && e.drop != DROP_NONE) begin
            f.copies_left = 0;
            cell_owner[f.frame_cell] = -1;
          end
        end
        if (e.kind == EVT_END && serial_mode) serial_wait = 40;
      end else if (rel_go) begin
        frame_c f;
        f = frames[rel_id];
        enq       <= rel_evt;
        enq_valid <= 1'b1;
        enqueue_copies(f);
      end

      // A release reads its descriptor one cycle before its event, into a
      // slot that no event takes, and never in two cycles running.
      rel_rd_valid <= 1'b0;
      if (!rel_go && !frer_pipe_v[EVT_LATENCY-2] && release_q.size() != 0
          && release_at[0] <= cycle) begin
        rel_evt       = '0;
        rel_evt.kind  = EVT_RELEASE;
        rel_evt.frame = release_q[0].frame;
        rel_id        = int'(release_q[0].seq_in);
        void'(release_q.pop_front());
        void'(release_at.pop_front());
        rel_rd_valid <= 1'b1;
        rel_rd_frame <= rel_evt.frame;
        rel_go = 1'b1;
      end else begin
        rel_go = 1'b0;
      end
      if (serial_mode && serial_wait > 0 && serial_wait < 1000000) serial_wait--;

      // ---------------- scheduler ----------------
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        int port;
        bit express;
        bit found;
        int pick;
        port    = ch % NUM_PORTS;
        express = (ch < NUM_PORTS);
        found   = 1'b0;
        pick    = 0;
        deq_valid[ch]   <= 1'b0;
        deq_discard[ch] <= 1'b0;
        if (deq_block[ch]) begin
          deq_block[ch] = 1'b0;
        end else if (!rd_busy[ch] && (gate_open[port] || sdu_mode)) begin
          // a copy to be discarded does not wait for its gate
          for (int c = 0; c < NUM_CLASSES; c++) begin
            if (head[port*NUM_CLASSES+c].valid && (express_map[port][c] == express)
                && (gate_open[port] || head_above_qmax(port, c))) begin
              found = 1'b1;
              pick  = c;
            end
          end
          if (found) begin
            bit discard;
            discard = head_above_qmax(port, pick);
            dequeue_model(ch, pick, discard);
            deq_valid[ch]   <= 1'b1;
            deq_discard[ch] <= discard;
            deq_class[ch]   <= CLASS_W'(pick);
            deq_block[ch] = 1'b1;
            deq_cycle[ch] = cycle;
            // every line of the frame is long written by then
            deq_alone[ch] = (rd_busy == '0) && (deq_valid == '0) && (rd_valid == '0)
                && (exp_q[port*NUM_CLASSES+pick].size() != 0)
                && (cycle - frames[exp_q[port*NUM_CLASSES+pick][0]].enqueued > 100);
            for (int other = 0; other < NUM_CHANNELS; other++) begin
              if (ed_busy[other] || (other != ch && deq_block[other])) deq_alone[ch] = 1'b0;
            end
            if (discard) deq_alone[ch] = 1'b0;
          end
        end
        chan_idle[ch] <= !rd_busy[ch] && !deq_block[ch] && !ed_busy[ch] && !rd_valid[ch];
      end

      // ---------------- editor ----------------
      // first word offered for a stored frame after a lone dequeue
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (deq_alone[ch] && rd_valid[ch] && rd_word[ch].first) begin
          if (rd_word[ch].desc.length != 0) begin
            first_word_samples++;
            if (cycle - deq_cycle[ch] > first_word_max) first_word_max = cycle - deq_cycle[ch];
            if (cycle - deq_cycle[ch] > FIRST_WORD_LIMIT) first_word_late++;
          end
          deq_alone[ch] = 1'b0;
        end
      end
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        bit cut_first;
        cut_first = rd_valid[ch] && rd_ready[ch] && rd_word[ch].first
                  && (rd_word[ch].desc.length == 0);
        if (cut_len_valid[ch]) len_reports[ch].push_back(int'(cut_len[ch]));
        if (cut_first && !cut_started[ch]) begin
          $error("channel %0d: cut-through first word without its started pulse", ch);
          errors++;
        end
        if (cut_started[ch] && !cut_first) started_alone++;

        // A copy that left no word is dropped exactly once, one cycle after
        // its started pulse.
        if (cut_drop[ch] != started_alone_d[ch]) begin
          $error("channel %0d: drop pulse %0d after a started pulse without a word %0d", ch,
                 cut_drop[ch], started_alone_d[ch]);
          errors++;
        end
        if (cut_drop[ch]) drop_pulses++;
        started_alone_d[ch] = cut_started[ch] && !cut_first;
      end
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (rd_valid[ch] && rd_ready[ch]) begin
          rd_word_t w;
          w = rd_word[ch];
          if (w.first) begin
            if (ed_busy[ch]) begin
              $error("channel %0d: first word inside a frame", ch);
              errors++;
            end
            ed_busy[ch] = 1'b1;
            ed_desc[ch] = w.desc;

            ed_data[ch].delete();
            // first-word latency of a cut-through frame from a fast port
            if (w.desc.length == 0) begin
              int q;
              q = (ch % NUM_PORTS) * NUM_CLASSES + w.desc.tclass;
              if (exp_q[q].size() != 0 && frames[exp_q[q][0]].port < NUM_FAST_PORTS
                  && cycle - frames[exp_q[q][0]].first_in > cut_latency_max) begin
                cut_latency_max = cycle - frames[exp_q[q][0]].first_in;
              end
            end
          end else if (!ed_busy[ch]) begin
            $error("channel %0d: word outside a frame", ch);
            errors++;
          end
          for (int i = 0; i < int'(w.bytes); i++) begin
            ed_data[ch].push_back(byte'(w.data[8*i+:8]));
          end
          if (edit_fifo) ed_fifo_last[ch].push_back(w.last);
          if (w.last) begin
            check_frame(ch);
            ed_busy[ch] = 1'b0;
          end
        end
        if (ready_pct != 0 && !edit_fifo) rd_ready[ch] <= ($urandom_range(1, 100) <= ready_pct);
      end

      // Editor with an input FIFO: it takes words while the FIFO has room and
      // sends one per word time of its port, express first. A frame on the
      // wire whose FIFO is empty at its word time ran dry.
      if (edit_fifo) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          int cost;
          int ch;
          cost = (p < NUM_FAST_PORTS) ? WORD_COST_FAST : WORD_COST_SLOW;
          tx_credit[p] += RATE_STEP;
          if (tx_credit[p] >= cost) begin
            ch = -1;
            if (tx_in_frame[p]) ch = p;
            else if (tx_in_frame[p+NUM_PORTS]) ch = p + NUM_PORTS;
            else if (ed_fifo_last[p].size() != 0) ch = p;
            else if (ed_fifo_last[p+NUM_PORTS].size() != 0) ch = p + NUM_PORTS;
            if (ch < 0) begin
              tx_credit[p] = cost;
            end else begin
              tx_credit[p] -= cost;
              if (ed_fifo_last[ch].size() == 0) begin
                dry_fifo[ch]++;
              end else begin
                tx_in_frame[ch] = !ed_fifo_last[ch].pop_front();
              end
            end
          end
        end
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          rd_ready[ch] <= (ed_fifo_last[ch].size() < EDIT_FIFO_WORDS);
        end
      end

      // Line-rate editor: each port takes a word every pace cycles, express
      // first. A stored frame that has no word ready then ran dry.
      if (ready_pct == 0 && !edit_fifo) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          int ch;
          rd_ready[p]           <= 1'b0;
          rd_ready[p+NUM_PORTS] <= 1'b0;
          if (pace_cnt[p] > 0) begin
            pace_cnt[p]--;
          end else begin
            ch = -1;
            if (rd_valid[p]) ch = p;
            else if (!ed_busy[p] && rd_valid[p+NUM_PORTS]) ch = p + NUM_PORTS;
            if (ch >= 0) begin
              rd_ready[ch] <= 1'b1;
              pace_cnt[p] = pace[p];
            end else if (ed_busy[p] || ed_busy[p+NUM_PORTS]) begin
              if ((ed_busy[p] ? ed_desc[p].length : ed_desc[p+NUM_PORTS].length) != 0) dry_events++;
              else dry_cut++;
            end
          end
        end
      end
    end
  end

  function automatic logic [CELL_W-1:0] cell_addr(int index);
    return CELL_W'(index);
  endfunction

  // --------------------------------------------------------------------------
  // Test phases
  // --------------------------------------------------------------------------
  task automatic model_clear();
    foreach (exp_q[q]) exp_q[q].delete();
    foreach (port_q[p]) port_q[p].delete();
    foreach (drv_frame[p]) drv_frame[p] = null;
    evt_q.delete();
    release_q.delete();
    release_at.delete();
    rel_go = 1'b0;
    foreach (frer_pipe_v[k]) frer_pipe_v[k] = 1'b0;
    foreach (ed_busy[ch]) ed_busy[ch] = 1'b0;
    foreach (ed_fifo_last[ch]) ed_fifo_last[ch].delete();
    foreach (tx_in_frame[ch]) tx_in_frame[ch] = 1'b0;
    foreach (tx_credit[p]) tx_credit[p] = 0;
    foreach (deq_block[ch]) deq_block[ch] = 1'b0;
    foreach (cell_owner[c]) cell_owner[c] = -1;
    frames.delete();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cfg_cell_res[c] = 0;
      cfg_cell_shr[c] = NUM_CELLS;
      cfg_node_res[c] = 0;
      cfg_node_shr[c] = NUM_NODES;
      m_cells[c]      = 0;
      m_nodes[c]      = 0;
      m_drops[c]      = 0;
    end
    foreach (m_queue_drops[q]) m_queue_drops[q] = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg_be[p]       = 0;
      cfg_reserved[p] = '0;
      gate_open[p]    = 1'b1;
      port_gap[p]     = 0;
    end
    cfg_cut_en   = 1'b1;
    sdu_mode     = 1'b0;
    model_limits = 1'b0;
    allow_drops  = 1'b0;
    serial_mode  = 1'b0;
    serial_wait  = 0;
  endtask

  task automatic apply_reset(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    model_clear();
    rst_n <= 1'b1;
    @(posedge clk);
    wait (init_done);
  endtask

  task automatic set_cut(bit enable);
    cfg_cut_en = enable;
    cfg_write(R_BUF_CTRL, int'(enable));
  endtask

  function automatic bit traffic_left();
    if (evt_q.size() != 0 || release_q.size() != 0 || rel_go) return 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_q[p].size() != 0 || drv_frame[p] != null) return 1'b1;
    end
    for (int k = 0; k < EVT_LATENCY; k++) if (frer_pipe_v[k]) return 1'b1;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) if (ed_busy[ch] || rd_busy[ch]) return 1'b1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (head[q].valid) return 1'b1;
      foreach (exp_q[q][i]) if (!may_vanish(frames[exp_q[q][i]])) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A cut-through copy of a frame above QMAX_SDU ends with tuser on the
  // last 16-byte word that ends at or below the limit, and a frame of the
  // limit is sent whole (Interface Specification, Cut-Through). Each limit
  // takes a frame of its own length and frames 1 and 40 bytes longer, where
  // they fit in 12 cells, from 10 Gb/s port 0 to 1 Gb/s port 3 and to 10 Gb/s
  // port 1.
  task automatic test_sdu_stops();
    int ids[$];
    int stops_before;
    int stops_expected;
    stops_before   = sdu_stops;
    stops_expected = 0;
    foreach (STOP_LIMITS[i]) begin
      int limit;
      limit = STOP_LIMITS[i];
      for (int c = 0; c < NUM_CLASSES; c++) begin
        qmax_sdu[1][c] = LEN_W'(limit);
        qmax_sdu[3][c] = LEN_W'(limit);
      end
      repeat (4) @(posedge clk);
      foreach (STOP_EXTRAS[e]) begin
        for (int dst = 0; dst < 2 && limit + STOP_EXTRAS[e] <= MAX_STORED; dst++) begin
          frame_c f;
          f = make_frame(0, limit + STOP_EXTRAS[e], 7, (dst == 0) ? 8'h08 : 8'h02, 0, 1'b0);
          ids.push_back(f.id);
          if (STOP_EXTRAS[e] != 0) stops_expected++;
          port_q[0].push_back(f);
          while (port_q[0].size() != 0 || drv_frame[0] != null) @(posedge clk);
          repeat (600) @(posedge clk);
        end
      end
      // a frame dropped at its end once the reader holds the stop line
      if (limit + 40 <= MAX_STORED) begin
        frame_c f;
        f          = make_frame(0, limit + 40, 7, 8'h02, 0, 1'b0);
        f.end_drop = DROP_SDU;
        ids.push_back(f.id);
        port_q[0].push_back(f);
        while (port_q[0].size() != 0 || drv_frame[0] != null) @(posedge clk);
        repeat (600) @(posedge clk);
      end
      drain($sformatf("cut-through stop at QMAX_SDU %0d", limit));
    end
    foreach (ids[i]) begin
      if (!frames[ids[i]].cut) begin
        $error("QMAX_SDU stop: frame %0d of %0d bytes was not cut through", ids[i],
               frames[ids[i]].len);
        errors++;
      end
    end
    if (sdu_stops - stops_before != stops_expected) begin
      $error("QMAX_SDU stop: %0d copies stopped, expected %0d", sdu_stops - stops_before,
             stops_expected);
      errors++;
    end
    $display("QMAX_SDU stop: %0d frames cut through, %0d copies stopped", ids.size(),
             sdu_stops - stops_before);
  endtask

  task automatic drain(string name);
    int limit;
    int quiet;
    limit = cycle + 150000;
    quiet = 0;
    while (quiet < 50 && cycle < limit) begin
      @(posedge clk);
      quiet = traffic_left() ? 0 : quiet + 1;
    end
    // copies that left nothing
    if (!traffic_left()) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        while (exp_q[q].size() != 0) begin
          int ch;
          ch = express_map[q/NUM_CLASSES][q%NUM_CLASSES] ? q / NUM_CLASSES
                                                          : NUM_PORTS + q / NUM_CLASSES;
          if (frames[exp_q[q][0]].cut && len_reports[ch].size() != 0
              && len_reports[ch][0] == WORD_BYTES) begin
            void'(len_reports[ch].pop_front());
          end
          vanish(q);
        end
      end
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (len_reports[ch].size() != 0) begin
        $error("%s: channel %0d reported %0d stored lengths of no good copy", name, ch,
               len_reports[ch].size());
        errors++;
        len_reports[ch].delete();
      end
    end
    if (started_alone != frames_vanished) begin
      $error("%s: %0d started pulses without a word, %0d copies left nothing", name, started_alone,
             frames_vanished);
      errors++;
      started_alone = frames_vanished;
    end
    if (drop_pulses != frames_vanished) begin
      $error("%s: %0d drop pulses, %0d copies left nothing", name, drop_pulses, frames_vanished);
      errors++;
      drop_pulses = frames_vanished;
    end
    if (traffic_left()) begin
      $error("%s: traffic did not drain", name);
      errors++;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (exp_q[q].size() != 0)
          $display("  queue %0d still expects %0d frames", q, exp_q[q].size());
      end
    end
    repeat (100) @(posedge clk);
  endtask

  task automatic check_queue_drops(string name);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      cfg_expect(R_QUEUE_DROPS + 4 * q, m_queue_drops[q], $sformatf(
                 "%s: QUEUE_DROPS[port %0d class %0d]", name, q / NUM_CLASSES, q % NUM_CLASSES));
    end
  endtask

  task automatic check_idle(string name);
    cfg_expect(R_FREE_CELLS, NUM_CELLS, {name, ": FREE_CELLS"});
    cfg_expect(R_FREE_NODES, NUM_NODES, {name, ": FREE_NODES"});
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cfg_expect(R_CELLS_USED + 16 * c, 0, $sformatf("%s: CELLS_USED[%0d]", name, c));
      cfg_expect(R_NODES_USED + 16 * c, 0, $sformatf("%s: NODES_USED[%0d]", name, c));
    end
    for (int q = 0; q < NUM_QUEUES; q += 9) begin
      cfg_expect(R_DEPTH + 4 * q, 0, $sformatf("%s: QUEUE_DEPTH[%0d]", name, q));
    end
    $display(
        "%s: done at cycle %0d, %0d copies out, %0d aborted, %0d left nothing, %0d cut through",
        name, cycle, frames_out, frames_aborted, frames_vanished, cut_frames);
  endtask

  function automatic int rand_len();
    int kind;
    kind = $urandom_range(0, 3);
    if (kind == 0) return 60;
    if (kind == 1) return $urandom_range(1400, 1518);
    return $urandom_range(60, 1518);
  endfunction

  // random unicast and multicast traffic
  task automatic random_traffic(int count, bit multicast);
    for (int n = 0; n < count; n++) begin
      int           port;
      bit     [7:0] mask;
      frame_c       f;
      port = $urandom_range(0, NUM_PORTS - 1);
      do begin
        if (multicast) mask = 8'($urandom_range(1, 255));
        else mask = 8'(1) << $urandom_range(0, NUM_PORTS - 1);
        mask &= ~(8'(1) << port);
      end while (mask == 0);
      f = make_frame(port, rand_len(), $urandom_range(0, 7), mask, $urandom_range(0, 15),
                     $urandom_range(0, 1));
      port_q[port].push_back(f);
    end
  endtask

  // --------------------------------------------------------------------------
  // Main sequence
  // --------------------------------------------------------------------------
  initial begin
    int rdata;
    int drops_before;
    errors             = 0;
    cycle              = 0;
    next_id            = 1;
    frames_out         = 0;
    frames_aborted     = 0;
    frames_vanished    = 0;
    drop_pulses        = 0;
    cut_frames         = 0;
    sdu_stops          = 0;
    sdu_discards       = 0;
    dry_events         = 0;
    dry_cut            = 0;
    cut_latency_max    = 0;
    first_word_max     = 0;
    first_word_samples = 0;
    first_word_late    = 0;
    release_batch      = 0;
    ready_pct          = 100;
    rst_n              = 1'b0;
    wr_valid           = '0;
    wr_word            = '0;
    adm_in_valid       = 1'b0;
    adm_in             = '0;
    sel_recovery       = 1'b0;
    sel_admitted       = '0;
    enq_valid          = 1'b0;
    enq                = '0;
    rel_rd_valid       = 1'b0;
    rel_rd_frame       = '0;
    deq_valid          = '0;
    deq_discard        = '0;
    deq_class          = '0;
    rd_ready           = '0;
    chan_idle          = '1;
    cfg_req            = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        express_map[p][c] = (c >= 6);
        qmax_sdu[p][c]    = LEN_W'(1518);
      end
    end
    model_clear();
    recovery_tab[5] = 1'b1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // A register access in the first cycle after initialization
    wait (init_done);
    cfg_expect(R_FREE_CELLS, NUM_CELLS, "first access: FREE_CELLS");
    cfg_expect(R_BUF_CTRL, 1, "BUF_CTRL reset");
    cfg_expect(R_CELL_SHR + 16 * 3, NUM_CELLS, "CELL_SHARED_MAX reset");
    cfg_expect(R_NODE_SHR + 16 * 5, NUM_NODES, "NODE_SHARED_MAX reset");
    cfg_write('h0FF0, 1, 1'b1);
    cfg_write(R_FREE_CELLS, 1, 1'b1);
    cfg_write(R_CELL_RES + 16 * 0, 1500);
    cfg_write(R_CELL_RES + 16 * 1, 600, 1'b1);
    cfg_write(R_CELL_RES + 16 * 1, 548);
    cfg_write(R_CELL_RES + 16 * 0, 0);
    cfg_write(R_CELL_RES + 16 * 1, 0);
    cfg_write(R_NODE_RES + 16 * 2, 4097, 1'b1);

    // ---------------- register window ----------------
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cfg_write(R_CELL_SHR + 16 * c, 100 + c);
      cfg_write(R_NODE_SHR + 16 * c, 200 + c);
      cfg_write(R_NODE_RES + 16 * c, 300 + c);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg_write(R_BE_CLASS + 16 * p, p);
      cfg_write(R_RESERVED + 16 * p, 'h80 >> p);
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cfg_expect(R_CELL_SHR + 16 * c, 100 + c, "CELL_SHARED_MAX readback");
      cfg_expect(R_NODE_SHR + 16 * c, 200 + c, "NODE_SHARED_MAX readback");
      cfg_expect(R_NODE_RES + 16 * c, 300 + c, "NODE_RESERVED readback");
      cfg_write(R_CELL_SHR + 16 * c, NUM_CELLS);
      cfg_write(R_NODE_SHR + 16 * c, NUM_NODES);
      cfg_write(R_NODE_RES + 16 * c, 0);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg_expect(R_BE_CLASS + 16 * p, p, "PORT_BE_CLASS readback");
      cfg_expect(R_RESERVED + 16 * p, 'h80 >> p, "RESERVED_CLASSES readback");
      cfg_write(R_BE_CLASS + 16 * p, 0);
      cfg_write(R_RESERVED + 16 * p, 0);
    end
    // demotion settings are locked on a port that holds reservations
    port_reserved = 8'h08;
    cfg_write(R_BE_CLASS + 16 * 3, 1, 1'b1);
    cfg_write(R_RESERVED + 16 * 3, 'hF0, 1'b1);
    cfg_write(R_RESERVED + 16 * 2, 'hF0);
    cfg_expect(R_RESERVED + 16 * 3, 0, "RESERVED_CLASSES kept while locked");
    port_reserved = '0;
    cfg_write(R_RESERVED + 16 * 2, 0);
    cfg_write('h0108, 1, 1'b1);
    cfg_write('h030C, 1, 1'b1);
    cfg_write('h0600, 1, 1'b1);
    cfg_write(R_QUEUE_DROPS + 4 * 63, 1, 1'b1);
    cfg_write(R_DEPTH + 8, 1, 1'b1);
    cfg_write(R_DROPS, 1, 1'b1);

    // ---------------- store-and-forward unicast ----------------
    set_cut(1'b0);
    ready_pct = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_gap[p] = (p < NUM_FAST_PORTS) ? 5 : 25;
      pace[p]     = (p < NUM_FAST_PORTS) ? 5 : 25;
      pace_cnt[p] = 0;
    end
    random_traffic(120, 1'b0);
    drain("unicast");
    check_idle("unicast");
    if (dry_events != 0) begin
      $error("the editor found no word inside a stored frame %0d times", dry_events);
      errors++;
    end
    for (int p = 0; p < NUM_PORTS; p++) port_gap[p] = 0;

    // ---------------- multicast at line rate ----------------
    ready_pct = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_gap[p] = (p < NUM_FAST_PORTS) ? 5 : 25;
      pace[p]     = (p < NUM_FAST_PORTS) ? 5 : 25;
      pace_cnt[p] = 0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) express_map[p][c] = (c >= 4);
    end
    dry_events     = 0;
    allow_drops    = 1'b1;
    overload_drops = 0;
    random_traffic(80, 1'b1);
    drain("multicast at line rate");
    allow_drops = 1'b0;
    if (dry_events != 0) begin
      $error("the editor found no word inside a stored frame %0d times", dry_events);
      errors++;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) express_map[p][c] = (c >= 6);
      port_gap[p] = 0;
    end
    check_idle("multicast at line rate");

    // ---------------- multicast with backpressure ----------------
    ready_pct = 60;
    random_traffic(120, 1'b1);
    drain("multicast");
    check_idle("multicast");

    // ---------------- node and cell recycling ----------------
    ready_pct = 100;
    for (int n = 0; n < 800; n++) begin
      int port;
      frame_c f;
      port = n % NUM_PORTS;
      f = make_frame(port, $urandom_range(60, 200), $urandom_range(0, 7), 8'hFF, 0, 1'b0);
      if (n % 5 == 2) f.end_drop = DROP_RX_ERR;
      if (n % 7 == 4) f.frer_drop = 1'b1;
      port_q[port].push_back(f);
    end
    allow_drops    = 1'b1;
    overload_drops = 0;
    drain("recycling");
    allow_drops = 1'b0;
    $display("recycling: %0d frames refused under overload", overload_drops);
    check_idle("recycling");

    // ---------------- node flood ----------------
    // Small broadcast frames use up the nodes long before the cells, and the
    // reserved nodes of class 7 still take two frames afterwards, which puts
    // every one of the 4,096 nodes in a queue.
    model_limits = 1'b1;
    serial_mode  = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) gate_open[p] = 1'b0;
    cfg_node_res[7] = 8;
    cfg_write(R_NODE_RES + 16 * 7, 8);
    for (int n = 0; n < 600; n++) begin
      port_q[0].push_back(make_frame(0, 60, 0, 8'hFE, 0, 1'b0));
    end
    port_q[0].push_back(make_frame(0, 1518, 7, 8'hFE, 0, 1'b0));
    port_q[0].push_back(make_frame(0, 1518, 7, 8'h02, 0, 1'b0));
    while (port_q[0].size() != 0 || drv_frame[0] != null || evt_q.size() != 0) @(posedge clk);
    repeat (100) @(posedge clk);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cfg_expect(R_NODES_USED + 16 * c, m_nodes[c], $sformatf("NODES_USED[%0d] in the flood", c));
    end
    cfg_expect(R_FREE_NODES, 0, "FREE_NODES in the flood");
    if (m_drops[0] == 0 || m_drops[7] != 0) begin
      $error("node flood: best-effort drops %0d, class 7 drops %0d", m_drops[0], m_drops[7]);
      errors++;
    end
    serial_mode  = 1'b0;
    model_limits = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) gate_open[p] = 1'b1;
    drain("node flood");
    cfg_node_res[7] = 0;
    cfg_write(R_NODE_RES + 16 * 7, 0);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      m_cells[c] = 0;
      m_nodes[c] = 0;
      m_drops[c] = 0;
    end
    check_idle("node flood");

    // ---------------- cell flood ----------------
    cfg_read(R_DROPS, drops_before);
    model_limits = 1'b1;
    serial_mode  = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) gate_open[p] = 1'b0;
    for (int n = 0; n < 175; n++) begin
      port_q[1].push_back(make_frame(1, 1518, 0, 8'h04, 0, 1'b0));
    end
    while (port_q[1].size() != 0 || drv_frame[1] != null || evt_q.size() != 0) @(posedge clk);
    repeat (100) @(posedge clk);
    cfg_expect(R_CELLS_USED, m_cells[0], "CELLS_USED[0] in the flood");
    cfg_expect(R_FREE_CELLS, NUM_CELLS - m_cells[0], "FREE_CELLS in the flood");
    cfg_expect(R_DROPS, drops_before + m_drops[0], "CLASS_DROPS[0] in the flood");
    serial_mode  = 1'b0;
    model_limits = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) gate_open[p] = 1'b1;
    drain("cell flood");
    for (int c = 0; c < NUM_CLASSES; c++) begin
      m_cells[c] = 0;
      m_nodes[c] = 0;
      m_drops[c] = 0;
    end
    check_idle("cell flood");

    // ---------------- demotion ----------------
    ready_pct = 80;
    for (int p = 2; p < 5; p++) begin
      cfg_reserved[p] = 8'hC0;
      cfg_be[p]       = 1;
      cfg_write(R_RESERVED + 16 * p, 'hC0);
      cfg_write(R_BE_CLASS + 16 * p, 1);
    end
    admitted_ports[3] = 8'b0000_1100;
    admitted_ports[4] = 8'b0001_0000;
    for (int n = 0; n < 80; n++) begin
      frame_c f;
      int port;
      port = $urandom_range(0, 1);
      f = make_frame(port, rand_len(), $urandom_range(5, 7), 8'b0001_1100, $urandom_range(2, 5),
                     1'b1);
      port_q[port].push_back(f);
    end
    drain("demotion");
    check_idle("demotion");

    // ---------------- elimination drops, parked frames, filter drops ----------------
    for (int n = 0; n < 60; n++) begin
      frame_c f;
      int port;
      port = $urandom_range(0, 7);
      f = make_frame(port, rand_len(), $urandom_range(0, 7), 8'($urandom_range(1, 255)), 7, 1'b1);
      if (f.mask == 0) f.mask = (port == 0) ? 8'h02 : 8'h01;
      case ($urandom_range(
          0, 5
      ))
        0: f.frer_drop = 1'b1;
        1: f.held = 1'b1;
        2: f.start_drop = DROP_FILTER;
        3: f.end_drop = DROP_RX_ERR;
        default: ;
      endcase
      port_q[port].push_back(f);
    end
    drain("drops and parked frames");
    check_idle("drops and parked frames");

    // ---------------- class limits ----------------
    apply_reset(3);
    ready_pct    = 100;
    model_limits = 1'b1;
    serial_mode  = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) gate_open[p] = 1'b0;
    cfg_cell_res[7] = 100;
    cfg_write(R_CELL_RES + 16 * 7, 100);
    cfg_node_res[7] = 20;
    cfg_write(R_NODE_RES + 16 * 7, 20);
    cfg_cell_shr[0] = 200;
    cfg_write(R_CELL_SHR + 16 * 0, 200);
    cfg_reserved[5] = 8'h80;
    cfg_be[5]       = 0;
    cfg_write(R_RESERVED + 16 * 5, 'h80);
    admitted_ports[9] = 8'b0001_0000;
    set_cut(1'b0);
    for (int n = 0; n < 40; n++) begin
      port_q[2].push_back(make_frame(2, rand_len(), 0, 8'h08, 0, 1'b0));
    end
    // a reserved class still admits a largest frame
    port_q[2].push_back(make_frame(2, 1518, 7, 8'h10, 9, 1'b1));
    // copies in two classes: only the demoted copy is refused
    port_q[2].push_back(make_frame(2, 1000, 7, 8'h30, 9, 1'b1));
    port_q[2].push_back(make_frame(2, 1518, 7, 8'h10, 9, 1'b1));
    while (port_q[2].size() != 0 || drv_frame[2] != null || evt_q.size() != 0) @(posedge clk);
    repeat (100) @(posedge clk);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cfg_expect(R_DROPS + 16 * c, m_drops[c], $sformatf("CLASS_DROPS[%0d]", c));
      cfg_expect(R_CELLS_USED + 16 * c, m_cells[c], $sformatf("CELLS_USED[%0d] under load", c));
      cfg_expect(R_NODES_USED + 16 * c, m_nodes[c], $sformatf("NODES_USED[%0d] under load", c));
    end
    check_queue_drops("class limits");
    if (m_drops[0] == 0) begin
      $error("class limits: best effort was never refused");
      errors++;
    end
    if (m_queue_drops[5*NUM_CLASSES+0] != 1) begin
      $error("class limits: %0d demoted copies refused on port 5, expected 1",
             m_queue_drops[5*NUM_CLASSES+0]);
      errors++;
    end
    serial_mode  = 1'b0;
    model_limits = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) gate_open[p] = 1'b1;
    drain("class limits");
    check_idle("class limits");

    // ---------------- refused frames with a bad end ----------------
    // Frames dropped at START by the filter or the class limits hold no cells,
    // whatever their END says.
    apply_reset(3);
    ready_pct    = 100;
    model_limits = 1'b1;
    serial_mode  = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) gate_open[p] = 1'b0;
    cfg_cell_shr[0] = 2 * MAX_FRAME_CELLS;
    cfg_write(R_CELL_SHR + 16 * 0, 2 * MAX_FRAME_CELLS);
    set_cut(1'b0);
    for (int n = 0; n < 8; n++) begin
      frame_c f;
      f = make_frame(0, (n < 2) ? 1518 : 200 + 100 * n, 0, 8'h02, 0, 1'b0);
      if (n >= 2) f.end_drop = (n % 2 == 0) ? DROP_RX_ERR : DROP_SDU;
      port_q[0].push_back(f);
    end
    for (int n = 0; n < 4; n++) begin
      frame_c f;
      f = make_frame(0, 200 + 100 * n, 2, 8'h02, 13, 1'b1);
      f.start_drop = DROP_FILTER;
      f.end_drop = DROP_RX_ERR;
      port_q[0].push_back(f);
    end
    while (port_q[0].size() != 0 || drv_frame[0] != null || evt_q.size() != 0) @(posedge clk);
    repeat (100) @(posedge clk);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cfg_expect(R_DROPS + 16 * c, m_drops[c], $sformatf("bad end: CLASS_DROPS[%0d]", c));
      cfg_expect(R_CELLS_USED + 16 * c, m_cells[c], $sformatf("bad end: CELLS_USED[%0d]", c));
      cfg_expect(R_NODES_USED + 16 * c, m_nodes[c], $sformatf("bad end: NODES_USED[%0d]", c));
    end
    cfg_expect(R_FREE_CELLS, NUM_CELLS - 2 * MAX_FRAME_CELLS, "bad end: FREE_CELLS");
    cfg_expect(R_FREE_NODES, NUM_NODES - 2, "bad end: FREE_NODES");
    check_queue_drops("bad end");
    if (m_drops[0] != 6) begin
      $error("bad end: %0d refusals, expected 6", m_drops[0]);
      errors++;
    end
    serial_mode  = 1'b0;
    model_limits = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) gate_open[p] = 1'b1;
    drain("refused frames with a bad end");
    check_idle("refused frames with a bad end");

    // ---------------- one stream, STARTs in consecutive cycles ----------------
    // Class 3 may hold 24 cells. Two frames of one stream start together on
    // ports 0 and 1, so their STARTs reach admission one cycle apart.
    apply_reset(3);
    ready_pct    = 100;
    model_limits = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) gate_open[p] = 1'b0;
    cfg_cell_shr[3] = 24;
    cfg_write(R_CELL_SHR + 16 * 3, 24);
    set_cut(1'b0);
    cfg_read(R_DROPS + 16 * 3, drops_before);
    foreach (PAIR_LENGTHS[n]) begin
      port_q[0].push_back(make_frame(0, PAIR_LENGTHS[n], 3, 8'h04, 12, 1'b1));
      port_q[1].push_back(make_frame(1, PAIR_LENGTHS[n], 3, 8'h04, 12, 1'b1));
      while (port_q[0].size() != 0 || drv_frame[0] != null || port_q[1].size() != 0 ||
             drv_frame[1] != null || evt_q.size() != 0)
      @(posedge clk);
      repeat (60) @(posedge clk);
    end
    // both of 2 cells, then 2 cells and a refusal, then 12 cells and a refusal
    cfg_expect(R_CELLS_USED + 16 * 3, 18, "one stream: CELLS_USED[3]");
    cfg_expect(R_NODES_USED + 16 * 3, 4, "one stream: NODES_USED[3]");
    cfg_expect(R_DROPS + 16 * 3, drops_before + 2, "one stream: CLASS_DROPS[3]");
    check_queue_drops("one stream");
    if (m_cells[3] != 18 || m_drops[3] != 2) begin
      $error("one stream: model counts %0d cells and %0d drops", m_cells[3], m_drops[3]);
      errors++;
    end
    model_limits = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) gate_open[p] = 1'b1;
    drain("one stream");
    check_idle("one stream");

    // ---------------- cut-through ----------------
    apply_reset(2);
    set_cut(1'b1);
    ready_pct = 100;
    for (int p = 0; p < NUM_PORTS; p++) port_gap[p] = 5;
    for (int n = 0; n < 40; n++) begin
      frame_c f;
      int src;
      int dst;
      src = $urandom_range(0, 1);
      dst = (n % 3 == 0) ? $urandom_range(2, 7) : 1 - src;
      f   = make_frame(src, rand_len(), 7, 8'(1) << dst, 0, 1'b0);
      if (n % 7 == 3) f.end_drop = DROP_SDU;
      // a stream with a recovery function is never cut through
      if (n % 8 == 5) begin
        f.hit    = 1'b1;
        f.handle = 5;
      end
      port_q[src].push_back(f);
      while (port_q[src].size() != 0 || drv_frame[src] != null) @(posedge clk);
      repeat ($urandom_range(50, 400)) @(posedge clk);
    end
    drain("cut-through");
    if (cut_frames < 20) begin
      $error("cut-through: only %0d of 40 frames were cut through", cut_frames);
      errors++;
    end
    // oversize for the class limit: the copy ends with abort
    for (int c = 0; c < NUM_CLASSES; c++) qmax_sdu[3][c] = LEN_W'(320);
    for (int n = 0; n < 8; n++) begin
      port_q[0].push_back(make_frame(0, EDGE_LENGTHS[n], 7, 8'h08, 0, 1'b0));
      while (port_q[0].size() != 0 || drv_frame[0] != null) @(posedge clk);
      repeat (600) @(posedge clk);
    end
    drain("cut-through oversize");
    for (int c = 0; c < NUM_CLASSES; c++) qmax_sdu[3][c] = LEN_W'(300);
    for (int n = 0; n < 4; n++) begin
      port_q[1].push_back(make_frame(1, UNALIGNED_LENGTHS[n], 7, 8'h08, 0, 1'b0));
      while (port_q[1].size() != 0 || drv_frame[1] != null) @(posedge clk);
      repeat (600) @(posedge clk);
    end
    drain("cut-through oversize, unaligned limit");
    test_sdu_stops();
    for (int c = 0; c < NUM_CLASSES; c++) qmax_sdu[3][c] = LEN_W'(1518);

    // A cut-through head that waits until its frame has ended shows the
    // stored length of the frame, so the scheduler can time it as a stored
    // frame (Interface Specification, Cut-Through).
    begin
      frame_c f;
      head_t  h;
      gate_open[1] = 1'b0;
      f            = make_frame(0, 200, 7, 8'h02, 0, 1'b0);
      port_q[0].push_back(f);
      while (port_q[0].size() != 0 || drv_frame[0] != null) @(posedge clk);
      repeat (200) @(posedge clk);
      h = head[1*NUM_CLASSES+7];
      if (!f.cut || !h.valid || !h.cut || !h.ended || h.length != LEN_W'(200)) begin
        $error("ended cut-through head: cut %0d, valid %0d, head cut %0d, ended %0d, length %0d",
               f.cut, h.valid, h.cut, h.ended, h.length);
        errors++;
      end
      gate_open[1] = 1'b1;
      drain("cut-through ended before its reader");
    end

    // A cut-through copy dropped at END before its reader starts is discarded
    // without a word to the editor. Its head shows length 0 once the drop is
    // known.
    begin
      frame_c f;
      head_t  h;
      int     vanished;
      vanished     = frames_vanished;
      gate_open[1] = 1'b0;
      f            = make_frame(0, 200, 7, 8'h02, 0, 1'b0);
      f.end_drop   = DROP_RX_ERR;
      port_q[0].push_back(f);
      while (port_q[0].size() != 0 || drv_frame[0] != null) @(posedge clk);
      repeat (200) @(posedge clk);
      h = head[1*NUM_CLASSES+7];
      if (!h.valid || !h.cut || !h.ended || h.length != '0) begin
        $error("dropped cut-through head: valid %0d, cut %0d, ended %0d, length %0d", h.valid,
               h.cut, h.ended, h.length);
        errors++;
      end
      gate_open[1] = 1'b1;
      drain("cut-through dropped before its reader");
      if (!f.cut || frames_vanished != vanished + 1) begin
        $error("dropped cut-through copy: cut %0d, %0d copies left nothing", f.cut,
               frames_vanished - vanished);
        errors++;
      end
    end
    check_idle("cut-through");

    // ---------------- cut-through at line rate ----------------
    ready_pct = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_gap[p] = (p < NUM_FAST_PORTS) ? 5 : 59;
      pace[p]     = (p < NUM_FAST_PORTS) ? 5 : 59;
      pace_cnt[p] = 0;
    end
    dry_cut = 0;
    for (int n = 0; n < 24; n++) begin
      int src;
      src = n % 2;
      port_q[src].push_back(make_frame(src, rand_len(), 7, 8'(1) << (1 - src), 0, 1'b0));
      while (port_q[src].size() != 0 || drv_frame[src] != null) @(posedge clk);
      repeat (300) @(posedge clk);
    end
    drain("cut-through at line rate");
    $display("cut-through: worst first-word latency from a fast port %0d cycles, %0d dry words",
             cut_latency_max, dry_cut);
    $display(
        "store-and-forward: first word after a lone dequeue late in %0d of %0d, worst %0d cycles",
        first_word_late, first_word_samples, first_word_max);
    if (first_word_samples < 50) begin
      $error("only %0d lone dequeues were measured", first_word_samples);
      errors++;
    end else if (first_word_late * 20 > first_word_samples) begin
      $error("%0d of %0d lone dequeues took over %0d cycles to the first word", first_word_late,
             first_word_samples, FIRST_WORD_LIMIT);
      errors++;
    end
    if (dry_cut != 0) begin
      $error("a cut-through frame ran dry %0d times at line rate", dry_cut);
      errors++;
    end
    check_idle("cut-through at line rate");

    // ---------------- parked frames released in one burst ----------------
    ready_pct = 90;
    for (int p = 0; p < NUM_PORTS; p++) port_gap[p] = 0;
    release_batch = cycle + 3000;
    for (int n = 0; n < 40; n++) begin
      frame_c f;
      int port;
      port = n % NUM_PORTS;
      f = make_frame(port, $urandom_range(60, 300), $urandom_range(0, 7), 8'hFF, 7, 1'b1);
      f.held = 1'b1;
      port_q[port].push_back(f);
    end
    drain("release burst");
    release_batch = 0;
    check_idle("release burst");

    // ---------------- mixed load with cut-through and backpressure ----------------
    ready_pct = 70;
    for (int p = 0; p < NUM_PORTS; p++) port_gap[p] = (p < 2) ? 2 : 8;
    random_traffic(150, 1'b1);
    drain("mixed");
    check_idle("mixed");

    // ---------------- reset in mid-traffic ----------------
    random_traffic(100, 1'b1);
    repeat (3000) @(posedge clk);
    apply_reset(4);
    cfg_expect(R_FREE_CELLS, NUM_CELLS, "after reset: FREE_CELLS");
    ready_pct = 90;
    random_traffic(80, 1'b1);
    drain("after reset");
    check_idle("after reset");

    // ---------------- stored 10 Gb/s frames against cut-through floods ----------------
    // Six 1 Gb/s copies of a 10 Gb/s frame open together well behind its
    // writer and take their first lines back to back, each twice because the
    // editor FIFO takes the first two lines at once. Stored frames open on the
    // preemptable 1 Gb/s channels at the same time. Stored frames already on
    // the wire at 10 Gb/s must not run dry (Interface Specification, Transmit).
    apply_reset(3);
    ready_pct = 0;
    edit_fifo = 1'b1;
    foreach (dry_fifo[ch]) dry_fifo[ch] = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      gate_open[p] = 1'b0;
      port_gap[p]  = 0;
      for (int c = 0; c < NUM_CLASSES; c++) express_map[p][c] = (c >= 6);
    end
    port_gap[1] = 5;
    port_q[2].push_back(make_frame(2, 1518, 7, 8'h01, 0, 1'b0));
    port_q[3].push_back(make_frame(3, 1518, 7, 8'h02, 0, 1'b0));
    for (int p = 2; p < NUM_PORTS; p++) begin
      int src;
      src = (p == 2) ? 3 : 2;
      port_q[src].push_back(make_frame(src, 1518, 0, 8'(1) << p, 0, 1'b0));
    end
    while (!head[0*NUM_CLASSES+7].valid || !head[1*NUM_CLASSES+7].valid
           || port_q[2].size() != 0 || port_q[3].size() != 0
           || drv_frame[2] != null || drv_frame[3] != null || evt_q.size() != 0) begin
      @(posedge clk);
    end
    repeat (50) @(posedge clk);
    gate_open[0] = 1'b1;
    gate_open[1] = 1'b1;
    repeat (150) @(posedge clk);
    port_q[1].push_back(make_frame(1, 1518, 7, 8'hFC, 0, 1'b0));
    repeat (200) @(posedge clk);
    for (int p = 2; p < NUM_PORTS; p++) gate_open[p] = 1'b1;
    drain("stored frames against cut-through floods");
    foreach (dry_fifo[ch]) begin
      if (dry_fifo[ch] != 0) begin
        $error("channel %0d ran dry %0d times at line rate", ch, dry_fifo[ch]);
        errors++;
      end
    end
    edit_fifo = 1'b0;
    check_idle("stored frames against cut-through floods");

    // ---------------- stored copies above QMAX_SDU ----------------
    // The scheduler model discards each stored copy whose length exceeds
    // QMAX_SDU of its queue class on its port, demoted copies, released
    // parked frames and copies of multicast frames among them. The copies
    // behind keep their order, cut-through copies stop at QMAX_SDU, no copy
    // runs dry or waits past the read slot bound, and every cell comes back.
    apply_reset(3);
    set_cut(1'b1);
    sdu_mode             = 1'b1;
    sdu_discards           = 0;
    sdu_discards_sending   = 0;
    sdu_discards_held      = 0;
    sdu_discards_demoted   = 0;
    sdu_discards_multicast = 0;
    ready_pct              = 0;
    dry_events           = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_gap[p] = (p < NUM_FAST_PORTS) ? 5 : 25;
      pace[p]     = (p < NUM_FAST_PORTS) ? 5 : 25;
      pace_cnt[p] = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        express_map[p][c] = (c >= 4);
        qmax_sdu[p][c]    = LEN_W'(200 + 150 * ((p + 3 * c) % 9));
      end
    end
    for (int p = 2; p < 5; p++) begin
      cfg_reserved[p] = 8'hC0;
      cfg_be[p]       = 1;
      cfg_write(R_RESERVED + 16 * p, 'hC0);
      cfg_write(R_BE_CLASS + 16 * p, 1);
    end
    admitted_ports[3] = 8'b0000_1100;
    admitted_ports[4] = 8'b0001_0000;
    cfg_write(R_READ_WAIT_MAX, 0);
    allow_drops    = 1'b1;
    overload_drops = 0;
    for (int n = 0; n < 160; n++) begin
      frame_c f;
      int port;
      port = $urandom_range(0, NUM_PORTS - 1);
      f = make_frame(port, rand_len(), $urandom_range(0, 7), 8'($urandom_range(1, 255)),
                     $urandom_range(2, 7), 1'($urandom_range(0, 1)));
      if (f.mask == 0) f.mask = (port == 0) ? 8'h02 : 8'h01;
      case (n % 9)
        1: f.frer_drop = 1'b1;
        4: f.held = 1'b1;
        7: f.end_drop = DROP_RX_ERR;
        default: ;
      endcase
      port_q[port].push_back(f);
    end
    drain("above QMAX_SDU");
    allow_drops = 1'b0;
    check_idle("above QMAX_SDU");
    $display("above QMAX_SDU: %0d copies discarded, %0d beside a frame in transmission",
             sdu_discards, sdu_discards_sending);
    $display("above QMAX_SDU: %0d discarded copies parked, %0d demoted, %0d of multicast frames",
             sdu_discards_held, sdu_discards_demoted, sdu_discards_multicast);
    if (sdu_discards < 50 || sdu_discards_sending == 0 || sdu_discards_held == 0
        || sdu_discards_demoted == 0 || sdu_discards_multicast == 0) begin
      $error("above QMAX_SDU: too few discards of some kind");
      errors++;
    end
    if (dry_events != 0) begin
      $error("the editor found no word inside a stored frame %0d times", dry_events);
      errors++;
    end
    cfg_read(R_READ_WAIT_MAX, rdata);
    if (rdata > READ_WAIT_LIMIT) begin
      $error("READ_WAIT_MAX %0d with discards, limit %0d", rdata, READ_WAIT_LIMIT);
      errors++;
    end

    // closed gates: the copies above the limit leave, the others wait
    ready_pct    = 100;
    sdu_discards = 0;
    for (int p = 0; p < NUM_PORTS; p++) gate_open[p] = 1'b0;
    for (int n = 0; n < 24; n++) begin
      frame_c f;
      f = make_frame(0, (n < 12) ? 1000 : 100, 2, 8'h3C, 0, 1'b0);
      port_q[0].push_back(f);
    end
    while (port_q[0].size() != 0 || drv_frame[0] != null || evt_q.size() != 0) @(posedge clk);
    repeat (400) @(posedge clk);
    for (int p = 2; p < 6; p++) begin
      int q;
      q = p * NUM_CLASSES + 2;
      if (exp_q[q].size() != ((int'(qmax_sdu[p][2]) < 1000) ? 12 : 24)) begin
        $error("closed gate on port %0d: %0d copies left, limit %0d", p, exp_q[q].size(),
               qmax_sdu[p][2]);
        errors++;
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) gate_open[p] = 1'b1;
    drain("above QMAX_SDU, closed gates");
    check_idle("above QMAX_SDU, closed gates");
    sdu_mode = 1'b0;

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
      $fatal(1, "failures");
    end
    $finish;
  end

endmodule
