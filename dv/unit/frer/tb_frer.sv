// ============================================================================
// tb_frer.sv : unit testbench for replication and elimination
// ============================================================================
`timescale 1ns / 1ps

// ----------------------------------------------------------------------------
// Reference recovery function, from the vector recovery algorithm of 802.1CB
// with the in-order release rules of the interface specification. Releases
// happen at once here, so only the order of deliveries is compared.
// ----------------------------------------------------------------------------
class ref_recovery;
  int hist_len = 2;
  bit in_order = 0;
  bit take_any = 1;
  int recov;
  bit seen[32];  // seen[i]: number recov - i
  int rel;
  int held[int];  // number -> frame
  int unsigned passed, discarded, out_of_ord, rogue, lost, tagless, resets;
  int out[$];  // delivered frames in order
  bit untagged[int];  // passed frames without an R-TAG

  static function int wrap(int n);
    return n & 16'hFFFF;
  endfunction

  static function int seq_dist(int a, int b);
    int d = (a - b) & 16'hFFFF;
    return (d >= 32768) ? d - 65536 : d;
  endfunction

  function bit ordered();
    return in_order || (held.num() != 0);
  endfunction

  function void release_run();
    while (held.exists(
        rel
    )) begin
      out.push_back(held[rel]);
      held.delete(rel);
      rel = wrap(rel + 1);
    end
  endfunction

  // give up every missing number below target
  function void give_up(int target);
    while (seq_dist(
        target, rel
    ) > 0) begin
      if (held.exists(rel)) begin
        out.push_back(held[rel]);
        held.delete(rel);
      end else begin
        lost++;
      end
      rel = wrap(rel + 1);
    end
    release_run();
  endfunction

  // 0 passed or held, 1 discarded
  function bit frame(bit rtag, int seq, int fr);
    int d, r;
    if (!rtag) begin
      // not part of the sequence, so its place among releases is free
      tagless++;
      untagged[fr] = 1;
      return 0;
    end
    if (take_any) begin
      take_any = 0;
      recov    = seq;
      foreach (seen[i]) seen[i] = (i < hist_len);
      rel = wrap(seq + 1);
      passed++;
      out.push_back(fr);
      return 0;
    end
    d = seq_dist(seq, recov);
    if (d >= hist_len || d <= -hist_len) begin
      rogue++;
      return 1;
    end
    if (d <= 0) begin
      if (seen[-d]) begin
        discarded++;
        return 1;
      end
      seen[-d] = 1;
      out_of_ord++;
    end else begin
      if (!ordered()) begin
        for (int i = hist_len - d; i < hist_len; i++) if (!seen[i]) lost++;
      end
      for (int i = 31; i >= 0; i--) seen[i] = (i >= d && i < hist_len) ? seen[i-d] : 0;
      seen[0] = 1;
      recov   = seq;
    end
    if (!ordered()) begin
      passed++;
      out.push_back(fr);
      rel = wrap(recov + 1);
      return 0;
    end
    r = seq_dist(seq, rel);
    if (r < 0) begin
      discarded++;
      return 1;
    end
    passed++;
    if (r == 0) begin
      out.push_back(fr);
      rel = wrap(rel + 1);
      release_run();
      return 0;
    end
    held[seq] = fr;
    if (r >= hist_len) give_up(wrap(seq - hist_len + 1));
    return 0;
  endfunction

  function void hold_timeout();
    if (!take_any && held.num() != 0) give_up(wrap(recov + 1));
  endfunction

  function void reset();
    resets++;
    if (!take_any && held.num() != 0) give_up(wrap(recov + 1));
    take_any = 1;
    foreach (seen[i]) seen[i] = 0;
  endfunction
endclass

module tb_frer;
  import rbt_pkg::*;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam int LATENCY = 6;
  localparam longint WATCHDOG = 3_000_000;
  localparam int US = 480;

  localparam logic [15:0] A_SEL = 16'h0000;
  localparam logic [15:0] A_GEN = 16'h1000;
  localparam logic [15:0] A_RCV = 16'h4000;

  localparam int R_CFG = 'h00;
  localparam int R_RESET = 'h04;
  localparam int R_HOLD = 'h08;
  localparam int R_STATUS = 'h0C;
  localparam int R_PASSED = 'h10;
  localparam int R_DISCARDED = 'h14;
  localparam int R_OUT_OF_ORD = 'h18;
  localparam int R_ROGUE = 'h1C;
  localparam int R_LOST = 'h20;
  localparam int R_TAGLESS = 'h24;
  localparam int R_RESETS = 'h28;

  // --------------------------------------------------------------------------
  // Clock, reset, device
  // --------------------------------------------------------------------------
  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  logic                    evt_valid = 1'b0;
  evt_t                    evt = '0;
  logic                    out_valid;
  evt_t                    out_evt;
  logic                    sel_valid = 1'b0;
  logic     [HANDLE_W-1:0] sel_handle = '0;
  logic                    sel_recovery;
  logic                    init_done;
  cfg_req_t                cfg_req = '0;
  cfg_rsp_t                cfg_rsp;
  logic                    irq;

  always #1.0416 clk = ~clk;

  // The unit sees each event three times: at the entry register (stage 0),
  // after buffer admission (stage 4) and after the meter (stage 6). A drop by
  // the meter (DROP_RED) is not known before stage 6.
  logic [6:1] stage_valid;
  evt_t       stage_evt   [6:1];
  evt_t       admitted;
  evt_t       metered;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[5:1], evt_valid};
    end
    stage_evt[1] <= evt;
    for (int k = 2; k <= 6; k++) stage_evt[k] <= stage_evt[k-1];
  end

  always_comb begin
    admitted = stage_evt[4];
    metered  = stage_evt[6];
    if (admitted.kind == EVT_END && admitted.drop == DROP_RED) admitted.drop = DROP_NONE;
  end

  rbt_frer u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_entry_valid  (evt_valid),
      .i_entry        (evt),
      .i_evt_valid    (stage_valid[4]),
      .i_evt          (admitted),
      .i_metered_valid(stage_valid[6]),
      .i_metered      (metered),
      .o_evt_valid    (out_valid),
      .o_evt          (out_evt),
      .i_sel_valid    (sel_valid),
      .i_sel_handle   (sel_handle),
      .o_sel_recovery (sel_recovery),
      .o_init_done    (init_done),
      .i_cfg_req      (cfg_req),
      .o_cfg_rsp      (cfg_rsp),
      .o_irq_frer     (irq)
  );

  longint cycle = 0;
  int     errors = 0;
  int     irq_count = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);
    if (rst_n && irq) irq_count <= irq_count + 1;
  end

  // A release whose slot moved leaves no trace at the ports, so the abort
  // register is watched to show that the sweep reaches it.
  int abort_count = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.abort6_r) abort_count <= abort_count + 1;
  end

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus model: handles, functions, references
  // --------------------------------------------------------------------------
  typedef struct {
    bit gen_used;
    int gen_fn;
    bit rcv_used;
    int rcv_fn;
  } sel_s;

  sel_s        sel_ref        [int];
  ref_recovery rcv_ref        [int];
  int          gen_ref        [int];
  int          frame_fn       [int];  // frame -> recovery function, for releases
  int          next_frame = 0;

  typedef struct {
    longint cycle;
    evt_t   evt;
    bit     check;
    evt_t   want_out;
  } sent_s;

  sent_s sent         [        $];
  int    cut_seq_valid[NUM_PORTS];
  int    cut_seq      [NUM_PORTS];

  function automatic ref_recovery rcv_of(int fn);
    if (!rcv_ref.exists(fn)) rcv_ref[fn] = new();
    return rcv_ref[fn];
  endfunction

  // --------------------------------------------------------------------------
  // Register access
  // --------------------------------------------------------------------------
  task automatic cfg_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    int waited = 0;
    @(posedge clk);
    cfg_req <= '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
    do begin
      @(posedge clk);
      waited++;
      if (waited > 5000) $fatal(1, "register access to %h never answered", addr);
    end while (!cfg_rsp.ready);
    rdata = cfg_rsp.rdata;
    err   = cfg_rsp.err;
    cfg_req <= '0;
  endtask

  task automatic cfg_write(input logic [15:0] addr, input logic [31:0] wdata,
                           input bit want_err = 0);
    logic [31:0] rdata;
    bit err;
    cfg_access(1'b1, addr, wdata, rdata, err);
    if (err !== want_err) fail($sformatf("write %h: err %0b, expected %0b", addr, err, want_err));
  endtask

  task automatic cfg_read(input logic [15:0] addr, output logic [31:0] rdata,
                          input bit want_err = 0);
    bit err;
    cfg_access(1'b0, addr, '0, rdata, err);
    if (err !== want_err) fail($sformatf("read %h: err %0b, expected %0b", addr, err, want_err));
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] value, input string what);
    logic [31:0] rdata;
    cfg_read(addr, rdata);
    if (rdata !== value)
      fail($sformatf("%s: read %0d (%h), expected %0d", what, rdata, rdata, value));
  endtask

  function automatic logic [15:0] rcv_addr(int fn, int reg_offset);
    return A_RCV + 16'(fn * 'h40) + 16'(reg_offset);
  endfunction

  task automatic set_sel(int handle, bit gen_used, int gen_fn, bit rcv_used, int rcv_fn);
    cfg_write(A_SEL + 16'(4 * handle), {7'd0, rcv_used, 8'(rcv_fn), 7'd0, gen_used, 8'(gen_fn)});
    sel_ref[handle] = '{gen_used, gen_fn, rcv_used, rcv_fn};
  endtask

  task automatic set_rcv(int fn, int hist_len, bit in_order, int reset_us, int hold_us);
    ref_recovery r = rcv_of(fn);
    cfg_write(rcv_addr(fn, R_RESET), reset_us);
    cfg_write(rcv_addr(fn, R_HOLD), hold_us);
    cfg_write(rcv_addr(fn, R_CFG), (in_order << 8) | hist_len);
    r.reset();
    r.hist_len = hist_len;
    r.in_order = in_order;
    idle(300);
  endtask

  task automatic set_gen(int fn, int value);
    cfg_write(A_GEN + 16'(4 * fn), value);
    gen_ref[fn] = value;
  endtask

  task automatic check_counters(int fn);
    ref_recovery r = rcv_of(fn);
    expect_reg(rcv_addr(fn, R_PASSED), r.passed, $sformatf("fn %0d PASSED", fn));
    expect_reg(rcv_addr(fn, R_DISCARDED), r.discarded, $sformatf("fn %0d DISCARDED", fn));
    expect_reg(rcv_addr(fn, R_OUT_OF_ORD), r.out_of_ord, $sformatf("fn %0d OUT_OF_ORD", fn));
    expect_reg(rcv_addr(fn, R_ROGUE), r.rogue, $sformatf("fn %0d ROGUE", fn));
    expect_reg(rcv_addr(fn, R_LOST), r.lost, $sformatf("fn %0d LOST", fn));
    expect_reg(rcv_addr(fn, R_TAGLESS), r.tagless, $sformatf("fn %0d TAGLESS", fn));
    expect_reg(rcv_addr(fn, R_RESETS), r.resets, $sformatf("fn %0d RESETS", fn));
  endtask

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Sends one event on the next cycle and predicts its output.
  task automatic send(input evt_t e);
    sent_s s;
    sel_s  sel;
    bit    discard = 0;
    bit    gen_take;
    s.evt    = e;
    s.want_out = e;
    s.check  = 1;
    sel = '{0, 0, 0, 0};
    if (e.hit && sel_ref.exists(e.handle)) sel = sel_ref[e.handle];
    if (e.kind == EVT_END && e.drop == DROP_NONE && !e.cut) begin
      if (e.hit && sel.rcv_used) begin
        discard = rcv_of(sel.rcv_fn).frame(e.rtag, e.seq_in, e.frame);
        frame_fn[e.frame] = sel.rcv_fn;
      end
      gen_take = e.hit && sel.gen_used && !discard;
      if (discard) begin
        s.want_out.drop      = DROP_FRER;
        s.want_out.seq_valid = 0;
        s.want_out.seq       = 0;
      end else if (gen_take) begin
        s.want_out.seq_valid = 1;
        s.want_out.seq       = 16'(gen_ref[sel.gen_fn]);
        gen_ref[sel.gen_fn]  = (gen_ref[sel.gen_fn] + 1) & 16'hFFFF;
      end else if (e.hit && sel.rcv_used) begin
        s.want_out.seq_valid = 0;
        s.want_out.seq       = 0;
      end else begin
        s.want_out.seq_valid = e.rtag;
        s.want_out.seq       = e.seq_in;
      end
    end else if (e.cut && e.kind == EVT_START) begin
      if (e.hit && sel.gen_used) begin
        s.want_out.seq_valid = 1;
        s.want_out.seq       = 16'(gen_ref[sel.gen_fn]);
        gen_ref[sel.gen_fn]  = (gen_ref[sel.gen_fn] + 1) & 16'hFFFF;
      end else begin
        s.want_out.seq_valid = e.rtag;
        s.want_out.seq       = e.seq_in;
      end
      cut_seq_valid[e.port] = s.want_out.seq_valid;
      cut_seq[e.port]       = s.want_out.seq;
    end else if (e.cut && e.kind == EVT_END) begin
      s.want_out.seq_valid = cut_seq_valid[e.port];
      s.want_out.seq       = 16'(cut_seq[e.port]);
    end
    @(posedge clk);
    evt_valid <= 1'b1;
    evt       <= e;
    s.cycle = cycle + 1;
    sent.push_back(s);
    @(posedge clk);
    evt_valid <= 1'b0;
    evt       <= '0;
  endtask

  // send with no idle cycle after, for back-to-back events
  task automatic send_burst(input evt_t list[$]);
    foreach (list[i]) begin
      sent_s s;
      // predict through the same path as send
      predict(list[i], s);
      if (i == 0) @(posedge clk);
      evt_valid <= 1'b1;
      evt       <= list[i];
      s.cycle = cycle + 1;
      sent.push_back(s);
      @(posedge clk);
    end
    evt_valid <= 1'b0;
    evt       <= '0;
  endtask

  // events at given cycles after the first, idle between them
  task automatic send_at(input evt_t list[$], input int at[$]);
    int now = 0;
    foreach (list[i]) begin
      sent_s s;
      if (i == 0) @(posedge clk);
      while (now < at[i]) begin
        evt_valid <= 1'b0;
        evt       <= '0;
        @(posedge clk);
        now++;
      end
      predict(list[i], s);
      evt_valid <= 1'b1;
      evt       <= list[i];
      s.cycle = cycle + 1;
      sent.push_back(s);
      @(posedge clk);
      now++;
    end
    evt_valid <= 1'b0;
    evt       <= '0;
  endtask

  function automatic void predict(input evt_t e, output sent_s s);
    sel_s sel;
    bit   discard = 0;
    s.evt    = e;
    s.want_out = e;
    s.check  = 1;
    sel = '{0, 0, 0, 0};
    if (e.hit && sel_ref.exists(e.handle)) sel = sel_ref[e.handle];
    if (e.kind == EVT_END && e.drop == DROP_NONE && !e.cut && e.hit && sel.rcv_used) begin
      discard = rcv_of(sel.rcv_fn).frame(e.rtag, e.seq_in, e.frame);
      frame_fn[e.frame] = sel.rcv_fn;
      if (discard) begin
        s.want_out.drop = DROP_FRER;
      end
      if (!discard && sel.gen_used) begin
        s.want_out.seq_valid = 1;
        s.want_out.seq       = 16'(gen_ref[sel.gen_fn]);
        gen_ref[sel.gen_fn]  = (gen_ref[sel.gen_fn] + 1) & 16'hFFFF;
      end else begin
        s.want_out.seq_valid = 0;
        s.want_out.seq       = 0;
      end
    end else begin
      fail("predict covers recovery frames only");
    end
  endfunction

  function automatic bit frame_held(int fr);
    foreach (rcv_ref[fn]) begin
      foreach (rcv_ref[fn].held[n]) if (rcv_ref[fn].held[n] == fr) return 1;
    end
    return 0;
  endfunction

  function automatic evt_t frame_end(int handle, bit rtag, int seq);
    evt_t e = '0;
    e.kind   = EVT_END;
    e.port   = PORT_W'($urandom_range(0, NUM_PORTS - 1));
    e.hit    = 1;
    e.handle = HANDLE_W'(handle);
    e.mask   = 8'h0F;
    e.vid    = 12'd100;
    e.tclass = 3'd5;
    e.rtag   = rtag;
    e.seq_in = 16'(seq);
    e.length = 11'd200;
    // a frame identifier is a buffer cell, never reused while its frame is held
    while (frame_held(next_frame)) next_frame = (next_frame + 1) % NUM_CELLS;
    e.frame    = CELL_W'(next_frame);
    next_frame = (next_frame + 1) % NUM_CELLS;
    return e;
  endfunction

  // --------------------------------------------------------------------------
  // Output monitor
  // --------------------------------------------------------------------------
  int delivered_count = 0;

  task automatic deliver(int fr);
    int fn;
    if (!frame_fn.exists(fr)) begin
      fail($sformatf("frame %0d delivered with no function", fr));
      return;
    end
    fn = frame_fn[fr];
    if (rcv_ref[fn].untagged.exists(fr)) begin
      rcv_ref[fn].untagged.delete(fr);
    end else if (rcv_ref[fn].out.size() == 0) begin
      fail($sformatf("fn %0d: frame %0d delivered, none expected", fn, fr));
    end else begin
      int want;
      want = rcv_ref[fn].out.pop_front();
      if (want != fr) fail($sformatf("fn %0d: frame %0d delivered, expected %0d", fn, fr, want));
    end
    delivered_count++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      bit expected_now;
      expected_now = (sent.size() != 0) && (sent[0].cycle + LATENCY == cycle);
      if (expected_now) begin
        sent_s s;
        s = sent.pop_front();
        if (!out_valid) begin
          fail($sformatf("event of frame %0d did not leave", s.evt.frame));
        end else begin
          evt_t got;
          evt_t want;
          got = out_evt;
          want = s.want_out;
          got.held = 0;
          want.held = 0;
          if (got !== want) begin
            fail($sformatf("frame %0d: out %h, expected %h", s.evt.frame, got, want));
          end
          if (out_evt.held && (out_evt.drop != DROP_NONE)) fail("held frame also dropped");
          if (out_evt.kind == EVT_END && out_evt.drop == DROP_NONE && !out_evt.held &&
              frame_fn.exists(
                  out_evt.frame
              ) && sel_ref.exists(
                  out_evt.handle
              ) && sel_ref[out_evt.handle].rcv_used && out_evt.hit)
            deliver(out_evt.frame);
        end
      end else if (out_valid) begin
        if (out_evt.kind != EVT_RELEASE) fail("unexpected output event");
        else deliver(out_evt.frame);
      end
      if (sent.size() != 0 && sent[0].cycle + LATENCY < cycle) begin
        fail("output latency broken");
        void'(sent.pop_front());
      end
    end
  end

  task automatic drain(int fn);
    // a write to RCV_CFG resets the function and releases what it holds
    ref_recovery r = rcv_of(fn);
    cfg_write(rcv_addr(fn, R_CFG), (r.in_order << 8) | r.hist_len);
    r.reset();
    idle(600);
    if (r.out.size() != 0) fail($sformatf("fn %0d: %0d deliveries missing", fn, r.out.size()));
    if (r.untagged.num() != 0)
      fail($sformatf("fn %0d: %0d untagged frames missing", fn, r.untagged.num()));
  endtask

  // --------------------------------------------------------------------------
  // Two paths with drops, duplicates and delay between them
  // --------------------------------------------------------------------------
  // Each path keeps its own order. A merge picks either path, keeping the
  // paths within max_skew numbers of each other.
  task automatic two_paths(input int handle, input int first, input int count, input int drop_pct,
                           input int dup_pct, input int max_skew, input int tagless_pct,
                           output evt_t arrivals[$]);
    int path [2] [$];
    int index[2];
    arrivals = {};
    for (int n = 0; n < count; n++) begin
      for (int p = 0; p < 2; p++) begin
        if ($urandom_range(0, 99) >= drop_pct) begin
          path[p].push_back(n);
          if ($urandom_range(0, 99) < dup_pct) path[p].push_back(n);
        end
      end
    end
    index = '{0, 0};
    while (index[0] < path[0].size() || index[1] < path[1].size()) begin
      int p = $urandom_range(0, 1);
      if (index[p] >= path[p].size()) p = 1 - p;
      else if (index[1-p] < path[1-p].size() &&
               path[p][index[p]] - path[1-p][index[1-p]] > max_skew)
        p = 1 - p;
      begin
        int n = path[p][index[p]];
        bit has_tag = ($urandom_range(0, 99) >= tagless_pct);
        arrivals.push_back(frame_end(handle, has_tag, (first + n) & 16'hFFFF));
        index[p]++;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task automatic test_registers();
    logic [31:0] rdata;
    expect_reg(A_SEL + 16'h0FFC, 0, "FRER_SEL reset");
    expect_reg(rcv_addr(0, R_CFG), 32'h2, "RCV_CFG reset");
    expect_reg(rcv_addr(255, R_STATUS), 32'h1_0000, "RCV_STATUS reset");
    cfg_read(16'h2000, rdata, 1);
    cfg_read(16'h8000, rdata, 1);
    cfg_read(rcv_addr(3, 'h2C), rdata, 1);
    cfg_write(rcv_addr(3, R_STATUS), 0, 1);
    cfg_write(rcv_addr(3, R_PASSED), 0, 1);
    cfg_write(rcv_addr(3, R_CFG), 1, 1);
    cfg_write(rcv_addr(3, R_CFG), 33, 1);
    expect_reg(rcv_addr(3, R_CFG), 32'h2, "RCV_CFG after refused writes");
    expect_reg(rcv_addr(3, R_RESETS), 0, "RESETS after refused writes");
    cfg_write(A_GEN + 16'h3FC, 32'h1234);
    expect_reg(A_GEN + 16'h3FC, 32'h1234, "GEN_SEQ 255");
    cfg_write(A_GEN + 16'h3FC, 0);
    cfg_write(rcv_addr(9, R_RESET), 32'hFFFF_1234);
    expect_reg(rcv_addr(9, R_RESET), 32'h1234, "RCV_RESET");
    cfg_write(rcv_addr(9, R_RESET), 0);
    set_sel(17, 1, 200, 1, 3);
    expect_reg(A_SEL + 16'd68, 32'h0103_01C8, "FRER_SEL 17");
    set_sel(17, 0, 0, 0, 0);
  endtask

  task automatic test_sel_lookup();
    set_sel(40, 0, 0, 1, 6);
    set_sel(41, 1, 6, 0, 0);
    foreach (sel_ref[h]) begin
      @(posedge clk);
      sel_valid  <= 1'b1;
      sel_handle <= HANDLE_W'(h);
      @(posedge clk);
      sel_valid <= 1'b0;
      @(negedge clk);
      if (sel_recovery !== sel_ref[h].rcv_used) fail($sformatf("lookup of handle %0d", h));
    end
    // back to back, answered every cycle
    @(posedge clk);
    sel_valid  <= 1'b1;
    sel_handle <= 10'd40;
    @(posedge clk);
    sel_handle <= 10'd41;
    @(negedge clk);
    if (sel_recovery !== 1'b1) fail("lookup of handle 40 back to back");
    @(posedge clk);
    sel_valid <= 1'b0;
    @(negedge clk);
    if (sel_recovery !== 1'b0) fail("lookup of handle 41 back to back");
  endtask

  task automatic test_pass_through();
    evt_t e;
    for (int i = 0; i < 200; i++) begin
      e = '0;
      e.kind   = evt_kind_e'($urandom_range(0, 1));
      e.port   = PORT_W'($urandom_range(0, 7));
      e.hit    = 1'($urandom_range(0, 1));
      e.handle = HANDLE_W'($urandom_range(100, 200));
      e.mask   = 8'($urandom);
      e.vid    = 12'($urandom);
      e.pcp    = 3'($urandom);
      e.tclass = 3'($urandom);
      e.rtag   = 1'($urandom);
      e.seq_in = 16'($urandom);
      e.length = 11'($urandom);
      e.drop   = drop_e'($urandom_range(0, 5));
      e.frame  = CELL_W'($urandom);
      send(e);
    end
  endtask

  task automatic test_generation();
    evt_t e;
    set_sel(50, 1, 7, 0, 0);
    set_gen(7, 65533);
    for (int i = 0; i < 6; i++) begin
      e = frame_end(50, i[0], 999);
      if (i == 2) e.drop = DROP_RED;  // a dropped frame takes no number
      send(e);
    end
    // cut frames take the number at the start, the end repeats it
    e = frame_end(50, 0, 0);
    e.kind = EVT_START;
    e.cut = 1;
    e.port = 3'd2;
    send(e);
    e.kind = EVT_END;
    send(e);
    e = frame_end(50, 1, 77);
    e.kind = EVT_START;
    e.cut = 1;
    e.port = 3'd1;
    send(e);
    // R-TAG kept without recovery and without generation
    e = frame_end(41 + 100, 1, 4242);
    send(e);
    idle(10);
    expect_reg(A_GEN + 16'd28, gen_ref[7], "GEN_SEQ 7 after wrap");
    // back to back on one generation function
    for (int i = 0; i < 8; i++) begin
      e = frame_end(50, 0, 0);
      @(posedge clk);
      begin
        sent_s s;
        s.evt = e;
        s.check = 1;
        s.want_out = e;
        s.want_out.seq_valid = 1;
        s.want_out.seq = 16'(gen_ref[7]);
        gen_ref[7] = (gen_ref[7] + 1) & 16'hFFFF;
        evt_valid <= 1'b1;
        evt <= e;
        s.cycle = cycle + 1;
        sent.push_back(s);
      end
    end
    @(posedge clk);
    evt_valid <= 1'b0;
    idle(10);
  endtask

  // Counterexample: after TakeAny a lower number from the slower path must
  // not leave after the first frame taken.
  task automatic test_take_any();
    int irq_before = irq_count;
    set_sel(60, 0, 0, 1, 10);
    set_rcv(10, 4, 1, 0, 0);
    if (irq_count != irq_before) fail("a write of RCV_CFG raised the interrupt");
    send(frame_end(60, 1, 502));
    send(frame_end(60, 1, 501));
    send(frame_end(60, 1, 503));
    send(frame_end(60, 1, 502));
    idle(20);
    check_counters(10);
    expect_reg(rcv_addr(10, R_STATUS), 503, "STATUS after TakeAny");
    // the same without in-order release
    set_rcv(10, 4, 0, 0, 0);
    send(frame_end(60, 1, 9));
    send(frame_end(60, 1, 8));
    send(frame_end(60, 1, 11));
    send(frame_end(60, 1, 10));
    send(frame_end(60, 0, 0));
    send(frame_end(60, 1, 20));
    idle(20);
    check_counters(10);
  endtask

  task automatic test_reset_timeout();
    int irq_before;
    set_sel(61, 0, 0, 1, 11);
    set_rcv(11, 8, 0, 5, 0);
    send(frame_end(61, 1, 100));
    send(frame_end(61, 1, 101));
    irq_before = irq_count;
    idle(3 * US);
    if (irq_count != irq_before) fail("reset timeout fired early");
    expect_reg(rcv_addr(11, R_STATUS), 101, "STATUS irq_before timeout");
    idle(5 * US);
    if (irq_count != irq_before + 1)
      fail($sformatf("reset timeout pulses: %0d", irq_count - irq_before));
    rcv_of(11).reset();
    expect_reg(rcv_addr(11, R_STATUS), 32'h1_0065, "STATUS after timeout");
    // any number is taken now, and the timer stays quiet while TakeAny holds
    idle(10 * US);
    if (irq_count != irq_before + 1) fail("reset timeout repeated while idle");
    send(frame_end(61, 1, 40000));
    send(frame_end(61, 1, 40001));
    idle(20);
    check_counters(11);
  endtask

  // Counterexample: a reset timeout shorter than the skew between paths
  // lets the late copy through as a second delivery, as 802.1CB does.
  task automatic test_short_reset();
    set_sel(62, 0, 0, 1, 12);
    set_rcv(12, 4, 0, 2, 0);
    send(frame_end(62, 1, 7));
    idle(4 * US);
    rcv_of(12).reset();
    send(frame_end(62, 1, 7));
    idle(20);
    check_counters(12);
    expect_reg(rcv_addr(12, R_PASSED), 2, "both copies passed after a short reset");
  endtask

  task automatic test_hold_timeout();
    set_sel(63, 0, 0, 1, 13);
    set_rcv(13, 8, 1, 0, 3);
    send(frame_end(63, 1, 65534));
    send(frame_end(63, 1, 65535));
    send(frame_end(63, 1, 1));
    send(frame_end(63, 1, 2));
    send(frame_end(63, 1, 4));
    idle(20);
    expect_reg(rcv_addr(13, R_STATUS), 32'h0300_0004, "three frames held");
    rcv_of(13).hold_timeout();
    idle(6 * US);
    expect_reg(rcv_addr(13, R_STATUS), 32'h0000_0004, "released after the hold timeout");
    send(frame_end(63, 1, 0));  // given up, now late
    send(frame_end(63, 1, 3));
    send(frame_end(63, 1, 5));
    idle(20);
    check_counters(13);
  endtask

  // Counterexample: a reset that waits for held frames is withdrawn by a
  // frame that passes the old state, so its other copy is still discarded.
  task automatic test_reset_with_held();
    set_sel(64, 0, 0, 1, 14);
    set_rcv(14, 8, 1, 4, 0);
    send(frame_end(64, 1, 10));
    send(frame_end(64, 1, 12));
    send(frame_end(64, 1, 13));
    wait (irq);
    rcv_of(14).reset();
    idle(400);
    expect_reg(rcv_addr(14, R_STATUS), 32'h0001_000D, "TakeAny after the flush");
    check_counters(14);
    // frames that come while the reset still releases held frames pass the
    // old state and cancel it, and the other copy of 14 is still a duplicate
    send(frame_end(64, 1, 20));
    send(frame_end(64, 1, 22));
    send(frame_end(64, 1, 23));
    idle(20);
    wait (irq);
    rcv_of(14).reset();
    send_burst({frame_end(64, 1, 24), frame_end(64, 1, 25)});
    idle(200);
    send(frame_end(64, 1, 24));
    idle(20);
    expect_reg(rcv_addr(14, R_STATUS), 32'h0000_0019, "reset cancelled by a frame");
    send(frame_end(64, 1, 300));
    send(frame_end(64, 1, 301));
    idle(50);
    check_counters(14);
  endtask

  task automatic test_rogue();
    set_sel(65, 0, 0, 1, 15);
    set_rcv(15, 3, 0, 0, 0);
    send(frame_end(65, 1, 1));
    send(frame_end(65, 1, 5));  // three or more lost: out of range
    send(frame_end(65, 1, 65534));
    send(frame_end(65, 1, 3));
    send(frame_end(65, 1, 2));
    idle(20);
    check_counters(15);
  endtask

  // Frames that meet a running flush: below its target they are given up,
  // at the target they wait behind the flushed frames.
  task automatic test_flush_race();
    evt_t burst[$];
    set_sel(81, 0, 0, 1, 41);
    set_rcv(41, 4, 1, 0, 0);
    burst = {
      frame_end(81, 1, 1),
      frame_end(81, 1, 3),
      frame_end(81, 1, 4),
      frame_end(81, 1, 9),
      frame_end(81, 1, 5),
      frame_end(81, 1, 6),
      frame_end(81, 1, 8),
      frame_end(81, 1, 7),
      frame_end(81, 1, 10)
    };
    send_burst(burst);
    idle(100);
    check_counters(41);
    // clearing IN_ORDER resets the function and lets held frames leave first
    send(frame_end(81, 1, 12));
    send(frame_end(81, 1, 14));
    idle(20);
    expect_reg(rcv_addr(41, R_STATUS), 32'h0200_000E, "two frames held");
    set_rcv(41, 4, 0, 0, 0);
    send(frame_end(81, 1, 13));
    send(frame_end(81, 1, 15));
    idle(20);
    check_counters(41);
  endtask

  // Two paths with drops, duplicates and skew, several functions at once,
  // with back-to-back events and a wrap past 65,535.
  task automatic test_random(int rounds);
    evt_t streams[4][$];
    int fns[4] = '{20, 21, 22, 23};
    int hist[4] = '{2, 8, 32, 16};
    bit order[4] = '{1, 1, 0, 1};
    int skew[4] = '{1, 6, 20, 30};
    int handles[4] = '{70, 71, 72, 73};
    for (int s = 0; s < 4; s++) begin
      set_sel(handles[s], s == 3, 30, 1, fns[s]);
      set_rcv(fns[s], hist[s], order[s], 0, 0);
    end
    set_gen(30, 65000);
    for (int round = 0; round < rounds; round++) begin
      for (int s = 0; s < 4; s++) begin
        two_paths(handles[s], (65500 + round * 150 + s * 7) & 16'hFFFF, 150, 10 + s * 5, 5, skew[s],
                  (s == 1) ? 3 : 0, streams[s]);
      end
      while (streams[0].size() + streams[1].size() + streams[2].size() + streams[3].size() != 0) begin
        evt_t burst[$];
        int n = $urandom_range(1, 6);
        repeat (n) begin
          int s = $urandom_range(0, 3);
          if (streams[s].size() == 0) s = (s + 1) % 4;
          if (streams[s].size() == 0) s = (s + 2) % 4;
          if (streams[s].size() == 0) s = (s + 3) % 4;
          if (streams[s].size() != 0) burst.push_back(streams[s].pop_front());
        end
        // back-to-back runs on one function come from picking it twice
        send_burst(burst);
        idle($urandom_range(0, 3));
      end
      idle(500);
    end
    for (int s = 0; s < 4; s++) begin
      drain(fns[s]);
      check_counters(fns[s]);
    end
  endtask

  task automatic test_back_to_back();
    evt_t burst[$];
    set_sel(80, 0, 0, 1, 40);
    set_rcv(40, 4, 1, 0, 0);
    // one function every cycle: hold, fill, duplicates and releases interleaved
    burst = {
      frame_end(80, 1, 1000),
      frame_end(80, 1, 1002),
      frame_end(80, 1, 1003),
      frame_end(80, 1, 1002),
      frame_end(80, 1, 1001),
      frame_end(80, 1, 1001),
      frame_end(80, 1, 1005),
      frame_end(80, 1, 1004),
      frame_end(80, 1, 1010),
      frame_end(80, 1, 1006),
      frame_end(80, 1, 1009),
      frame_end(80, 1, 1011)
    };
    send_burst(burst);
    idle(100);
    drain(40);
    check_counters(40);
  endtask

  // --------------------------------------------------------------------------
  // An overflow flush against the END at its target, at distances 1 to 9
  // --------------------------------------------------------------------------
  task automatic test_release_race();
    set_sel(94, 0, 0, 1, 44);
    for (int k = 1; k <= 9; k++) begin
      int base;
      base = 1000 + 20 * k;
      set_rcv(44, 4, 1, 0, 0);
      send(frame_end(94, 1, base));
      send(frame_end(94, 1, base + 3));
      // base + 5 gives up base + 1 and starts a flush to base + 2
      if (k == 1) begin
        send_burst({frame_end(94, 1, base + 5), frame_end(94, 1, base + 2)});
      end else begin
        send(frame_end(94, 1, base + 5));
        idle(k - 2);
        send(frame_end(94, 1, base + 2));
      end
      idle(40);
      send(frame_end(94, 1, base + 4));
      idle(40);
      check_counters(44);
      expect_reg(rcv_addr(44, R_LOST), k, "LOST after the overflow flushes");
    end
    drain(44);
  endtask

  // --------------------------------------------------------------------------
  // A release whose slot moves in flight
  // --------------------------------------------------------------------------
  // With history 4 and b + 1 missing, b + 5 starts a flush to b + 2 and
  // queues a release that reads slot b + 3 from the view. The late copy of
  // b + 2 parks below that slot and b + 6 lifts the target to b + 3, so the
  // release finds b + 2 in stage 5 and must abort. Both follow b + 5 by 1 to
  // 7 cycles, which also covers the orders in which the view sees them.
  task automatic test_release_abort();
    int aborts_before;
    int runs = 0;
    int lost_before;
    logic [31:0] rdata;
    evt_t list[$];
    set_sel(98, 0, 0, 1, 48);
    cfg_read(rcv_addr(48, R_LOST), rdata);
    lost_before   = rdata;
    aborts_before = abort_count;
    for (int late = 1; late <= 6; late++) begin
      for (int next = late + 1; next <= 7; next++) begin
        int b;
        b = (65530 + 16 * runs) & 16'hFFFF;
        set_rcv(48, 4, 1, 0, 0);
        send(frame_end(98, 1, b));
        send(frame_end(98, 1, b + 3));
        list = {frame_end(98, 1, b + 5), frame_end(98, 1, b + 2), frame_end(98, 1, b + 6)};
        send_at(list, {0, late, next});
        idle(40);
        expect_reg(rcv_addr(48, R_STATUS), 32'h0200_0000 | ((b + 6) & 16'hFFFF),
                   "b + 5 and b + 6 held");
        send(frame_end(98, 1, b + 4));
        idle(40);
        check_counters(48);
        runs++;
      end
    end
    // one number given up per run, b + 1
    expect_reg(rcv_addr(48, R_LOST), lost_before + runs, "LOST after the aborted releases");
    if (abort_count == aborts_before) fail("no release aborted in the sweep");
    $display("test_release_abort: %0d runs, %0d releases aborted", runs,
             abort_count - aborts_before);
    drain(48);
  endtask

  // --------------------------------------------------------------------------
  // A parking END and a release of another function at distances 1 to 9
  // --------------------------------------------------------------------------
  task automatic test_window_meet();
    set_sel(95, 0, 0, 1, 45);
    set_sel(96, 0, 0, 1, 46);
    for (int k = 1; k <= 9; k++) begin
      int f;
      int g;
      f = 2000 + 10 * k;
      g = 3000 + 10 * k;
      set_rcv(45, 8, 1, 0, 0);
      set_rcv(46, 8, 1, 0, 0);
      send(frame_end(96, 1, g));
      send(frame_end(96, 1, g + 2));
      send(frame_end(95, 1, f));
      idle(20);
      // g + 1 frees g + 2 for a release, f + 2 parks in the window
      if (k == 1) begin
        send_burst({frame_end(96, 1, g + 1), frame_end(95, 1, f + 2)});
      end else begin
        send(frame_end(96, 1, g + 1));
        idle(k - 2);
        send(frame_end(95, 1, f + 2));
      end
      idle(20);
      send(frame_end(95, 1, f + 1));
      idle(40);
      check_counters(45);
      check_counters(46);
    end
    drain(45);
    drain(46);
  endtask

  // --------------------------------------------------------------------------
  // Red frames are dropped before recovery and keep no reset timer running
  // --------------------------------------------------------------------------
  task automatic test_red_silence();
    int   irq_before;
    evt_t e;
    set_sel(97, 0, 0, 1, 47);
    set_rcv(47, 8, 0, 3, 0);
    send(frame_end(97, 1, 500));
    send(frame_end(97, 1, 501));
    irq_before = irq_count;
    for (int i = 0; i < 19; i++) begin
      e = frame_end(97, 1, 502 + i);
      e.drop = DROP_RED;
      send(e);
      idle(200);
    end
    if (irq_count != irq_before + 1)
      fail($sformatf("reset timeout under red frames: %0d pulses", irq_count - irq_before));
    rcv_of(47).reset();
    // TakeAny after the reset passes a number seen before
    send(frame_end(97, 1, 501));
    idle(20);
    check_counters(47);
    expect_reg(rcv_addr(47, R_RESETS), 2, "RESETS after RCV_CFG and one timeout");
    expect_reg(rcv_addr(47, R_PASSED), 3, "PASSED with the red frames left out");
  endtask

  // --------------------------------------------------------------------------
  // Events of one stream in consecutive cycles, expected values by hand
  // --------------------------------------------------------------------------
  task automatic burst_expect(input evt_t list[$], input evt_t wants[$]);
    foreach (list[i]) begin
      sent_s s;
      s.evt      = list[i];
      s.want_out = wants[i];
      s.check    = 1;
      if (i == 0) @(posedge clk);
      evt_valid <= 1'b1;
      evt       <= list[i];
      s.cycle = cycle + 1;
      sent.push_back(s);
      @(posedge clk);
    end
    evt_valid <= 1'b0;
    evt       <= '0;
  endtask

  function automatic evt_t numbered(input evt_t e, input int seq);
    evt_t w;
    w           = e;
    w.seq_valid = 1'b1;
    w.seq       = 16'(seq);
    return w;
  endfunction

  function automatic evt_t discarded(input evt_t e);
    evt_t w;
    w           = e;
    w.drop      = DROP_FRER;
    w.seq_valid = 1'b0;
    w.seq       = '0;
    return w;
  endfunction

  task automatic test_one_stream();
    evt_t list[$];
    evt_t wants[$];
    evt_t e;
    bit discard;
    int expect_discard[$];

    // both functions on one handle, the two copies of each number one cycle apart
    set_sel(90, 1, 52, 1, 42);
    set_rcv(42, 4, 0, 0, 0);
    set_gen(52, 100);
    expect_discard = {0, 1, -1, 0, -1, 0, 1};
    for (int i = 0; i < 7; i++) begin
      e = frame_end(90, 1, 7 + i / 2);
      e.port = PORT_W'(i % 2);
      list.push_back(e);
    end
    list[1].seq_in = 7;
    list[2].seq_in = 8;
    list[2].drop = DROP_RED;
    list[3].seq_in = 8;
    list[4].seq_in = 9;
    list[4].drop = DROP_NOROOM;
    list[5].seq_in = 9;
    list[6].seq_in = 8;
    wants = {
      numbered(list[0], 100),
      discarded(list[1]),
      list[2],
      numbered(list[3], 101),
      list[4],
      numbered(list[5], 102),
      discarded(list[6])
    };
    gen_ref[52] = 103;
    foreach (list[i]) begin
      if (expect_discard[i] < 0) continue;
      discard = rcv_of(42).frame(1, list[i].seq_in, list[i].frame);
      frame_fn[list[i].frame] = 42;
      if (discard != expect_discard[i]) fail($sformatf("reference disagrees on frame %0d", i));
    end
    burst_expect(list, wants);
    idle(20);

    // generation alone: a cut START and store-and-forward ENDs across the wrap
    set_sel(91, 1, 53, 0, 0);
    set_gen(53, 65534);
    list.delete();
    e = frame_end(91, 0, 0);
    e.kind = EVT_START;
    e.cut = 1;
    e.port = 3'd2;
    list.push_back(e);
    e = frame_end(91, 0, 0);
    e.port = 3'd3;
    list.push_back(e);
    e = list[0];
    e.kind = EVT_END;
    e.length = 11'd300;
    list.push_back(e);
    e = frame_end(91, 0, 0);
    e.port = 3'd4;
    list.push_back(e);
    wants = {
      numbered(list[0], 65534),
      numbered(list[1], 65535),
      numbered(list[2], 65534),
      numbered(list[3], 0)
    };
    gen_ref[53] = 1;
    cut_seq_valid[2] = 1;
    cut_seq[2] = 65534;
    burst_expect(list, wants);
    idle(10);
    expect_reg(A_GEN + 16'(4 * 53), 1, "GEN_SEQ 53 after the wrap");
    drain(42);
    check_counters(42);
  endtask

  // --------------------------------------------------------------------------
  // A register read held back by events in every cycle
  // --------------------------------------------------------------------------
  // The entry slot goes to events first, so the read enters behind the whole
  // burst and sees every frame of it.
  task automatic test_register_stall();
    logic   [31:0] rdata;
    longint        burst_end;
    longint        answered;
    evt_t          list      [$];
    set_sel(100, 0, 0, 1, 50);
    set_rcv(50, 8, 0, 0, 0);
    for (int n = 1; n <= 40; n++) list.push_back(frame_end(100, 1, 1000 + n));
    fork
      begin
        send_burst(list);
        burst_end = cycle;
      end
      begin
        idle(3);
        cfg_read(rcv_addr(50, R_STATUS), rdata);
        answered = cycle;
      end
    join
    if (rdata !== 32'(1040)) fail($sformatf("RCV_STATUS read during a burst: %h", rdata));
    if (answered <= burst_end) fail("register read answered inside a burst of events");
    idle(20);
    check_counters(50);
  endtask

  // --------------------------------------------------------------------------
  // Reset in mid-traffic, then an access in the first cycle after it
  // --------------------------------------------------------------------------
  // Three frames are held when 101 arrives in a burst, so the reset falls on
  // events in flight (early) or on the releases of 102 to 104 (late).
  task automatic test_reset_in_traffic(int reset_at);
    logic [31:0] rdata;
    evt_t        list  [$];
    set_sel(99, 1, 54, 1, 49);
    set_rcv(49, 8, 1, 0, 0);
    set_gen(54, 777);
    send(frame_end(99, 1, 100));
    send(frame_end(99, 1, 102));
    send(frame_end(99, 1, 103));
    send(frame_end(99, 1, 104));
    idle(20);
    list = {frame_end(99, 1, 101), frame_end(99, 1, 105), frame_end(99, 1, 106)};
    fork : in_traffic
      send_burst(list);
    join_none
    idle(reset_at);
    rst_n <= 1'b0;
    disable in_traffic;
    evt_valid <= 1'b0;
    evt       <= '0;
    idle(3);

    // the device forgets everything, and so does the testbench
    sent = {};
    sel_ref.delete();
    rcv_ref.delete();
    gen_ref.delete();
    frame_fn.delete();
    rst_n <= 1'b1;
    wait (init_done);
    cfg_read(A_SEL + 16'(4 * 99), rdata);
    if (rdata !== 0) fail("FRER_SEL after a reset in traffic");
    expect_reg(A_GEN + 16'(4 * 54), 0, "GEN_SEQ after a reset in traffic");
    expect_reg(rcv_addr(49, R_CFG), 32'h2, "RCV_CFG after a reset in traffic");
    expect_reg(rcv_addr(49, R_STATUS), 32'h1_0000, "RCV_STATUS after a reset in traffic");
    check_counters(49);
    idle(100);

    // the function starts over with TakeAny and releases in order again
    set_sel(99, 1, 54, 1, 49);
    set_rcv(49, 8, 1, 0, 0);
    set_gen(54, 5);
    send(frame_end(99, 1, 300));
    send(frame_end(99, 1, 302));
    send(frame_end(99, 1, 301));
    idle(40);
    check_counters(49);
    expect_reg(A_GEN + 16'(4 * 54), gen_ref[54], "GEN_SEQ after traffic");
    drain(49);
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    int seed;
    logic [31:0] rdata;
    // the simulator seed applies unless a plusarg names another
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_n = 1'b0;
    idle(5);
    @(posedge clk);
    rst_n <= 1'b1;
    fork
      begin
        wait (init_done);
      end
      begin
        idle(2100);
        $fatal(1, "initialization took more than 2,048 cycles");
      end
    join_any
    disable fork;
    // first cycle after initialization
    cfg_read(A_SEL, rdata);
    if (rdata !== 0) fail("FRER_SEL 0 after initialization");

    test_registers();
    test_sel_lookup();
    test_pass_through();
    test_generation();
    test_take_any();
    test_reset_timeout();
    test_short_reset();
    test_hold_timeout();
    test_reset_with_held();
    test_rogue();
    test_back_to_back();
    test_one_stream();
    test_release_race();
    test_release_abort();
    test_window_meet();
    test_red_silence();
    test_flush_race();
    test_register_stall();
    test_random(6);
    idle(50);

    test_reset_in_traffic(2);
    test_reset_in_traffic(11);

    $display("delivered %0d frames, %0d errors", delivered_count, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  end

endmodule
