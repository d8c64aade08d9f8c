// ============================================================================
// tb_edit.sv : unit testbench of the egress editor
// ============================================================================
module tb_edit;
  import rbt_pkg::*;

  parameter bit PREEMPT_EN = 1'b1;
  parameter int unsigned FRAMES_PER_CHANNEL = 40;
  parameter int unsigned WATCHDOG_CYCLES = 400_000;

  localparam int unsigned NUM_ACTIVE = PREEMPT_EN ? NUM_CHANNELS : NUM_PORTS;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic                                    clk;
  logic                                    rst_n;
  logic     [NUM_CHANNELS-1:0]             rd_valid;
  logic     [NUM_CHANNELS-1:0]             rd_ready;
  rd_word_t [NUM_CHANNELS-1:0]             rd_word;
  logic     [   NUM_PORTS-1:0]             txe_tvalid;
  logic     [   NUM_PORTS-1:0]             txe_tready;
  logic     [   NUM_PORTS-1:0][AXIS_W-1:0] txe_tdata;
  logic     [   NUM_PORTS-1:0][KEEP_W-1:0] txe_tkeep;
  logic     [   NUM_PORTS-1:0]             txe_tlast;
  logic     [   NUM_PORTS-1:0]             txe_tuser;
  logic     [   NUM_PORTS-1:0]             txp_tvalid;
  logic     [   NUM_PORTS-1:0]             txp_tready;
  logic     [   NUM_PORTS-1:0][AXIS_W-1:0] txp_tdata;
  logic     [   NUM_PORTS-1:0][KEEP_W-1:0] txp_tkeep;
  logic     [   NUM_PORTS-1:0]             txp_tlast;
  logic     [   NUM_PORTS-1:0]             txp_tuser;
  logic     [NUM_CHANNELS-1:0]             tx_done;
  logic     [   NUM_PORTS-1:0]             untag_en;
  logic     [   NUM_PORTS-1:0][ VID_W-1:0] untag_vid;
  logic                                    init_done;
  cfg_req_t                                cfg_req;
  cfg_rsp_t                                cfg_rsp;

  logic                                    rd_valid_tb[NUM_CHANNELS];
  rd_word_t                                rd_word_tb [NUM_CHANNELS];
  logic                                    tready_tb  [NUM_CHANNELS];

  initial clk = 1'b0;
  always #1 clk = !clk;

  always_comb begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      rd_valid[ch] = rd_valid_tb[ch];
      rd_word[ch]  = rd_word_tb[ch];
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      txe_tready[p] = tready_tb[p];
      txp_tready[p] = tready_tb[NUM_PORTS+p];
    end
  end

  rbt_edit #(
      .PREEMPT_EN(PREEMPT_EN)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_rd_valid  (rd_valid),
      .o_rd_ready  (rd_ready),
      .i_rd_word   (rd_word),
      .o_txe_tvalid(txe_tvalid),
      .i_txe_tready(txe_tready),
      .o_txe_tdata (txe_tdata),
      .o_txe_tkeep (txe_tkeep),
      .o_txe_tlast (txe_tlast),
      .o_txe_tuser (txe_tuser),
      .o_txp_tvalid(txp_tvalid),
      .i_txp_tready(txp_tready),
      .o_txp_tdata (txp_tdata),
      .o_txp_tkeep (txp_tkeep),
      .o_txp_tlast (txp_tlast),
      .o_txp_tuser (txp_tuser),
      .o_tx_done   (tx_done),
      .o_untag_en  (untag_en),
      .o_untag_vid (untag_vid),
      .o_init_done (init_done),
      .i_cfg_req   (cfg_req),
      .o_cfg_rsp   (cfg_rsp)
  );

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [AXIS_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic              user;
  } beat_t;

  class frame_c;
    byte unsigned stored[$];
    edit_desc_t   desc;
    bit           cut;
    bit           abort;
  endclass

  // egress port settings as the model knows them
  bit     [NUM_PORTS-1:0]       model_untag_en;
  bit     [NUM_PORTS-1:0][11:0] model_untag_vid;
  bit     [NUM_PORTS-1:0][23:0] model_pcp_map;

  frame_c                       frames_q        [NUM_CHANNELS] [$];
  beat_t                        expect_q        [NUM_CHANNELS] [$];
  longint                       exp_frames      [   NUM_PORTS];
  longint                       exp_octets      [   NUM_PORTS];
  longint                       exp_aborts      [   NUM_PORTS];
  int                           errors;
  longint                       cycle;

  // sent bytes of one copy, after tagging and padding
  function automatic void model_frame(int ch, frame_c f);
    byte unsigned       sent [$];
    int                 port;
    bit                 vlan;
    bit           [2:0] pcp;
    beat_t              beat;

    port = ch % NUM_PORTS;
    vlan = !(model_untag_en[port] && (f.desc.vid == model_untag_vid[port]));
    pcp  = model_pcp_map[port][3*f.desc.tclass+:3];
    for (int i = 0; i < 12; i++) sent.push_back(f.stored[i]);
    if (vlan) begin
      sent.push_back(8'h81);
      sent.push_back(8'h00);
      sent.push_back({pcp, f.desc.dei, f.desc.vid[11:8]});
      sent.push_back(f.desc.vid[7:0]);
    end
    if (f.desc.seq_valid) begin
      sent.push_back(8'hF1);
      sent.push_back(8'hC1);
      sent.push_back(8'h00);
      sent.push_back(8'h00);
      sent.push_back(f.desc.seq[15:8]);
      sent.push_back(f.desc.seq[7:0]);
    end
    for (int i = 12; i < f.stored.size(); i++) sent.push_back(f.stored[i]);
    while (sent.size() < 60) sent.push_back(8'h00);

    for (int i = 0; i < sent.size(); i += 8) begin
      beat = '0;
      for (int b = 0; b < 8 && i + b < sent.size(); b++) begin
        beat.data[8*b+:8] = sent[i+b];
        beat.keep[b]      = 1'b1;
      end
      beat.last = (i + 8 >= sent.size());
      beat.user = beat.last && f.abort;
      expect_q[ch].push_back(beat);
    end
    if (f.abort) begin
      exp_aborts[port]++;
    end else begin
      exp_frames[port]++;
      exp_octets[port] += sent.size();
    end
  endfunction

  function automatic frame_c random_frame();
    frame_c f;
    int     len;
    int     pick;

    f    = new();
    pick = $urandom_range(0, 99);
    if (pick < 35) len = $urandom_range(50, 72);
    else if (pick < 80) len = $urandom_range(73, 300);
    else len = $urandom_range(301, MAX_STORED_LEN);
    f.abort = ($urandom_range(0, 9) == 0);
    if (f.abort && $urandom_range(0, 3) == 0) begin
      len = $urandom_range(0, 1) ? $urandom_range(14, 16) : $urandom_range(17, 49);
    end
    for (int i = 0; i < len; i++) f.stored.push_back(8'($urandom));
    f.cut            = ($urandom_range(0, 3) == 0);
    f.desc           = '0;
    f.desc.length    = f.cut ? '0 : LEN_W'(len);
    f.desc.vid       = ($urandom_range(0, 2) == 0) ? 12'($urandom_range(1, 3)) : 12'($urandom);
    f.desc.pcp       = 3'($urandom);
    f.desc.dei       = 1'($urandom);
    f.desc.tclass    = 3'($urandom);
    f.desc.seq_valid = 1'($urandom);
    f.desc.seq       = 16'($urandom);
    return f;
  endfunction

  // --------------------------------------------------------------------------
  // Readers
  // --------------------------------------------------------------------------
  int unsigned reader_prob;  // percent chance to offer a word early
  int unsigned reader_pace;  // a word is due every reader_pace cycles
  int unsigned mac_prob;  // percent chance of tready
  int unsigned mac_spacing;  // least cycles between accepted beats
  bit readers_idle[NUM_CHANNELS];
  int unsigned mac_prob_list[3] = '{100, 50, 15};

  // A cut-through reader keeps a lead of about 21 cycles, so its first
  // words are due at once.
  localparam int unsigned CUT_LEAD_WORDS = 3;

  function automatic longint word_due(longint t0, int idx, bit cut);
    int paced;
    paced = cut ? ((idx > CUT_LEAD_WORDS) ? idx - CUT_LEAD_WORDS : 0) : idx;
    return t0 + longint'(reader_pace) * paced;
  endfunction

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_reader
    frame_c f;
    int     word_idx;
    int     num_words;
    longint t0;

    always @(posedge clk) begin
      if (!rst_n) begin
        rd_valid_tb[ch] <= 1'b0;
        rd_word_tb[ch]  <= '0;
        f                = null;
        readers_idle[ch] = 1'b1;
      end else begin
        if (rd_valid_tb[ch] && rd_ready[ch]) begin
          word_idx++;
          if (word_idx == num_words) f = null;
        end
        if (f == null && frames_q[ch].size() != 0 && $urandom_range(0, 3) == 0) begin
          f         = frames_q[ch].pop_front();
          word_idx  = 0;
          num_words = (f.stored.size() + 15) / 16;
          t0        = cycle;
        end
        readers_idle[ch] = (f == null) && (frames_q[ch].size() == 0);
        if (rd_valid_tb[ch] && !rd_ready[ch]) begin
          // hold the offered word
        end else if (f != null && (($urandom_range(
                0, 99
            ) < reader_prob) || (cycle >= word_due(
                t0, word_idx, f.cut
            )))) begin
          rd_word_t w;
          w       = '0;
          w.first = (word_idx == 0);
          w.last  = (word_idx == num_words - 1);
          for (int b = 0; b < 16; b++) begin
            if (16 * word_idx + b < f.stored.size()) begin
              w.data[8*b+:8] = f.stored[16*word_idx+b];
            end else begin
              w.data[8*b+:8] = 8'($urandom);
            end
          end
          w.bytes = w.last ? WBYTES_W'(f.stored.size() - 16 * word_idx) : WBYTES_W'(16);
          w.abort = w.last && f.abort;
          // the descriptor only counts on the first word
          w.desc  = w.first ? f.desc : edit_desc_t'({$urandom, $urandom});
          rd_valid_tb[ch] <= 1'b1;
          rd_word_tb[ch]  <= w;
        end else begin
          rd_valid_tb[ch] <= 1'b0;
          rd_word_tb[ch] <= rd_word_t'({
            $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
          });
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // MAC models and checks
  // --------------------------------------------------------------------------
  // bytes past tkeep are not compared
  function automatic logic [AXIS_W-1:0] byte_mask(logic [KEEP_W-1:0] keep);
    for (int b = 0; b < KEEP_W; b++) byte_mask[8*b+:8] = {8{keep[b]}};
  endfunction

  longint beats_seen[NUM_CHANNELS];
  longint done_seen [NUM_CHANNELS];
  longint lasts_seen[NUM_CHANNELS];
  longint good_seen [NUM_CHANNELS];

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_mac
    logic                tvalid;
    logic   [AXIS_W-1:0] tdata;
    logic   [KEEP_W-1:0] tkeep;
    logic                tlast;
    logic                tuser;
    bit                  in_frame;
    bit                  last_taken;
    bit                  reset_clocked;
    longint              last_beat_cycle;

    if (ch < NUM_PORTS) begin : g_e
      assign tvalid = txe_tvalid[ch];
      assign tdata  = txe_tdata[ch];
      assign tkeep  = txe_tkeep[ch];
      assign tlast  = txe_tlast[ch];
      assign tuser  = txe_tuser[ch];
    end else begin : g_p
      assign tvalid = txp_tvalid[ch-NUM_PORTS];
      assign tdata  = txp_tdata[ch-NUM_PORTS];
      assign tkeep  = txp_tkeep[ch-NUM_PORTS];
      assign tlast  = txp_tlast[ch-NUM_PORTS];
      assign tuser  = txp_tuser[ch-NUM_PORTS];
    end

    always @(posedge clk) begin
      if (!rst_n) begin
        tready_tb[ch] <= 1'b0;
        // A frame taken just before reset still reports its end. The first
        // reset cycle of the run shows the initial state, which is random
        // under Verilator, so it is not counted.
        if (tx_done[ch] && reset_clocked) done_seen[ch]++;
        reset_clocked = 1'b1;
        in_frame   = 1'b0;
        last_taken = 1'b0;
        if (tvalid) begin
          $error("channel %0d: tvalid during reset", ch);
          errors++;
        end
      end else begin
        if (tx_done[ch] != last_taken) begin
          $error("channel %0d: done %0b but last beat taken %0b", ch, tx_done[ch], last_taken);
          errors++;
        end
        if (tx_done[ch]) done_seen[ch]++;
        last_taken = 1'b0;
        if (in_frame && !tvalid) begin
          $error("channel %0d: tvalid dropped inside a frame", ch);
          errors++;
        end
        if (tvalid && tready_tb[ch]) begin
          beat_t exp;
          beats_seen[ch]++;
          last_beat_cycle = cycle;
          if (expect_q[ch].size() == 0) begin
            $error("channel %0d: unexpected beat %h", ch, tdata);
            errors++;
          end else begin
            exp = expect_q[ch].pop_front();
            if (tkeep !== exp.keep || tlast !== exp.last || tuser !== exp.user
                || (tdata & byte_mask(
                    tkeep
                )) !== exp.data) begin
              $error(
                  "channel %0d beat %0d: got %h keep %h last %0b user %0b, expected %h keep %h last %0b user %0b",
                  ch, beats_seen[ch], tdata, tkeep, tlast, tuser, exp.data, exp.keep, exp.last,
                  exp.user);
              errors++;
            end
          end
          in_frame   = !tlast;
          last_taken = tlast;
          if (tlast) lasts_seen[ch]++;
          if (tlast && !tuser) good_seen[ch]++;
        end
        tready_tb[ch] <= ($urandom_range(
            0, 99
        ) < mac_prob) && (cycle + 1 >= last_beat_cycle + longint'(mac_spacing));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Register access
  // --------------------------------------------------------------------------
  // A request goes out one edge after the call, or with at_once in the
  // current cycle. Only a call straight after reset may use at_once, because
  // not every simulator keeps a clear and a new request of one step in order.
  task automatic cfg_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err, input bit at_once = 1'b0);
    if (!at_once) @(posedge clk);
    cfg_req <= '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
    forever begin
      @(posedge clk);
      if (cfg_rsp.ready) begin
        rdata = cfg_rsp.rdata;
        err   = cfg_rsp.err;
        break;
      end
    end
    cfg_req <= '0;
  endtask

  task automatic cfg_write(input logic [15:0] addr, input logic [31:0] wdata, input bit exp_err);
    logic [31:0] rdata;
    bit          err;
    cfg_access(1'b1, addr, wdata, rdata, err);
    if (err !== exp_err) begin
      $error("write %h: err %0b, expected %0b", addr, err, exp_err);
      errors++;
    end
  endtask

  task automatic cfg_check(input logic [15:0] addr, input logic [31:0] exp_data, input bit exp_err,
                           input bit at_once = 1'b0);
    logic [31:0] rdata;
    bit          err;
    cfg_access(1'b0, addr, 32'h0, rdata, err, at_once);
    if (err !== exp_err || (!exp_err && rdata !== exp_data)) begin
      $error("read %h: %h err %0b, expected %h err %0b", addr, rdata, err, exp_data, exp_err);
      errors++;
    end
  endtask

  task automatic cfg_read64(input logic [15:0] addr, output longint value);
    logic [31:0] lo;
    logic [31:0] hi;
    bit          err;
    cfg_access(1'b0, addr, 32'h0, lo, err);
    if (err) begin
      $error("read %h answered SLVERR", addr);
      errors++;
    end
    cfg_access(1'b0, addr + 16'h4, 32'h0, hi, err);
    value = {hi, lo};
  endtask

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------
  task automatic configure_ports();
    for (int p = 0; p < NUM_PORTS; p++) begin
      model_untag_en[p]  = 1'($urandom);
      model_untag_vid[p] = 12'($urandom_range(1, 3));
      model_pcp_map[p]   = 24'($urandom);
      cfg_write(16'(p * 'h40), {15'd0, model_untag_en[p], 4'd0, model_untag_vid[p]}, 1'b0);
      cfg_write(16'(p * 'h40 + 'h4), {8'hA5, model_pcp_map[p]}, 1'b0);
    end
  endtask

  task automatic load_frames(int count);
    for (int ch = 0; ch < NUM_ACTIVE; ch++) begin
      for (int i = 0; i < count; i++) begin
        frame_c f;
        f = random_frame();
        model_frame(ch, f);
        frames_q[ch].push_back(f);
      end
    end
  endtask

  task automatic drain(string name);
    longint start;
    bit     busy;
    start = cycle;
    do begin
      @(posedge clk);
      busy = 1'b0;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (expect_q[ch].size() != 0 || !readers_idle[ch]) busy = 1'b1;
      end
      if (cycle - start > WATCHDOG_CYCLES) begin
        $fatal(1, "%s: traffic did not drain", name);
      end
    end while (busy);
    repeat (10) @(posedge clk);
    $display("%s: drained after %0d cycles", name, cycle - start);
  endtask

  task automatic check_counters();
    longint value;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg_read64(16'(p * 'h40 + 'h08), value);
      if (value != exp_frames[p]) begin
        $error("port %0d TX_FRAMES %0d, expected %0d", p, value, exp_frames[p]);
        errors++;
      end
      cfg_read64(16'(p * 'h40 + 'h10), value);
      if (value != exp_octets[p]) begin
        $error("port %0d TX_OCTETS %0d, expected %0d", p, value, exp_octets[p]);
        errors++;
      end
      cfg_check(16'(p * 'h40 + 'h18), 32'(exp_aborts[p]), 1'b0);
    end
  endtask

  task automatic clear_model();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      frames_q[ch].delete();
      expect_q[ch].delete();
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      exp_frames[p]      = 0;
      exp_octets[p]      = 0;
      exp_aborts[p]      = 0;
      model_untag_en[p]  = 1'b1;
      model_untag_vid[p] = 12'd1;
      model_pcp_map[p]   = 24'hFAC688;
    end
  endtask

  task automatic reset_dut(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 20 * WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
  end

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  initial begin
    logic [31:0] rdata;
    bit          err;

    errors  = 0;
    cycle   = 0;
    cfg_req = '0;
    clear_model();
    reset_dut(4);

    // access in the first cycle after reset
    cfg_check(16'h0000, 32'h0001_0001, 1'b0, 1'b1);
    if (!init_done) begin
      $error("init_done low after reset");
      errors++;
    end

    // reset values and access types
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [15:0] base;
      base = 16'(p * 'h40);
      cfg_check(base + 16'h00, 32'h0001_0001, 1'b0);
      cfg_check(base + 16'h04, 32'h00FA_C688, 1'b0);
      for (int r = 'h08; r <= 'h18; r += 4) cfg_check(base + 16'(r), 32'h0, 1'b0);
      for (int r = 'h08; r <= 'h18; r += 4) cfg_write(base + 16'(r), 32'hFFFF_FFFF, 1'b1);
      for (int r = 'h1C; r < 'h40; r += 4) begin
        cfg_check(base + 16'(r), 32'h0, 1'b1);
        cfg_write(base + 16'(r), 32'h0, 1'b1);
      end
      if (untag_en[p] !== 1'b1 || untag_vid[p] !== 12'd1) begin
        $error("port %0d untag outputs %0b %h after reset", p, untag_en[p], untag_vid[p]);
        errors++;
      end
    end
    cfg_check(16'h0200, 32'h0, 1'b1);
    cfg_check(16'h8000, 32'h0, 1'b1);
    cfg_check(16'h0002, 32'h0, 1'b1);
    cfg_write(16'h0040, 32'hFFFF_FFFF, 1'b0);
    cfg_check(16'h0040, 32'h0001_0FFF, 1'b0);
    if (untag_vid[1] !== 12'hFFF || untag_en[1] !== 1'b1) begin
      $error("port 1 untag outputs not updated");
      errors++;
    end
    cfg_write(16'h0044, 32'hFFFF_FFFF, 1'b0);
    cfg_check(16'h0044, 32'h00FF_FFFF, 1'b0);
    cfg_write(16'h01C0, 32'h0000_0123, 1'b0);
    cfg_check(16'h01C0, 32'h0000_0123, 1'b0);

    // random traffic with random backpressure
    reader_prob = 70;
    reader_pace = 2;
    mac_spacing = 1;
    foreach (mac_prob_list[i]) begin
      mac_prob = mac_prob_list[i];
      configure_ports();
      load_frames(FRAMES_PER_CHANNEL);
      drain($sformatf("backpressure %0d%%", mac_prob));
    end
    check_counters();

    // paced at 10 Gb/s: a beat every 3 cycles, the reader just at rate
    mac_prob    = 100;
    mac_spacing = 3;
    reader_prob = 0;
    reader_pace = 6;
    configure_ports();
    load_frames(FRAMES_PER_CHANNEL / 2);
    drain("paced");
    check_counters();

    // carry into the high words
    force_counter_carry();
    check_frames_latch();

    // reset in mid-traffic, then an access in the first cycle after it
    mac_prob    = 60;
    mac_spacing = 1;
    reader_prob = 70;
    reader_pace = 2;
    configure_ports();
    load_frames(FRAMES_PER_CHANNEL);
    repeat ($urandom_range(300, 900)) @(posedge clk);
    reset_dut(3);
    clear_model();
    cfg_check(16'h0000, 32'h0001_0001, 1'b0, 1'b1);
    check_counters();
    load_frames(FRAMES_PER_CHANNEL / 2);
    drain("after reset");
    check_counters();

    if (!PREEMPT_EN) begin
      if (beats_seen[NUM_PORTS] != 0) begin
        $error("preemptable channel carried beats without preemption");
        errors++;
      end
    end

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (done_seen[ch] != lasts_seen[ch]) begin
        $error("channel %0d: %0d done pulses for %0d frames", ch, done_seen[ch], lasts_seen[ch]);
        errors++;
      end
    end

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

  // Counters are preset close to a carry, since real traffic would need
  // minutes to reach one.
  task automatic force_counter_carry();
    longint        value;
    logic   [31:0] low;
    bit            err;
    longint        release_cycle;
    @(negedge clk);
    force dut.g_stats[0].u_frames.low_r = 32'hFFFF_FFFF;
    force dut.g_stats[0].u_octets.low_r = 32'hFFFF_FFF0;
    release dut.g_stats[0].u_frames.low_r;
    release dut.g_stats[0].u_octets.low_r;
    exp_frames[0] = 64'h0000_0000_FFFF_FFFF;
    exp_octets[0] = 64'h0000_0000_FFFF_FFF0;
    frames_q[0].push_back(random_frame());
    frames_q[0][0].abort = 1'b0;
    model_frame(0, frames_q[0][0]);
    drain("carry");
    cfg_read64(16'h0008, value);
    if (value != exp_frames[0] || value[63:32] != 1) begin
      $error("frame counter carry: %h, expected %h", value, exp_frames[0]);
      errors++;
    end
    cfg_read64(16'h0010, value);
    if (value != exp_octets[0] || value[63:32] != 1) begin
      $error("octet counter carry: %h, expected %h", value, exp_octets[0]);
      errors++;
    end

    // A low word read waits while its carry is in flight. The carry is held
    // for seven rising edges, from the force to the first edge after release.
    @(negedge clk);
    force dut.g_stats[0].u_frames.carry_r = 1'b1;
    fork
      begin
        @(posedge clk);
        cfg_access(1'b0, 16'h0008, 32'h0, low, err);
      end
      begin
        repeat (6) @(negedge clk);
        release dut.g_stats[0].u_frames.carry_r;
        release_cycle = cycle;
      end
    join
    if (cycle <= release_cycle || err || low != exp_frames[0][31:0]) begin
      $error("TX_FRAMES_LO read during a carry: %h err %0b at cycle %0d, carry until %0d", low,
             err, cycle, release_cycle);
      errors++;
    end
    exp_frames[0] += 64'h7_0000_0000;
    cfg_check(16'h000C, 32'(exp_frames[0] >> 32), 1'b0);
  endtask

  // --------------------------------------------------------------------------
  // TX_FRAMES high word latch
  // --------------------------------------------------------------------------
  function automatic longint good_frames(int port);
    return good_seen[port] + (PREEMPT_EN ? good_seen[NUM_PORTS+port] : 0);
  endfunction

  task automatic send_good_frame(int ch);
    frame_c f;
    f       = random_frame();
    f.abort = 1'b0;
    model_frame(ch, f);
    frames_q[ch].push_back(f);
  endtask

  task automatic check_frames_latch();
    localparam int unsigned LATCH_PORT = 2;
    localparam int unsigned MOVING_PORT = 1;
    localparam int unsigned MOVING_FRAMES = 60;
    localparam logic [31:0] MOVING_START = 32'hFFFF_FFFF - 32'd24;
    logic   [15:0] base;
    logic   [31:0] high;
    longint        value;
    longint        origin;
    longint        seen_origin;
    longint        lower;
    longint        upper;
    int            pairs;
    int            wrapped;
    bit            busy;

    // High word read before its low word, with the counter idle
    base = 16'(LATCH_PORT * 'h40);
    cfg_check(base + 16'h0C, 32'(exp_frames[LATCH_PORT] >> 32), 1'b0);

    // Low word latched, then the counter carries before the high word is read
    @(negedge clk);
    force dut.g_stats[LATCH_PORT].u_frames.low_r = 32'hFFFF_FFFF;
    release dut.g_stats[LATCH_PORT].u_frames.low_r;
    exp_frames[LATCH_PORT] = {exp_frames[LATCH_PORT][63:32], 32'hFFFF_FFFF};
    cfg_check(base + 16'h08, 32'hFFFF_FFFF, 1'b0);
    send_good_frame(LATCH_PORT);
    drain("carry after a low read");
    cfg_check(base + 16'h0C, 32'(exp_frames[LATCH_PORT] >> 32) - 32'd1, 1'b0);
    cfg_read64(base + 16'h08, value);
    if (value != exp_frames[LATCH_PORT]) begin
      $error("TX_FRAMES after the carry: %h, expected %h", value, exp_frames[LATCH_PORT]);
      errors++;
    end

    // Pairs read while the counter moves across a carry. Each pair must fall
    // between the good frames seen before the low read and after the high read.
    base = 16'(MOVING_PORT * 'h40);
    @(negedge clk);
    force dut.g_stats[MOVING_PORT].u_frames.low_r = MOVING_START;
    release dut.g_stats[MOVING_PORT].u_frames.low_r;
    origin = {exp_frames[MOVING_PORT][63:32], MOVING_START};
    exp_frames[MOVING_PORT] = origin;
    seen_origin = good_frames(MOVING_PORT);
    for (int i = 0; i < MOVING_FRAMES; i++) begin
      send_good_frame(PREEMPT_EN ? MOVING_PORT + NUM_PORTS * (i % 2) : MOVING_PORT);
    end
    pairs   = 0;
    wrapped = 0;
    do begin
      lower = origin + good_frames(MOVING_PORT) - seen_origin;
      cfg_read64(base + 16'h08, value);
      upper = origin + good_frames(MOVING_PORT) - seen_origin;
      pairs++;
      if (value[63:32] != origin[63:32]) wrapped++;
      if (value < lower || value > upper) begin
        $error("TX_FRAMES read while counting: %h, expected %h to %h", value, lower, upper);
        errors++;
      end
      busy = !readers_idle[MOVING_PORT] || !readers_idle[MOVING_PORT+NUM_PORTS]
          || (expect_q[MOVING_PORT].size() != 0) || (expect_q[MOVING_PORT+NUM_PORTS].size() != 0);
    end while (busy);
    drain("counting across a carry");
    $display("TX_FRAMES latch: %0d pairs read while counting, %0d past the carry", pairs, wrapped);
    if (wrapped == 0) begin
      $error("no TX_FRAMES pair was read past the carry");
      errors++;
    end
    cfg_read64(base + 16'h08, value);
    if (value != exp_frames[MOVING_PORT]) begin
      $error("TX_FRAMES after counting: %h, expected %h", value, exp_frames[MOVING_PORT]);
      errors++;
    end
  endtask

endmodule
