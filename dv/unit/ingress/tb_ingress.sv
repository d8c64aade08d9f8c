// ============================================================================
// tb_ingress.sv : ingress parser and stream table testbench
// ============================================================================
`timescale 1ns / 1ps

module tb_ingress;
  import rbt_pkg::*;

  // --------------------------------------------------------------------------
  // Constants of the specification
  // --------------------------------------------------------------------------
  localparam int HALF = 5;
  localparam int INIT_LIMIT = 2048;
  localparam int CFG_TIMEOUT = 20000;
  localparam int KEYS_PER_BANK = 1024;
  localparam int STASH_SIZE = 16;
  localparam int WAYS = 4;
  localparam int BUCKETS = 256;

  localparam logic [15:0] A_PORT_CFG = 16'h0000;
  localparam logic [15:0] A_PCP_MAP = 16'h0004;
  localparam logic [15:0] A_FRAMES_LO = 16'h0008;
  localparam logic [15:0] A_FRAMES_HI = 16'h000C;
  localparam logic [15:0] A_OCTETS_LO = 16'h0010;
  localparam logic [15:0] A_OCTETS_HI = 16'h0014;
  localparam logic [15:0] A_ERR_FCS = 16'h0018;
  localparam logic [15:0] A_ERR_RUNT = 16'h001C;
  localparam logic [15:0] A_ERR_OVER = 16'h0020;
  localparam logic [15:0] A_ERR_KEEP = 16'h0024;
  localparam logic [15:0] A_KEY_LO = 16'h1000;
  localparam logic [15:0] A_KEY_HI = 16'h1004;
  localparam logic [15:0] A_ENTRY = 16'h1008;
  localparam logic [15:0] A_CMD = 16'h100C;
  localparam logic [15:0] A_STATUS = 16'h1010;
  localparam logic [15:0] A_COUNT = 16'h1014;

  localparam int C_INSERT = 1, C_DELETE = 2, C_READ_SHADOW = 3, C_READ_ACTIVE = 4, C_FLIP = 5;
  localparam int R_OK = 0, R_FULL = 1, R_NOT_FOUND = 2, R_REFUSED = 3;

  // Receive error kinds, counted once each in this order of precedence
  localparam int E_NONE = 0, E_KEEP = 1, E_FCS = 2, E_RUNT = 3, E_OVER = 4;

  // Malformed tkeep variants driven by the testbench
  localparam int K_OK = 0, K_HOLE = 1, K_ZERO_LAST = 2, K_GAP_LAST = 3;

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  logic                                      clk = 1'b0;
  logic                                      rst_n;
  logic     [NUM_PORTS-1:0]                  rx_tvalid;
  logic     [NUM_PORTS-1:0]                  rx_tready;
  logic     [NUM_PORTS-1:0][     AXIS_W-1:0] rx_tdata;
  logic     [NUM_PORTS-1:0][     KEEP_W-1:0] rx_tkeep;
  logic     [NUM_PORTS-1:0]                  rx_tlast;
  logic     [NUM_PORTS-1:0]                  rx_tuser;
  logic                                      init_done;
  logic     [NUM_PORTS-1:0]                  wr_valid;
  logic     [NUM_PORTS-1:0]                  wr_ready;
  wr_word_t [NUM_PORTS-1:0]                  wr_word;
  logic                                      evt_valid;
  evt_t                                      evt;
  logic     [NUM_PORTS-1:0][NUM_CLASSES-1:0] express_map;
  logic                                      flip;
  logic                                      flip_pending;
  logic                                      table_restore;
  logic                                      table_busy;
  cfg_req_t                                  cfg_req;
  cfg_rsp_t                                  cfg_rsp;
  logic                                      irq_table;

  always #HALF clk = !clk;

  rbt_ingress u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_rx_tvalid   (rx_tvalid),
      .o_rx_tready   (rx_tready),
      .i_rx_tdata    (rx_tdata),
      .i_rx_tkeep    (rx_tkeep),
      .i_rx_tlast    (rx_tlast),
      .i_rx_tuser    (rx_tuser),
      .i_init_done   (init_done),
      .o_init_done   (init_done),
      .o_wr_valid    (wr_valid),
      .i_wr_ready    (wr_ready),
      .o_wr_word     (wr_word),
      .o_evt_valid   (evt_valid),
      .o_evt         (evt),
      .i_express_map (express_map),
      .i_flip        (flip),
      .i_flip_pending(flip_pending),
      .i_table_restore(table_restore),
      .o_table_busy  (table_busy),
      .i_cfg_req     (cfg_req),
      .o_cfg_rsp     (cfg_rsp),
      .o_irq_table   (irq_table)
  );

  // --------------------------------------------------------------------------
  // Bookkeeping
  // --------------------------------------------------------------------------
  int errors = 0;
  int checked_words = 0;
  int checked_events = 0;
  int irq_count = 0;

  function automatic void fail(string msg);
    errors++;
    $error("%0t %s", $time, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  always @(posedge clk) if (rst_n && irq_table) irq_count++;

  // --------------------------------------------------------------------------
  // Reference stream table: keys as {kind, mac, vid}, value {handle, mask}
  // --------------------------------------------------------------------------
  typedef logic [60:0] key_t;
  typedef logic [17:0] info_t;

  info_t model_bank[2][key_t];
  int    model_active;

  // Bucket occupancy of each bank, by an independent serial CRC
  int    occ[2][2][BUCKETS];
  int    stash_used[2];
  bit    in_stash[2][key_t];
  int    key_sub[2][key_t];

  function automatic logic [7:0] serial_crc(key_t key, logic [7:0] poly);
    logic [7:0] state = 8'h00;
    for (int i = 60; i >= 0; i--) begin
      logic fb = state[7] ^ key[i];
      state = {state[6:0], 1'b0};
      if (fb) state ^= poly;
    end
    return state;
  endfunction

  function automatic logic [7:0] h0(key_t key);
    return serial_crc(key, 8'h07);
  endfunction

  function automatic logic [7:0] h1(key_t key);
    return serial_crc(key, 8'h1D);
  endfunction

  function automatic key_t make_key(bit kind, logic [47:0] mac, logic [11:0] vid);
    return {kind, mac, vid};
  endfunction

  function automatic void model_reset();
    model_bank[0].delete();
    model_bank[1].delete();
    model_active = 0;
    for (int b = 0; b < 2; b++) begin
      stash_used[b] = 0;
      in_stash[b].delete();
      key_sub[b].delete();
      for (int s = 0; s < 2; s++) for (int i = 0; i < BUCKETS; i++) occ[b][s][i] = 0;
    end
  endfunction

  // Expected result of INSERT in the shadow bank
  function automatic int model_insert(key_t key, info_t info);
    int b = 1 - model_active;
    int o0, o1;
    if (model_bank[b].exists(key)) begin
      model_bank[b][key] = info;
      return R_OK;
    end
    if (model_bank[b].num() >= KEYS_PER_BANK) return R_FULL;
    o0 = occ[b][0][h0(key)];
    o1 = occ[b][1][h1(key)];
    if (o0 < WAYS || o1 < WAYS) begin
      if (o1 < o0) begin
        occ[b][1][h1(key)]++;
        key_sub[b][key] = 1;
      end else begin
        occ[b][0][h0(key)]++;
        key_sub[b][key] = 0;
      end
    end else if (stash_used[b] < STASH_SIZE) begin
      stash_used[b]++;
      in_stash[b][key] = 1;
    end else begin
      return R_FULL;
    end
    model_bank[b][key] = info;
    return R_OK;
  endfunction

  function automatic int model_delete(key_t key);
    int b = 1 - model_active;
    if (!model_bank[b].exists(key)) return R_NOT_FOUND;
    model_bank[b].delete(key);
    if (in_stash[b].exists(key)) begin
      in_stash[b].delete(key);
      stash_used[b]--;
    end else if (key_sub[b][key] == 0) begin
      occ[b][0][h0(key)]--;
    end else begin
      occ[b][1][h1(key)]--;
    end
    key_sub[b].delete(key);
    return R_OK;
  endfunction

  function automatic void model_restore();
    int shadow = 1 - model_active;
    model_bank[shadow] = model_bank[model_active];
    occ[shadow] = occ[model_active];
    stash_used[shadow] = stash_used[model_active];
    in_stash[shadow] = in_stash[model_active];
    key_sub[shadow] = key_sub[model_active];
  endfunction

  function automatic void model_flip();
    int old = model_active;
    model_active = 1 - model_active;
    model_bank[old] = model_bank[model_active];
    occ[old] = occ[model_active];
    stash_used[old] = stash_used[model_active];
    in_stash[old] = in_stash[model_active];
    key_sub[old] = key_sub[model_active];
  endfunction

  // --------------------------------------------------------------------------
  // Register access
  // --------------------------------------------------------------------------
  task automatic cfg_access(bit write, logic [15:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    int waited = 0;
    @(negedge clk);
    cfg_req.valid = 1'b1;
    cfg_req.write = write;
    cfg_req.addr  = addr;
    cfg_req.wdata = wdata;
    #1;
    while (!cfg_rsp.ready) begin
      @(negedge clk);
      #1;
      waited++;
      if (waited > CFG_TIMEOUT) $fatal(1, "register access to %h never answered", addr);
    end
    rdata = cfg_rsp.rdata;
    err   = cfg_rsp.err;
    @(negedge clk);
    cfg_req = '0;
  endtask

  task automatic cfg_write(logic [15:0] addr, logic [31:0] data, bit expect_err = 0);
    logic [31:0] unused;
    bit err;
    cfg_access(1, addr, data, unused, err);
    if (err != expect_err)
      fail($sformatf("write %h: err %0d, expected %0d", addr, err, expect_err));
  endtask

  task automatic cfg_read(logic [15:0] addr, output logic [31:0] data, input bit expect_err = 0);
    bit err;
    cfg_access(0, addr, 0, data, err);
    if (err != expect_err) fail($sformatf("read %h: err %0d, expected %0d", addr, err, expect_err));
  endtask

  task automatic check_reg(logic [15:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    cfg_read(addr, data);
    if (data !== expected)
      fail($sformatf("%s at %h: read %h, expected %h", what, addr, data, expected));
  endtask

  task automatic set_key(key_t key);
    cfg_write(A_KEY_LO, key[43:12]);
    cfg_write(A_KEY_HI, {key[60], 3'b000, key[11:0], key[59:44]});
  endtask

  // Issues a command and checks its result against the reference
  task automatic table_cmd(int code, key_t key, info_t info, int expected,
                           output logic [31:0] entry);
    logic [31:0] status;
    set_key(key);
    cfg_write(A_ENTRY, {8'h00, info[7:0], 6'h00, info[17:8]});
    cfg_write(A_CMD, code, expected == R_REFUSED);
    cfg_read(A_STATUS, status);
    if (status[7:4] != expected[3:0]) begin
      fail($sformatf(
           "command %0d key %h: result %0d, expected %0d", code, key, status[7:4], expected));
    end
    cfg_read(A_ENTRY, entry);
  endtask

  task automatic insert(key_t key, info_t info);
    logic [31:0] entry;
    int expected = model_insert(key, info);
    table_cmd(C_INSERT, key, info, expected, entry);
  endtask

  task automatic delete_key(key_t key);
    logic [31:0] entry;
    int expected = model_delete(key);
    table_cmd(C_DELETE, key, 0, expected, entry);
  endtask

  task automatic read_key(key_t key, bit active);
    logic [31:0] entry;
    int b = active ? model_active : 1 - model_active;
    bit found = model_bank[b].exists(key);
    // ENTRY is preset to a marker that a miss must leave in place
    table_cmd(active ? C_READ_ACTIVE : C_READ_SHADOW, key, 18'h3_0F0F, found ? R_OK : R_NOT_FOUND,
              entry);
    if (found && entry !== {8'h00, model_bank[b][key][7:0], 6'h00, model_bank[b][key][17:8]}) begin
      fail($sformatf("read key %h: entry %h", key, entry));
    end
    if (!found && entry !== 32'h000F_030F) begin
      fail($sformatf("read of missing key %h changed entry to %h", key, entry));
    end
  endtask

  task automatic flip_cmd();
    logic [31:0] entry;
    table_cmd(C_FLIP, 0, 0, R_OK, entry);
    model_flip();
  endtask

  task automatic check_count();
    logic [31:0] count;
    cfg_read(A_COUNT, count);
    if (count[10:0] != model_bank[model_active].num() || count[26:16] != model_bank[1-model_active].num()) begin
      fail($sformatf(
           "COUNT %h, expected active %0d shadow %0d",
           count,
           model_bank[model_active].num(),
           model_bank[1-model_active].num()
           ));
    end
  endtask

  task automatic wait_table_idle();
    logic [31:0] status;
    do cfg_read(A_STATUS, status); while (status[0]);
  endtask

  // --------------------------------------------------------------------------
  // Port settings mirrored for the reference
  // --------------------------------------------------------------------------
  logic [11:0] def_vid [NUM_PORTS];
  logic [ 2:0] def_pcp [NUM_PORTS];
  logic [ 7:0] def_mask[NUM_PORTS];
  logic [ 2:0] pcp_cls [NUM_PORTS] [8];

  task automatic set_port(int p, logic [11:0] vid, logic [2:0] pcp, logic [7:0] mask,
                          logic [23:0] map);
    def_vid[p]  = vid;
    def_pcp[p]  = pcp;
    def_mask[p] = mask;
    for (int n = 0; n < 8; n++) pcp_cls[p][n] = map[3*n+:3];
    cfg_write(A_PORT_CFG + 16'(p * 64), {8'h00, mask, 1'b0, pcp, vid});
    cfg_write(A_PCP_MAP + 16'(p * 64), {8'h00, map});
  endtask

  task automatic default_ports();
    for (int p = 0; p < NUM_PORTS; p++) begin
      def_vid[p]  = 12'd1;
      def_pcp[p]  = 3'd0;
      def_mask[p] = 8'hFF;
      for (int n = 0; n < 8; n++) pcp_cls[p][n] = 3'(n);
    end
  endtask

  // --------------------------------------------------------------------------
  // Frames and their expected words and events
  // --------------------------------------------------------------------------
  typedef struct {
    logic [7:0] bytes[$];   // bytes as the parser counts them
    bit         user;
    int         keep_mode;
    int         gap;        // idle cycles before the frame
    int         beat_gap;   // idle cycles between beats
  } frame_t;

  typedef struct {
    logic [127:0] data;
    bit           last;
    int           count;
  } word_t;

  frame_t tx_queue       [NUM_PORTS] [$];
  word_t  exp_words      [NUM_PORTS] [$];
  evt_t   exp_events     [NUM_PORTS] [$];
  bit     loose_hit      [NUM_PORTS] [$];  // identification may come from either bank
  longint exp_frames     [NUM_PORTS];
  longint exp_octets     [NUM_PORTS];
  int     exp_err        [NUM_PORTS] [5];
  bit     race_alt_valid;
  info_t  race_alt_info;
  bit     race_alt_hit;
  int     express_seen;
  int     err_seen       [        5];

  function automatic int be(ref logic [7:0] bytes[$], input int at);
    logic [7:0] hi = (at < bytes.size()) ? bytes[at] : 8'h00;
    logic [7:0] lo = (at + 1 < bytes.size()) ? bytes[at+1] : 8'h00;
    return {hi, lo};
  endfunction

  function automatic void table_result(key_t key, output bit hit, output info_t info);
    hit  = model_bank[model_active].exists(key);
    info = hit ? model_bank[model_active][key] : '0;
  endfunction

  // Computes the stored words and both events of a frame from its bytes
  function automatic void expect_frame(int p, ref frame_t frame);
    int n = frame.bytes.size();
    bit vlan, rtag_sa, rtag_vlan, lookup;
    int          strip;
    logic [ 7:0] stored[$];
    logic [15:0] tci;
    logic [11:0] vid;
    logic [2:0] pcp, cls;
    bit dei, rtag, hit, hit_da, hit_sa;
    logic [15:0] seq;
    logic [47:0] da, sa;
    info_t info, info_da, info_sa;
    logic [7:0] mask;
    int         err;
    evt_t start, finish;

    vlan      = (n >= 14) && (be(frame.bytes, 12) == 16'h8100);
    rtag_sa   = (n >= 14) && (be(frame.bytes, 12) == 16'hF1C1);
    rtag_vlan = vlan && (n >= 18) && (be(frame.bytes, 16) == 16'hF1C1);
    strip     = vlan ? (rtag_vlan ? 10 : 4) : (rtag_sa ? 6 : 0);
    for (int i = 0; i < n; i++) begin
      if (i < 12 || i >= 12 + strip) stored.push_back(frame.bytes[i]);
    end

    // words
    for (int w = 0; w < stored.size(); w += 16) begin
      word_t word;
      word.data  = '0;
      word.count = (stored.size() - w >= 16) ? 16 : stored.size() - w;
      word.last  = (w + 16 >= stored.size());
      for (int i = 0; i < word.count; i++) word.data[8*i+:8] = stored[w+i];
      exp_words[p].push_back(word);
    end

    // header
    lookup = (n > 16);
    da = {
      frame.bytes[0], frame.bytes[1], frame.bytes[2], frame.bytes[3], frame.bytes[4], frame.bytes[5]
    };
    if (n >= 12)
      sa = {
        frame.bytes[6],
        frame.bytes[7],
        frame.bytes[8],
        frame.bytes[9],
        frame.bytes[10],
        frame.bytes[11]
      };
    vid  = def_vid[p];
    pcp  = def_pcp[p];
    dei  = 0;
    rtag = 0;
    seq  = 0;
    if (lookup) begin
      if (vlan) begin
        tci = be(frame.bytes, 14);
        pcp = tci[15:13];
        dei = tci[12];
        if (tci[11:0] != 0) vid = tci[11:0];
      end
      rtag = rtag_sa || rtag_vlan;
      if (rtag_vlan) seq = be(frame.bytes, 20);
      else if (rtag_sa) seq = be(frame.bytes, 16);
    end
    cls  = pcp_cls[p][pcp];

    // identification, the null-stream key first
    hit  = 0;
    info = '0;
    if (lookup) begin
      table_result(make_key(0, da, vid), hit_da, info_da);
      table_result(make_key(1, sa, vid), hit_sa, info_sa);
      hit  = hit_da || hit_sa;
      info = hit_da ? info_da : (hit_sa ? info_sa : '0);
    end
    mask = hit ? info[7:0] : def_mask[p];
    mask[p] = 1'b0;

    // errors
    if (frame.keep_mode != K_OK) err = E_KEEP;
    else if (frame.user) err = E_FCS;
    else if (n < 60) err = E_RUNT;
    else if (stored.size() > 1518) err = E_OVER;
    else err = E_NONE;
    if (err == E_NONE) begin
      exp_frames[p]++;
      exp_octets[p] += n;
    end else begin
      exp_err[p][err]++;
      err_seen[err]++;
    end

    start         = '0;
    start.kind    = EVT_START;
    start.port    = PORT_W'(p);
    start.hit     = hit;
    start.handle  = hit ? info[17:8] : '0;
    start.mask    = mask;
    start.vid     = vid;
    start.pcp     = pcp;
    start.dei     = dei;
    start.tclass  = cls;
    start.rtag    = rtag;
    start.seq_in  = seq;
    finish        = start;
    finish.kind   = EVT_END;
    finish.length = (stored.size() > 2047) ? 11'h7FF : LEN_W'(stored.size());
    finish.drop   = (err == E_NONE) ? DROP_NONE : DROP_RX_ERR;
    exp_events[p].push_back(start);
    exp_events[p].push_back(finish);
  endfunction

  // --------------------------------------------------------------------------
  // Frame builder
  // --------------------------------------------------------------------------
  function automatic frame_t build(logic [47:0] da, logic [47:0] sa, int tag_kind, logic [15:0] tci,
                                   logic [15:0] seq, int stored_len);
    frame_t f;
    for (int i = 0; i < 6; i++) f.bytes.push_back(da[47-8*i-:8]);
    for (int i = 0; i < 6; i++) f.bytes.push_back(sa[47-8*i-:8]);
    if (tag_kind == 1 || tag_kind == 3) begin
      f.bytes.push_back(8'h81);
      f.bytes.push_back(8'h00);
      f.bytes.push_back(tci[15:8]);
      f.bytes.push_back(tci[7:0]);
    end
    if (tag_kind == 2 || tag_kind == 3) begin
      f.bytes.push_back(8'hF1);
      f.bytes.push_back(8'hC1);
      f.bytes.push_back(8'h00);
      f.bytes.push_back(8'h00);
      f.bytes.push_back(seq[15:8]);
      f.bytes.push_back(seq[7:0]);
    end
    f.bytes.push_back(8'h88);
    f.bytes.push_back(8'hB5);
    while (f.bytes.size() < stored_len + ((tag_kind & 1) ? 4 : 0) + ((tag_kind & 2) ? 6 : 0)) begin
      f.bytes.push_back(8'($urandom));
    end
    f.user      = 0;
    f.keep_mode = K_OK;
    f.gap       = 0;
    f.beat_gap  = 0;
    return f;
  endfunction

  function automatic frame_t random_frame(int p);
    frame_t f;
    int kind = $urandom_range(0, 3);
    int len;
    int pick = $urandom_range(0, 99);
    logic [15:0] tci = 16'($urandom);
    if ($urandom_range(0, 9) == 0) tci[11:0] = 0;  // priority tagged
    if (pick < 60) len = $urandom_range(60, 200);
    else if (pick < 75) len = $urandom_range(201, 1518);
    else if (pick < 85) len = $urandom_range(1, 59);
    else len = $urandom_range(1519, 1600);
    f = build({8'h02, 40'($urandom)}, {8'h04, 40'($urandom)}, kind, tci, 16'($urandom), len);
    // Truncated headers
    if (pick >= 75 && pick < 85) begin
      int cut = $urandom_range(1, f.bytes.size());
      while (f.bytes.size() > cut) void'(f.bytes.pop_back());
    end
    f.user     = ($urandom_range(0, 19) == 0);
    f.gap      = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 12) : 0;
    f.beat_gap = ($urandom_range(0, 4) == 0) ? $urandom_range(0, 3) : 0;
    case ($urandom_range(
        0, 29
    ))
      0: if (f.bytes.size() > 8) f.keep_mode = K_HOLE;
      1: begin
        // last beat holds one byte, sent with tkeep zero
        while (f.bytes.size() % 8 != 1) f.bytes.push_back(8'($urandom));
        f.keep_mode = K_ZERO_LAST;
      end
      2: begin
        while (f.bytes.size() % 8 == 0 || f.bytes.size() % 8 == 7) f.bytes.push_back(8'($urandom));
        f.keep_mode = K_GAP_LAST;
      end
      default: ;
    endcase
    return f;
  endfunction

  // --------------------------------------------------------------------------
  // Port drivers
  // --------------------------------------------------------------------------
  bit stop_drivers = 0;
  bit line_rate = 0;
  time first_beat[NUM_PORTS][$];
  int start_latency_max[2];
  int start_latency_min[2];
  int frames_sent[NUM_PORTS];
  bit in_gap[NUM_PORTS];

  task automatic drive_port(int p);
    forever begin
      frame_t f;
      int beats;
      @(negedge clk);
      if (stop_drivers || !rst_n) continue;
      if (tx_queue[p].size() == 0) continue;
      // The frame counts as queued through its gap, because its words and
      // events are expected only once it starts.
      f = tx_queue[p].pop_front();
      in_gap[p] = 1;
      repeat (f.gap) @(negedge clk);
      expect_frame(p, f);
      in_gap[p] = 0;
      beats = (f.bytes.size() + 7) / 8;
      for (int b = 0; b < beats; b++) begin
        logic [63:0] data = '0;
        logic [ 7:0] keep;
        int          count = (b == beats - 1) ? f.bytes.size() - 8 * b : 8;
        for (int i = 0; i < count; i++) data[8*i+:8] = f.bytes[8*b+i];
        keep = 8'((9'h1 << count) - 1);
        if (f.keep_mode == K_HOLE && b == 0) keep = 8'hEF;
        if (f.keep_mode == K_ZERO_LAST && b == beats - 1) keep = 8'h00;
        if (f.keep_mode == K_GAP_LAST && b == beats - 1) keep = keep | 8'(1 << (count + 1));
        if (b > 0) repeat (f.beat_gap) @(negedge clk);
        rx_tvalid[p] = 1'b1;
        rx_tdata[p]  = data;
        rx_tkeep[p]  = keep;
        rx_tlast[p]  = (b == beats - 1);
        rx_tuser[p]  = (b == beats - 1) && f.user;
        #1;
        if (line_rate && !rx_tready[p]) fail($sformatf("port %0d: tready low at line rate", p));
        while (!rx_tready[p] && rst_n) begin
          @(negedge clk);
          #1;
        end
        // The MAC drops a frame that reset cuts
        if (!rst_n) begin
          rx_tvalid[p] = 1'b0;
          break;
        end
        if (b == 0) first_beat[p].push_back($time);
        @(negedge clk);
        rx_tvalid[p] = 1'b0;
        rx_tdata[p]  = 'x;
        rx_tkeep[p]  = 'x;
        rx_tlast[p]  = 1'bx;
        rx_tuser[p]  = 1'bx;
      end
      frames_sent[p]++;
    end
  endtask

  // Write FIFO backpressure
  int ready_percent = 100;

  always @(negedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) wr_ready[p] <= ($urandom_range(0, 99) < ready_percent);
  end

  // --------------------------------------------------------------------------
  // Monitors
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0] open_frame;
  bit                   check_events = 1;

  always @(negedge clk) begin
    #2;
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (wr_valid[p] && wr_ready[p]) begin
          word_t         w;
          logic  [127:0] keep_mask;
          if (exp_words[p].size() == 0) begin
            fail($sformatf("port %0d: unexpected word", p));
          end else begin
            w = exp_words[p].pop_front();
            keep_mask = (w.count == 16) ? '1 : ((128'h1 << (8 * w.count)) - 1);
            if ((wr_word[p].data & keep_mask) !== w.data || wr_word[p].last !== w.last ||
                wr_word[p].bytes !== 5'(w.count)) begin
              fail($sformatf(
                   "port %0d: word %h last %0d bytes %0d, expected %h last %0d bytes %0d",
                   p,
                   wr_word[p].data & keep_mask,
                   wr_word[p].last,
                   wr_word[p].bytes,
                   w.data,
                   w.last,
                   w.count
                   ));
            end
            checked_words++;
          end
        end
      end
      if (evt_valid && check_events) begin
        int   p;
        int   cycles;
        bit   fast;
        evt_t e;
        evt_t alt;
        bit   either;
        p = evt.port;
        if (exp_events[p].size() == 0) begin
          fail($sformatf("port %0d: unexpected event", p));
        end else begin
          e      = exp_events[p].pop_front();
          either = (loose_hit[p].size() > 0) ? loose_hit[p].pop_front() : 0;
          alt    = e;
          if (either && race_alt_valid) begin
            alt.hit    = race_alt_hit;
            alt.handle = race_alt_hit ? race_alt_info[17:8] : '0;
            alt.mask   = (race_alt_hit ? race_alt_info[7:0] : def_mask[p]) & ~(8'h1 << p);
          end
          if (evt !== e && !(either && evt === alt)) begin
            fail($sformatf("port %0d: event %p, expected %p", p, evt, e));
          end
          if (evt.kind == EVT_START && (evt.mask & express_any(evt.tclass)) != 0) express_seen++;
          if (evt.kind == EVT_START && first_beat[p].size() > 0) begin
            cycles = int'(($time - first_beat[p].pop_front()) / (2 * HALF));
            fast   = (evt.mask & express_any(evt.tclass)) != 0;
            if (cycles > start_latency_max[fast]) start_latency_max[fast] = cycles;
            if (cycles < start_latency_min[fast]) start_latency_min[fast] = cycles;
          end
          checked_events++;
        end
      end
    end
  end

  function automatic logic [7:0] express_any(logic [2:0] cls);
    logic [7:0] ports;
    for (int q = 0; q < NUM_PORTS; q++) ports[q] = express_map[q][cls];
    return ports;
  endfunction

  task automatic wait_drained(int limit = 200000);
    int cycles = 0;
    bit busy;
    do begin
      @(negedge clk);
      cycles++;
      busy = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (tx_queue[p].size() != 0 || in_gap[p] || exp_words[p].size() != 0 ||
            exp_events[p].size() != 0)
          busy = 1;
      end
      if (cycles > limit) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          $display("port %0d: %0d frames, %0d words, %0d events left", p, tx_queue[p].size(),
                   exp_words[p].size(), exp_events[p].size());
        end
        $fatal(1, "traffic did not drain");
      end
    end while (busy);
    repeat (20) @(negedge clk);
  endtask

  task automatic check_counters();
    logic [31:0] lo, hi;
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [15:0] base = 16'(p * 64);
      cfg_read(base + A_FRAMES_LO, lo);
      cfg_read(base + A_FRAMES_HI, hi);
      if ({hi, lo} != exp_frames[p])
        fail($sformatf("port %0d RX_FRAMES %0d, expected %0d", p, {hi, lo}, exp_frames[p]));
      cfg_read(base + A_OCTETS_LO, lo);
      cfg_read(base + A_OCTETS_HI, hi);
      if ({hi, lo} != exp_octets[p])
        fail($sformatf("port %0d RX_OCTETS %0d, expected %0d", p, {hi, lo}, exp_octets[p]));
      check_reg(base + A_ERR_KEEP, exp_err[p][E_KEEP], "RX_ERR_KEEP");
      check_reg(base + A_ERR_FCS, exp_err[p][E_FCS], "RX_ERR_FCS");
      check_reg(base + A_ERR_RUNT, exp_err[p][E_RUNT], "RX_ERR_RUNT");
      check_reg(base + A_ERR_OVER, exp_err[p][E_OVER], "RX_ERR_OVER");
    end
  endtask

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  task automatic apply_reset(int cycles = 5);
    int waited = 0;
    @(negedge clk);
    rst_n = 1'b0;
    rx_tvalid = '0;
    flip = 1'b0;
    cfg_req = '0;
    repeat (cycles) @(negedge clk);
    for (int p = 0; p < NUM_PORTS; p++) begin
      exp_words[p].delete();
      exp_events[p].delete();
      loose_hit[p].delete();
      exp_frames[p] = 0;
      exp_octets[p] = 0;
      for (int e = 0; e < 5; e++) exp_err[p][e] = 0;
    end
    model_reset();
    default_ports();
    rst_n = 1'b1;
    while (!init_done) begin
      @(negedge clk);
      #1;
      if (!init_done && rx_tready != '0) fail("tready high during initialization");
      waited++;
      if (waited > INIT_LIMIT) $fatal(1, "initialization exceeded %0d cycles", INIT_LIMIT);
    end
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task automatic test_registers();
    logic [31:0] data;
    $display("test: register window");
    check_reg(A_PORT_CFG, 32'h00FF_0001, "PORT_CFG reset");
    check_reg(A_PCP_MAP + 16'h1C0, 32'h00FA_C688, "PCP_MAP reset");
    check_reg(A_STATUS, 32'h0, "CMD_STATUS reset");
    check_reg(A_COUNT, 32'h0, "COUNT reset");
    cfg_read(16'h0028, data, 1);
    cfg_read(16'h0200, data, 1);
    cfg_read(16'h1018, data, 1);
    cfg_read(16'h2000, data, 1);
    cfg_write(A_FRAMES_LO, 1, 1);
    cfg_write(A_STATUS, 1, 1);
    cfg_write(A_COUNT, 1, 1);
    cfg_write(A_CMD, 0, 1);
    cfg_write(A_CMD, 6, 1);
    cfg_write(A_CMD, 32'h101, 1);
    check_reg(A_CMD, 32'h0, "CMD reads zero");
    cfg_write(A_KEY_HI, 32'hFFFF_FFFF);
    check_reg(A_KEY_HI, 32'h8FFF_FFFF, "KEY_HI reserved bits");
    cfg_write(A_ENTRY, 32'hFFFF_FFFF);
    check_reg(A_ENTRY, 32'h00FF_03FF, "ENTRY reserved bits");
    cfg_write(A_PORT_CFG + 16'h40, 32'hFFFF_FFFF);
    check_reg(A_PORT_CFG + 16'h40, 32'h00FF_7FFF, "PORT_CFG reserved bits");
    cfg_write(A_PORT_CFG + 16'h40, 32'h00FF_0001);
  endtask

  task automatic test_parser(int frames_per_port);
    $display("test: parser, %0d frames per port", frames_per_port);
    for (int p = 0; p < NUM_PORTS; p++) begin
      set_port(p, 12'($urandom_range(1, 4095)), 3'($urandom), 8'($urandom), 24'($urandom));
    end
    express_map = {NUM_PORTS{8'hC0}};
    // a few known streams, null-stream and source keys
    for (int i = 0; i < 8; i++) begin
      insert(make_key(0, {8'h02, 40'(i)}, 12'(100 + i)), {10'(i), 8'($urandom)});
      insert(make_key(1, {8'h04, 40'(i)}, 12'(100 + i)), {10'(i + 512), 8'($urandom)});
      insert(make_key(1, {8'h04, 40'(i + 100)}, 12'(100 + i)), {10'(i + 256), 8'($urandom)});
    end
    flip_cmd();
    wait_table_idle();

    ready_percent = 70;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < frames_per_port; i++) begin
        frame_t f = random_frame(p);
        // Every fourth frame carries stream keys
        if (i % 4 == 0 && f.bytes.size() >= 60) begin
          int s = $urandom_range(0, 7);
          f = build(
              ($urandom_range(
                  0, 1
              ) ? {8'h02, 40'(s)} : {8'h06, 40'(s)}),
              ($urandom_range(
                  0, 1
              ) ? {8'h04, 40'(s)} : {8'h04, 40'(s + 100)}),
              1 + 2 * $urandom_range(
                  0, 1
              ),
              {
                3'($urandom), 1'b0, 12'(100 + s)
              },
              16'($urandom),
              $urandom_range(
                  60, 300)
          );
        end
        tx_queue[p].push_back(f);
      end
    end
    wait_drained();
    check_counters();
    ready_percent = 100;
  endtask

  // Short frames back to back at one beat per cycle on every port
  task automatic test_burst();
    $display("test: back-to-back short frames on all ports");
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < 40; i++) begin
        frame_t f = build(
            {
              8'h02, 40'($urandom)
            },
            {
              8'h04, 40'($urandom)
            },
            $urandom_range(
                0, 3
            ),
            16'($urandom),
            16'($urandom),
            (i % 3 == 0) ? $urandom_range(
                1, 30) : 60
        );
        tx_queue[p].push_back(f);
      end
    end
    wait_drained();
    check_counters();
  endtask

  // Minimum frames on every port at a beat every three cycles, slightly above
  // 10 Gb/s, with the 20-byte gap: tready must never drop.
  task automatic test_line_rate();
    $display("test: minimum frames at line rate on all ports");
    for (int i = 0; i < 8; i++) begin
      insert(make_key(0, {8'h02, 40'(i)}, 12'(300 + i)), {10'(i), 8'hFF});
    end
    flip_cmd();
    wait_table_idle();
    line_rate = 1;
    express_map = {NUM_PORTS{8'hF0}};
    start_latency_max = '{0, 0};
    start_latency_min = '{1000, 1000};
    for (int p = 0; p < NUM_PORTS; p++) first_beat[p].delete();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < 60; i++) begin
        frame_t f = build(
            {
              8'h02, 40'(i % 10)
            },
            {
              8'h04, 40'($urandom)
            },
            i % 4,
            {
              3'($urandom), 1'b0, 12'(300 + i % 10)
            },
            16'(i),
            60
        );
        f.gap = 8;
        f.beat_gap = 2;
        tx_queue[p].push_back(f);
      end
    end
    wait_drained();
    line_rate = 0;
    $display("first beat to START at line rate: express %0d to %0d cycles, others %0d to %0d",
             start_latency_min[1], start_latency_max[1], start_latency_min[0],
             start_latency_max[0]);
    check_counters();
  endtask

  // Length limits: 59 and 60 bytes received, 1,518 and 1,519 stored
  task automatic test_boundaries();
    int lengths[] = '{59, 60, 1518, 1519};
    $display("test: runt and oversize boundaries");
    for (int p = 0; p < NUM_PORTS; p++) begin
      foreach (lengths[i]) begin
        for (int kind = 0; kind < 4; kind++) begin
          frame_t f = build(
              {8'h02, 40'($urandom)}, {8'h04, 40'($urandom)}, kind, 16'h6003, 16'h1234, lengths[i]
          );
          // received length for the runt cases
          if (lengths[i] < 100) begin
            while (f.bytes.size() > lengths[i]) void'(f.bytes.pop_back());
            while (f.bytes.size() < lengths[i]) f.bytes.push_back(8'h5A);
          end
          tx_queue[p].push_back(f);
        end
      end
    end
    wait_drained();
    check_counters();
  endtask

  // Counters started close to a carry by deposit, so both halves and the
  // high-word latch are exercised.
  task automatic test_counter_carry();
    logic [31:0] lo, hi;
    $display("test: 64-bit counter carry and latch");
    @(negedge clk);
    for (int p = 0; p < NUM_PORTS; p++) begin
      u_dut.u_regs.frames_lo_r[p] = 32'hFFFF_FFFE;
      u_dut.u_regs.frames_hi_r[p] = 32'(p + 1);
      u_dut.u_regs.octets_lo_r[p] = 32'hFFFF_FF00;
      u_dut.u_regs.octets_hi_r[p] = 32'(16 * p + 7);
      exp_frames[p] = {32'(p + 1), 32'hFFFF_FFFE};
      exp_octets[p] = {32'(16 * p + 7), 32'hFFFF_FF00};
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < 5; i++) begin
        tx_queue[p].push_back(build({8'h02, 40'(i)}, {8'h04, 40'(i)}, 0, 0, 0, 100));
      end
    end
    wait_drained();
    check_counters();
    // a low read latches the high word of its own counter only
    cfg_read(16'(3 * 64) + A_OCTETS_LO, lo);
    cfg_read(16'(3 * 64) + A_FRAMES_HI, hi);
    if (hi != exp_frames[3][63:32]) fail("frames high word taken from the octets latch");
    cfg_read(16'(3 * 64) + A_OCTETS_HI, hi);
    if ({hi, lo} != exp_octets[3]) fail("octets latch lost by a read of another counter");
  endtask

  // Runs straight after a reset, so that no low word has been read yet. A
  // high word read then returns the live counter, here just past a carry.
  task automatic test_high_before_low();
    logic [31:0] lo, hi;
    $display("test: high words read before any low word");
    @(negedge clk);
    for (int p = 0; p < NUM_PORTS; p++) begin
      u_dut.u_regs.frames_lo_r[p] = 32'hFFFF_FFFF - 32'(p % 2);
      u_dut.u_regs.frames_hi_r[p] = 32'(2 * p + 2);
      u_dut.u_regs.octets_lo_r[p] = 32'hFFFF_FF80;
      u_dut.u_regs.octets_hi_r[p] = 32'(5 * p + 1);
      exp_frames[p] = {32'(2 * p + 2), 32'hFFFF_FFFF - 32'(p % 2)};
      exp_octets[p] = {32'(5 * p + 1), 32'hFFFF_FF80};
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < 4; i++) begin
        tx_queue[p].push_back(build({8'h02, 40'(i)}, {8'h04, 40'(i)}, 0, 0, 0, 100));
      end
    end
    wait_drained();

    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [15:0] base = 16'(p * 64);
      check_reg(base + A_FRAMES_HI, exp_frames[p][63:32], "RX_FRAMES_HI before any low read");
      check_reg(base + A_OCTETS_HI, exp_octets[p][63:32], "RX_OCTETS_HI before any low read");
    end
    check_counters();

    // the pair read again returns the same value
    cfg_read(A_FRAMES_LO, lo);
    cfg_read(A_FRAMES_HI, hi);
    if ({hi, lo} != exp_frames[0]) fail("RX_FRAMES of port 0 changed while idle");
  endtask

  task automatic test_table_fill(int seed);
    key_t keys[$];
    key_t key;
    logic [31:0] entry;
    int expected;
    $display("test: fill the table with %0d keys, seed %0d", KEYS_PER_BANK, seed);
    process::self().srandom(seed);
    while (keys.size() < KEYS_PER_BANK) begin
      key = make_key(1'($urandom), {16'($urandom), 32'($urandom)}, 12'($urandom_range(1, 4095)));
      if (model_bank[1-model_active].exists(key)) continue;
      keys.push_back(key);
      expected = model_insert(key, {10'(keys.size() - 1), 8'($urandom)});
      if (expected != R_OK) fail($sformatf("reference refused key %0d", keys.size()));
      table_cmd(C_INSERT, key, model_bank[1-model_active][key], expected, entry);
    end
    check_count();
    // number 1,025 fails
    key = make_key(0, 48'h0200_0000_0001, 12'd7);
    table_cmd(C_INSERT, key, 18'h1, R_FULL, entry);
    if (model_insert(key, 18'h1) != R_FULL) fail("reference accepted key 1,025");
    // replacing an existing key is still allowed when full
    expected = model_insert(keys[5], 18'h2_AA55 & 18'h3FFFF);
    table_cmd(C_INSERT, keys[5], 18'h2_AA55 & 18'h3FFFF, expected, entry);
    foreach (keys[i]) if (i % 8 == 0) read_key(keys[i], 0);
    // delete and re-insert
    delete_key(keys[10]);
    delete_key(keys[10]);
    read_key(keys[10], 0);
    insert(key, 18'h3);
    insert(keys[10], 18'h4);
    delete_key(key);
    insert(keys[10], 18'h5);
    check_count();
    // flip and look every key up from both banks and from frames
    flip_cmd();
    check_count();
    wait_table_idle();
    check_count();
    foreach (keys[i]) read_key(keys[i], 1);
    foreach (keys[i]) if (i % 4 == 0) read_key(keys[i], 0);
    for (int i = 0; i < keys.size(); i++) begin
      key_t k = keys[i];
      logic [47:0] other = {8'h0A, 40'($urandom)};
      frame_t f = k[60] ? build(
          other, k[59:12], 1, {4'h0, k[11:0]}, 0, 60
      ) : build(
          k[59:12], other, 1, {4'h0, k[11:0]}, 0, 60
      );
      tx_queue[i%NUM_PORTS].push_back(f);
    end
    wait_drained();
  endtask

  // Keys that share both buckets fill the pair, then the stash
  task automatic test_stash();
    key_t base = make_key(0, 48'h0200_1234_5678, 12'd33);
    key_t kernel[$];
    key_t pivot_vec[16];
    bit pivot_used[16];
    key_t keys[$];
    logic [31:0] entry;
    $display("test: bucket pair and stash overflow");
    // Kernel of both hashes by elimination over single-bit keys
    for (int i = 0; i < 16; i++) pivot_used[i] = 0;
    for (int bit_i = 0; bit_i < 61; bit_i++) begin
      key_t v = key_t'(1) << bit_i;
      logic [15:0] h = {h0(v), h1(v)};
      for (int j = 15; j >= 0; j--) begin
        if (h[j]) begin
          if (pivot_used[j]) begin
            v ^= pivot_vec[j];
            h = {h0(v), h1(v)};
          end else begin
            pivot_used[j] = 1;
            pivot_vec[j]  = v;
            break;
          end
        end
      end
      if (h == 0) kernel.push_back(v);
    end
    if (kernel.size() < 8) $fatal(1, "hash kernel too small");
    for (int i = 0; i < 2 * WAYS + STASH_SIZE + 1; i++) begin
      key_t k = base;
      for (int j = 0; j < 5; j++) if (i[j]) k ^= kernel[j];
      if (h0(k) != h0(base) || h1(k) != h1(base)) $fatal(1, "kernel key does not collide");
      keys.push_back(k);
    end
    foreach (keys[i]) begin
      insert(keys[i], {10'(700 + i), 8'h0F});
    end
    check_count();
    // staged keys are not yet active
    read_key(keys[0], 1);
    read_key(keys[20], 1);
    delete_key(keys[3]);
    delete_key(keys[12]);
    insert(keys[24], {10'd999, 8'h33});
    insert(keys[3], {10'd998, 8'h35});
    insert(keys[12], {10'd997, 8'h36});
    flip_cmd();
    wait_table_idle();
    foreach (keys[i]) read_key(keys[i], 1);
    // the copy refilled the new shadow bank, stash included
    foreach (keys[i]) read_key(keys[i], 0);
    delete_key(keys[20]);
    insert(keys[24], {10'd996, 8'h37});
    flip_cmd();
    wait_table_idle();
    foreach (keys[i]) read_key(keys[i], 1);
    for (int i = 0; i < keys.size(); i++) begin
      key_t k = keys[i];
      logic [47:0] other = {8'h0A, 40'(i)};
      frame_t f = k[60] ? build(
          other, k[59:12], 1, {4'h0, k[11:0]}, 0, 80
      ) : build(
          k[59:12], other, 1, {4'h0, k[11:0]}, 0, 80
      );
      tx_queue[i%NUM_PORTS].push_back(f);
    end
    wait_drained();
    check_count();
  endtask

  // A shadow write to the bucket being looked up leaves lookups on the active bank
  task automatic test_race();
    key_t   key = make_key(0, 48'h0200_00AB_CDEF, 12'd55);
    frame_t f;
    $display("test: command racing lookups of the same bucket");
    insert(key, {10'd40, 8'h06});
    flip_cmd();
    wait_table_idle();
    // lookups run while INSERT rewrites the key in the shadow bank
    for (int i = 0; i < 200; i++) begin
      f = build(key[59:12], {8'h0C, 40'(i)}, 1, {4'h0, 12'd55}, 0, 60);
      tx_queue[i%NUM_PORTS].push_back(f);
    end
    insert(key, {10'd41, 8'h18});
    delete_key(make_key(1, 48'h0400_0000_0001, 12'd55));
    insert(make_key(1, 48'h0400_0000_0001, 12'd55), {10'd42, 8'h18});
    wait_drained();
    // a flip from admission in mid-traffic: each frame sees one bank or the other
    race_alt_valid = 1;
    race_alt_hit   = 1;
    race_alt_info  = model_bank[1-model_active][key];
    for (int i = 0; i < 400; i++) begin
      f = build(key[59:12], {8'h0C, 40'(i)}, 1, {4'h0, 12'd55}, 0, 60);
      tx_queue[i%NUM_PORTS].push_back(f);
    end
    for (int p = 0; p < NUM_PORTS; p++) for (int i = 0; i < 100; i++) loose_hit[p].push_back(1'b1);
    repeat (150) @(negedge clk);
    while (table_busy) @(negedge clk);
    flip = 1'b1;
    @(negedge clk);
    flip = 1'b0;
    model_flip();
    wait_drained();
    race_alt_valid = 0;
    for (int p = 0; p < NUM_PORTS; p++) loose_hit[p].delete();
    wait_table_idle();
    read_key(key, 1);
  endtask

  task automatic test_flip_pending();
    key_t key = make_key(1, 48'h0400_0000_0077, 12'd9);
    logic [31:0] entry;
    logic [31:0] count;
    $display("test: shadow writes refused while a flip is pending");
    insert(key, 18'h1_0001);
    flip_pending = 1'b1;
    table_cmd(C_INSERT, make_key(1, 48'h0400_0000_0078, 12'd9), 18'h2, R_REFUSED, entry);
    table_cmd(C_DELETE, key, 0, R_REFUSED, entry);
    table_cmd(C_FLIP, 0, 0, R_REFUSED, entry);
    read_key(key, 0);
    read_key(key, 1);
    flip_pending = 1'b0;
    // irq pulses once per completed command
    begin
      int irqs_seen = irq_count;
      read_key(key, 0);
      if (irq_count != irqs_seen + 1) fail("o_irq_table did not pulse once for a command");
    end
    // a flip from admission with a command queued behind it
    @(negedge clk);
    flip = 1'b1;
    @(negedge clk);
    flip = 1'b0;
    model_flip();
    if (!table_busy) fail("o_table_busy low during the copy");
    read_key(key, 1);
    read_key(key, 0);
    check_count();
  endtask

  // A refused flipping request restores the shadow bank from the active bank.
  task automatic test_restore();
    key_t kept = make_key(0, 48'h0200_0000_0100, 12'd12);
    key_t staged = make_key(0, 48'h0200_0000_0101, 12'd12);
    $display("test: shadow restore");
    insert(kept, 18'h0_0101);
    flip_cmd();
    wait_table_idle();
    insert(staged, 18'h0_0202);
    delete_key(kept);
    check_count();
    while (table_busy) @(negedge clk);
    table_restore = 1'b1;
    @(negedge clk);
    table_restore = 1'b0;
    model_restore();
    if (!table_busy) fail("o_table_busy low during the restore copy");
    read_key(staged, 0);
    read_key(kept, 0);
    read_key(kept, 1);
    check_count();
  endtask

  // Reset in mid-frame on every port, then traffic and an access right after initialization
  task automatic test_reset_in_traffic();
    logic [31:0] data;
    $display("test: reset under traffic");
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < 10; i++)
      tx_queue[p].push_back(build({8'h02, 40'(i)}, {8'h04, 40'(i)}, 3, 16'h2005, 16'(i), 400));
    end
    repeat (300) @(negedge clk);
    stop_drivers = 1;
    check_events = 0;
    for (int p = 0; p < NUM_PORTS; p++) tx_queue[p].delete();
    apply_reset(3);
    check_events = 1;
    stop_drivers = 0;
    // first cycle after initialization
    cfg_read(A_PORT_CFG, data);
    if (data !== 32'h00FF_0001) fail("register not at reset value after reset");
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < 6; i++) tx_queue[p].push_back(random_frame(p));
    end
    wait_drained();
    check_counters();
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_n        = 1'b0;
    rx_tvalid    = '0;
    rx_tdata     = '0;
    rx_tkeep     = '0;
    rx_tlast     = '0;
    rx_tuser     = '0;
    wr_ready     = '1;
    express_map  = '0;
    flip         = 1'b0;
    table_restore = 1'b0;
    flip_pending = 1'b0;
    cfg_req      = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int port = p;
      fork
        drive_port(port);
      join_none
    end
    // A request waits through initialization
    fork
      begin
        logic [31:0] data;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        cfg_read(A_PCP_MAP, data);
        if (!init_done) fail("register answered before initialization");
      end
    join
    apply_reset();
    test_registers();
    test_parser(150);
    test_burst();
    test_boundaries();
    test_counter_carry();
    apply_reset();
    test_high_before_low();
    test_line_rate();
    apply_reset();
    test_table_fill(1);
    apply_reset();
    test_table_fill(2);
    apply_reset();
    test_flip_pending();
    apply_reset();
    test_stash();
    test_race();
    test_restore();
    test_reset_in_traffic();
    $display("words %0d, events %0d, express starts %0d", checked_words, checked_events,
             express_seen);
    $display("errors seen: keep %0d, fcs %0d, runt %0d, over %0d", err_seen[E_KEEP],
             err_seen[E_FCS], err_seen[E_RUNT], err_seen[E_OVER]);
    for (int e = E_KEEP; e <= E_OVER; e++) begin
      if (err_seen[e] == 0) fail("an error kind was never exercised");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

  initial begin
    #50ms;
    $fatal(1, "watchdog");
  end

endmodule
