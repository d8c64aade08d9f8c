// ============================================================================
// tb_stream_table.sv : stream table commands, lookups and bank copies
// ============================================================================
`timescale 1ns / 1ps

module tb_stream_table;
  import rbt_pkg::*;
  import rbt_ingress_pkg::*;

  // --------------------------------------------------------------------------
  // Constants of the specification
  // --------------------------------------------------------------------------
  localparam int HALF = 1;
  localparam int KEYS_PER_BANK = 1024;
  localparam int STASH_SIZE = 16;
  localparam int WAYS = 4;
  localparam int BUCKETS = 256;

  // Frames accepted this close to a flip may see either bank.
  localparam int FLIP_WINDOW = 3;

  // Fixed start of the key generator, so every seed uses the same keys
  localparam logic [63:0] KEY_START = 64'h9E37_79B9_7F4A_7C15;

  typedef logic [KEY_W-1:0] key_t;
  typedef logic [$bits(stream_info_t)-1:0] info_t;

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  logic                            init_done;
  logic                            lk_valid = 1'b0;
  logic                            lk_ready;
  logic          [     PORT_W-1:0] lk_port = '0;
  logic          [      MAC_W-1:0] lk_da = '0;
  logic          [      MAC_W-1:0] lk_sa = '0;
  logic          [      VID_W-1:0] lk_vid = '0;
  logic                            res_valid;
  logic          [     PORT_W-1:0] res_port;
  logic                            res_hit;
  stream_info_t                    res_info;
  logic                            flip = 1'b0;
  logic                            restore = 1'b0;
  logic                            flip_pending = 1'b0;
  logic                            busy;
  logic                            copying;
  logic                            cmd_valid = 1'b0;
  logic                            cmd_ready;
  table_cmd_e                      cmd = CMD_NONE;
  stream_key_t                     cmd_key = '0;
  stream_info_t                    cmd_info = '0;
  logic                            cmd_done;
  logic                            cmd_err;
  table_result_e                   cmd_result;
  stream_info_t                    cmd_rinfo;
  logic          [KEY_COUNT_W-1:0] count_active;
  logic          [KEY_COUNT_W-1:0] count_shadow;

  always #HALF clk = !clk;

  rbt_stream_table u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .o_init_done   (init_done),
      .i_lk_valid    (lk_valid),
      .o_lk_ready    (lk_ready),
      .i_lk_port     (lk_port),
      .i_lk_da       (lk_da),
      .i_lk_sa       (lk_sa),
      .i_lk_vid      (lk_vid),
      .o_res_valid   (res_valid),
      .o_res_port    (res_port),
      .o_res_hit     (res_hit),
      .o_res_info    (res_info),
      .i_flip        (flip),
      .i_restore     (restore),
      .i_flip_pending(flip_pending),
      .o_busy        (busy),
      .o_copying     (copying),
      .i_cmd_valid   (cmd_valid),
      .o_cmd_ready   (cmd_ready),
      .i_cmd         (cmd),
      .i_cmd_key     (cmd_key),
      .i_cmd_info    (cmd_info),
      .o_cmd_done    (cmd_done),
      .o_cmd_err     (cmd_err),
      .o_cmd_result  (cmd_result),
      .o_cmd_info    (cmd_rinfo),
      .o_count_active(count_active),
      .o_count_shadow(count_shadow)
  );

  // --------------------------------------------------------------------------
  // Bookkeeping
  // --------------------------------------------------------------------------
  int errors = 0;
  int cycle = 0;
  int command_checks = 0;
  int frame_checks = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, msg);
  endfunction

  always @(posedge clk) cycle++;

  // --------------------------------------------------------------------------
  // Keys
  // --------------------------------------------------------------------------
  logic [63:0] key_state = KEY_START;

  function automatic logic [63:0] next_random();
    key_state ^= key_state << 13;
    key_state ^= key_state >> 7;
    key_state ^= key_state << 17;
    return key_state;
  endfunction

  function automatic key_t random_key();
    return key_t'(next_random());
  endfunction

  function automatic logic [7:0] serial_crc(key_t key, logic [7:0] poly);
    logic [7:0] state = 8'h00;
    for (int i = KEY_W - 1; i >= 0; i--) begin
      logic feedback = state[7] ^ key[i];
      state = {state[6:0], 1'b0};
      if (feedback) state ^= poly;
    end
    return state;
  endfunction

  function automatic logic [7:0] h0(key_t key);
    return serial_crc(key, 8'h07);
  endfunction

  function automatic logic [7:0] h1(key_t key);
    return serial_crc(key, 8'h1D);
  endfunction

  function automatic logic [15:0] hash_pair(key_t key, bit both);
    return {h0(key), both ? h1(key) : 8'h00};
  endfunction

  // Keys that XOR into the base without moving its buckets. The kind bit is
  // left out, so every key of a set has the kind of its base.
  function automatic void hash_kernel(bit both, ref key_t kernel[$]);
    key_t pivot_vec [16];
    bit   pivot_used[16];
    kernel.delete();
    for (int j = 0; j < 16; j++) pivot_used[j] = 0;
    for (int position = 0; position < KEY_W - 1; position++) begin
      key_t v = key_t'(1) << position;
      logic [15:0] h = hash_pair(v, both);
      for (int j = 15; j >= 0; j--) begin
        if (h[j]) begin
          if (pivot_used[j]) begin
            v ^= pivot_vec[j];
            h = hash_pair(v, both);
          end else begin
            pivot_used[j] = 1;
            pivot_vec[j]  = v;
            break;
          end
        end
      end
      if (h == 0) kernel.push_back(v);
    end
  endfunction

  // Distinct keys on the buckets of base, both buckets or that of sub-table 0
  function automatic void collision_set(key_t base, bit both, int count, ref key_t keys[$]);
    key_t kernel[$];
    bit seen[key_t];
    hash_kernel(both, kernel);
    keys.delete();
    keys.push_back(base);
    seen[base] = 1;
    while (keys.size() < count) begin
      key_t k = base;
      logic [63:0] pick = next_random();
      foreach (kernel[i]) if (pick[i%64]) k ^= kernel[i];
      if (seen.exists(k) || hash_pair(k, both) != hash_pair(base, both)) continue;
      if (!both && h1(k) == h1(base)) continue;
      seen[k] = 1;
      keys.push_back(k);
    end
  endfunction

  key_t  keys_both    [$];
  key_t  keys_same0   [$];
  key_t  keys_rand    [$];
  key_t  pool         [$];

  // --------------------------------------------------------------------------
  // Reference model (Interface Specification, Identification and Forwarding)
  // --------------------------------------------------------------------------
  // Entries go to the emptier of the two buckets, sub-table 0 on a tie, and
  // to the stash when both are full. The model tracks that placement so as
  // to tell FULL below 1,024 keys.
  info_t model_bank   [2] [key_t];
  int    model_where  [2] [key_t];  // sub-table 0 or 1, or 2 for the stash
  int    model_used   [2] [    2]                                          [BUCKETS];
  int    model_stash  [2];
  int    model_active;
  int    flip_cycles  [$];

  function automatic void model_reset();
    for (int b = 0; b < 2; b++) begin
      model_bank[b].delete();
      model_where[b].delete();
      model_stash[b] = 0;
      for (int s = 0; s < 2; s++) for (int i = 0; i < BUCKETS; i++) model_used[b][s][i] = 0;
    end
    model_active = 0;
  endfunction

  function automatic void model_copy(int from, int to);
    model_bank[to]  = model_bank[from];
    model_where[to] = model_where[from];
    model_used[to]  = model_used[from];
    model_stash[to] = model_stash[from];
  endfunction

  function automatic void model_flip();
    model_active = 1 - model_active;
    model_copy(model_active, 1 - model_active);
    flip_cycles.push_back(cycle);
  endfunction

  function automatic void model_restore();
    model_copy(model_active, 1 - model_active);
  endfunction

  typedef struct {
    table_cmd_e    code;
    key_t          key;
    table_result_e result;
    bit            err;
    bit            has_info;
    info_t         info;
  } expect_t;

  function automatic expect_t model_command(table_cmd_e code, key_t key, info_t info, bit pending);
    int      shadow = 1 - model_active;
    int      hash                      [2];
    expect_t e;
    e.code     = code;
    e.key      = key;
    e.result   = RESULT_OK;
    e.err      = 0;
    e.has_info = 0;
    e.info     = '0;
    hash[0]    = int'(h0(key));
    hash[1]    = int'(h1(key));
    unique case (code)
      CMD_INSERT: begin
        if (pending) begin
          e.result = RESULT_REFUSED;
          e.err    = 1;
        end else if (model_bank[shadow].exists(key)) begin
          model_bank[shadow][key] = info;
        end else if (model_bank[shadow].num() >= KEYS_PER_BANK) begin
          e.result = RESULT_FULL;
        end else if (model_used[shadow][0][hash[0]] < WAYS ||
                     model_used[shadow][1][hash[1]] < WAYS) begin
          int sub = (model_used[shadow][1][hash[1]] < model_used[shadow][0][hash[0]]) ? 1 : 0;
          model_used[shadow][sub][hash[sub]]++;
          model_where[shadow][key] = sub;
          model_bank[shadow][key]  = info;
        end else if (model_stash[shadow] < STASH_SIZE) begin
          model_stash[shadow]++;
          model_where[shadow][key] = 2;
          model_bank[shadow][key]  = info;
        end else begin
          e.result = RESULT_FULL;
        end
      end
      CMD_DELETE: begin
        if (pending) begin
          e.result = RESULT_REFUSED;
          e.err    = 1;
        end else if (!model_bank[shadow].exists(key)) begin
          e.result = RESULT_NOT_FOUND;
        end else begin
          int where = model_where[shadow][key];
          if (where == 2) model_stash[shadow]--;
          else model_used[shadow][where][hash[where]]--;
          model_bank[shadow].delete(key);
          model_where[shadow].delete(key);
        end
      end
      CMD_READ_SHADOW, CMD_READ_ACTIVE: begin
        int b = (code == CMD_READ_ACTIVE) ? model_active : shadow;
        if (model_bank[b].exists(key)) begin
          e.has_info = 1;
          e.info     = model_bank[b][key];
        end else begin
          e.result = RESULT_NOT_FOUND;
        end
      end
      CMD_FLIP: begin
        if (pending) begin
          e.result = RESULT_REFUSED;
          e.err    = 1;
        end else begin
          model_flip();
        end
      end
      default: begin
        e.err = 1;
      end
    endcase
    return e;
  endfunction

  // Null-stream key first, then the source key
  function automatic void model_lookup(key_t da_key, key_t sa_key, output bit hit,
                                       output info_t info);
    hit  = 1;
    info = '0;
    if (model_bank[model_active].exists(da_key)) info = model_bank[model_active][da_key];
    else if (model_bank[model_active].exists(sa_key)) info = model_bank[model_active][sa_key];
    else hit = 0;
  endfunction

  // --------------------------------------------------------------------------
  // Command driver and checker
  // --------------------------------------------------------------------------
  typedef struct {
    table_cmd_e code;
    key_t       key;
    info_t      info;
  } command_t;

  command_t command_queue                           [$];
  expect_t  expect_queue                            [$];
  int       flip_rate = 0;  // per 1,000 idle cycles
  int       restore_rate = 0;
  int       pending_rate = 0;
  int       commands_done = 0;

  // A command that completes at once must not be taken in the cycle of a
  // done, because the two done pulses would merge.
  always @(negedge clk) begin
    bit pending;
    flip    <= 1'b0;
    restore <= 1'b0;
    if (!rst_n) begin
      cmd_valid <= 1'b0;
    end else begin
      if (!busy && init_done && ($urandom_range(999) < flip_rate)) flip <= 1'b1;
      else if (!busy && init_done && ($urandom_range(999) < restore_rate)) restore <= 1'b1;
      pending = ($urandom_range(999) < pending_rate);
      flip_pending <= pending;
      if (command_queue.size() > 0 &&
          !(cmd_done && (pending || command_queue[0].code == CMD_FLIP))) begin
        cmd_valid <= 1'b1;
        cmd       <= command_queue[0].code;
        cmd_key   <= stream_key_t'(command_queue[0].key);
        cmd_info  <= stream_info_t'(command_queue[0].info);
      end else begin
        cmd_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (flip && !busy) model_flip();
      else if (restore && !busy) model_restore();
      if (cmd_valid && cmd_ready) begin
        expect_queue.push_back(model_command(cmd, key_t'(cmd_key), info_t'(cmd_info), flip_pending
                               ));
        void'(command_queue.pop_front());
      end
      if (cmd_done) begin
        commands_done++;
        if (expect_queue.size() == 0) begin
          fail("done without a command");
        end else begin
          expect_t e;
          e = expect_queue.pop_front();
          command_checks++;
          if (cmd_result != e.result || cmd_err != e.err ||
              (e.has_info && info_t'(cmd_rinfo) != e.info)) begin
            fail($sformatf(
                 "%s key %h: result %s err %0d info %h, expected %s err %0d info %h",
                 e.code.name(),
                 e.key,
                 cmd_result.name(),
                 cmd_err,
                 cmd_rinfo,
                 e.result.name(),
                 e.err,
                 e.info
                 ));
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Frame driver and checker
  // --------------------------------------------------------------------------
  typedef struct {
    logic [PORT_W-1:0] port;
    bit                hit;
    info_t             info;
    int                accepted;
  } frame_t;

  int     frame_rate = 0;  // per 1,000 cycles
  frame_t frame_queue                                                    [$];
  key_t   take_key;  // sent in the cycle after the next command is taken
  bit     take_armed = 0;
  bit     take_send = 0;
  int     take_frames = 0;

  function automatic void frame_fields(key_t key, output logic [MAC_W-1:0] da,
                                       output logic [MAC_W-1:0] sa, output logic [VID_W-1:0] vid);
    vid = key[VID_W-1:0];
    if (key[KEY_W-1] == KIND_NULL) begin
      da = key[KEY_W-2:VID_W];
      sa = {8'h0A, 40'($urandom)};
    end else begin
      sa = key[KEY_W-2:VID_W];
      da = {8'h0C, 40'($urandom)};
    end
  endfunction

  always @(negedge clk) begin
    logic [MAC_W-1:0] da, sa;
    logic [VID_W-1:0] vid;
    bit               send;
    send = 0;
    if (rst_n && init_done) begin
      if (take_send) begin
        frame_fields(take_key, da, sa, vid);
        send      = 1;
        take_send = 0;
      end else if (pool.size() > 0 && ($urandom_range(999) < frame_rate)) begin
        frame_fields(pool[$urandom_range(pool.size()-1)], da, sa, vid);
        send = 1;
      end
    end
    lk_valid <= send;
    if (send) begin
      lk_da  <= da;
      lk_sa  <= sa;
      lk_vid <= vid;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_queue.delete();
      take_send = 0;
    end else begin
      if (take_armed && cmd_valid && cmd_ready && (cmd == CMD_INSERT || cmd == CMD_DELETE)) begin
        take_armed = 0;
        take_send  = 1;
      end
      if (u_dut.ctl_take && lk_valid && lk_ready) take_frames++;
      if (lk_valid && lk_ready) begin
        frame_t f;
        f.port     = lk_port;
        f.accepted = cycle;
        model_lookup({KIND_NULL, lk_da, lk_vid}, {KIND_SOURCE, lk_sa, lk_vid}, f.hit, f.info);
        frame_queue.push_back(f);
        lk_port <= lk_port + 1'b1;
      end
    end
  end

  function automatic bit near_flip(int accepted);
    foreach (flip_cycles[i]) begin
      if (flip_cycles[i] >= accepted - FLIP_WINDOW && flip_cycles[i] <= accepted + FLIP_WINDOW)
        return 1;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && res_valid) begin
      if (frame_queue.size() == 0) begin
        fail("lookup result without a frame");
      end else begin
        frame_t f;
        f = frame_queue.pop_front();
        if (!near_flip(f.accepted)) begin
          frame_checks++;
          if (res_port != f.port || res_hit != f.hit || (f.hit && info_t'(res_info) != f.info)) begin
            fail($sformatf(
                 "frame of cycle %0d: port %0d hit %0d info %h, expected port %0d hit %0d info %h",
                 f.accepted,
                 res_port,
                 res_hit,
                 res_info,
                 f.port,
                 f.hit,
                 f.info
                 ));
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic info_t random_info();
    return info_t'($urandom);
  endfunction

  task automatic push(table_cmd_e code, key_t key, info_t info = '0);
    command_queue.push_back('{code, key, info});
  endtask

  task automatic wait_idle();
    while (command_queue.size() > 0 || expect_queue.size() > 0 || busy) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  task automatic check_counts(string what);
    int active = model_bank[model_active].num();
    int shadow = model_bank[1-model_active].num();
    command_checks++;
    if (count_active != KEY_COUNT_W'(active) || count_shadow != KEY_COUNT_W'(shadow)) begin
      fail($sformatf(
           "%s: counts %0d active %0d shadow, expected %0d and %0d",
           what,
           count_active,
           count_shadow,
           active,
           shadow
           ));
    end
  endtask

  // Every key of the pool from both banks
  task automatic read_all();
    foreach (pool[i]) begin
      push(CMD_READ_SHADOW, pool[i]);
      push(CMD_READ_ACTIVE, pool[i]);
    end
    wait_idle();
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    command_queue.delete();
    expect_queue.delete();
    model_reset();
    while (!init_done) @(posedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task automatic test_empty();
    $display("test: every key missing after initialization");
    frame_rate = 300;
    read_all();
    check_counts("after initialization");
  endtask

  // Keys of one bucket pair fill both rows and the stash, then churn
  task automatic test_bucket_pair();
    $display("test: one bucket pair, back-to-back commands");
    for (int i = 0; i < 30; i++) push(CMD_INSERT, keys_both[i], random_info());
    wait_idle();
    read_all();
    check_counts("bucket pair full");
    for (int round = 0; round < 200; round++) begin
      int i = $urandom_range(29);
      case ($urandom_range(
          3
      ))
        0: push(CMD_INSERT, keys_both[i], random_info());
        1: push(CMD_DELETE, keys_both[i]);
        2: begin
          push(CMD_INSERT, keys_both[i], random_info());
          push(CMD_INSERT, keys_both[i], random_info());
        end
        default: begin
          push(CMD_DELETE, keys_both[i]);
          push(CMD_INSERT, keys_both[(i+1)%30], random_info());
          push(CMD_INSERT, keys_both[i], random_info());
        end
      endcase
    end
    wait_idle();
    read_all();
    check_counts("bucket pair churn");
  endtask

  task automatic test_flip();
    $display("test: commands after a flip");
    push(CMD_FLIP, '0);
    foreach (keys_same0[i]) push(CMD_INSERT, keys_same0[i], random_info());
    for (int i = 0; i < 10; i++) push(CMD_DELETE, keys_both[i]);
    wait_idle();
    read_all();
    check_counts("first flip");
    push(CMD_FLIP, '0);
    wait_idle();
    read_all();
    check_counts("second flip");
  endtask

  // A frame taken in the take cycle of a command reads the active bank one
  // cycle behind the command read, on the same buckets. The shadow rows hold
  // other keys, so a row kept from the wrong read shows in READ_SHADOW.
  task automatic test_take_cycle_frame();
    table_cmd_e codes[8] = '{
        CMD_INSERT,
        CMD_DELETE,
        CMD_INSERT,
        CMD_INSERT,
        CMD_DELETE,
        CMD_INSERT,
        CMD_INSERT,
        CMD_DELETE
    };
    int targets[8] = '{9, 6, 10, 7, 9, 11, 6, 8};
    key_t keys[$];
    int taken = take_frames;
    $display("test: frames taken in the take cycle of a command");
    apply_reset(2);
    frame_rate = 0;
    collision_set({KIND_NULL, 48'h0200_5A5A_0001, 12'd77}, 1, 12, keys);
    for (int i = 0; i < 6; i++) push(CMD_INSERT, keys[i], random_info());
    push(CMD_FLIP, '0);
    wait_idle();
    for (int i = 0; i < 6; i++) push(CMD_DELETE, keys[i]);
    for (int i = 6; i < 9; i++) push(CMD_INSERT, keys[i], random_info());
    wait_idle();
    foreach (codes[round]) begin
      take_key   = keys[round%6];
      take_armed = 1;
      push(codes[round], keys[targets[round]], random_info());
      wait_idle();
      foreach (keys[i]) push(CMD_READ_SHADOW, keys[i]);
      wait_idle();
    end
    if (take_frames - taken < 8) fail($sformatf("%0d take-cycle frames of 8", take_frames - taken));
    foreach (keys[i]) push(CMD_READ_ACTIVE, keys[i]);
    wait_idle();
    check_counts("take-cycle frames");
  endtask

  // Flips and restores from the admission side, and refusals
  task automatic test_random_mix(int rounds);
    $display("test: random commands with flips and restores, %0d rounds", rounds);
    for (int i = 200; i < 1200; i++) pool.push_back(keys_rand[i]);
    frame_rate   = 300;
    flip_rate    = 20;
    restore_rate = 10;
    pending_rate = 30;
    for (int round = 0; round < rounds; round++) begin
      key_t key = pool[$urandom_range(pool.size()-1)];
      case ($urandom_range(
          9
      ))
        4, 5: push(CMD_DELETE, key);
        6: push(CMD_READ_SHADOW, key);
        7: push(CMD_READ_ACTIVE, key);
        8: begin
          if ($urandom_range(9) == 0) push(CMD_FLIP, '0);
          else push(CMD_INSERT, key, random_info());
        end
        default: push(CMD_INSERT, key, random_info());
      endcase
      if (command_queue.size() > 4) wait_idle();
    end
    wait_idle();
    flip_rate    = 0;
    restore_rate = 0;
    pending_rate = 0;
    read_all();
    check_counts("random mix");
  endtask

  // Reset at each offset of a command, and in a copy and the sweep
  task automatic test_reset();
    $display("test: reset in a command, a copy and the sweep");
    for (int offset = 0; offset < 10; offset++) begin
      for (int i = 0; i < 8; i++) push(CMD_INSERT, keys_both[i], random_info());
      wait_idle();
      push(CMD_INSERT, keys_both[8], random_info());
      while (!(cmd_valid && cmd_ready)) @(posedge clk);
      repeat (offset) @(posedge clk);
      apply_reset(1 + 2 * (offset % 2));
      for (int i = 0; i < 40; i++) push(CMD_READ_SHADOW, keys_both[i]);
      wait_idle();
      check_counts($sformatf("reset at offset %0d", offset));
    end
    for (int i = 0; i < 30; i++) push(CMD_INSERT, keys_both[i], random_info());
    wait_idle();
    push(CMD_FLIP, '0);
    repeat (100) @(posedge clk);
    apply_reset(1);
    for (int i = 0; i < 20; i++) push(CMD_INSERT, keys_rand[i], random_info());
    wait_idle();
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (300) @(negedge clk);
    apply_reset(1);
    read_all();
    check_counts("reset in the sweep");
  endtask

  // 1,024 keys, then FULL, a flip and both banks read back
  task automatic test_fill();
    $display("test: fill to %0d keys", KEYS_PER_BANK);
    for (int i = 0; i < 1100; i++) push(CMD_INSERT, keys_rand[i], random_info());
    wait_idle();
    check_counts("full");
    push(CMD_FLIP, '0);
    push(CMD_DELETE, keys_rand[3]);
    push(CMD_INSERT, keys_rand[2000], random_info());
    wait_idle();
    read_all();
    check_counts("flip when full");
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    collision_set({KIND_NULL, 48'h0200_0000_1234, 12'd5}, 1, 40, keys_both);
    collision_set({KIND_SOURCE, 48'h0400_0000_4321, 12'd9}, 0, 40, keys_same0);
    while (keys_rand.size() < 2100) keys_rand.push_back(random_key());
    foreach (keys_both[i]) pool.push_back(keys_both[i]);
    foreach (keys_same0[i]) pool.push_back(keys_same0[i]);
    for (int i = 0; i < 200; i++) pool.push_back(keys_rand[i]);
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);

    test_empty();
    test_bucket_pair();
    test_flip();
    test_random_mix(6000);
    test_reset();
    test_fill();
    test_take_cycle_frame();

    $display("commands %0d, checks %0d, frames checked %0d, take-cycle frames %0d", commands_done,
             command_checks, frame_checks, take_frames);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

  initial begin
    #20ms;
    $fatal(1, "TEST FAILED watchdog");
  end

endmodule
