// ============================================================================
// rbt_stream_table.sv : hashed stream table with shadow bank
// ============================================================================
module rbt_stream_table
  import rbt_pkg::*;
  import rbt_ingress_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // frame lookups, one frame every two cycles
    input  logic                      i_lk_valid,
    output logic                      o_lk_ready,
    input  logic         [PORT_W-1:0] i_lk_port,
    input  logic         [ MAC_W-1:0] i_lk_da,
    input  logic         [ MAC_W-1:0] i_lk_sa,
    input  logic         [ VID_W-1:0] i_lk_vid,
    output logic                      o_res_valid,
    output logic         [PORT_W-1:0] o_res_port,
    output logic                      o_res_hit,
    output stream_info_t              o_res_info,

    // bank flips and shadow restore
    input  logic i_flip,
    input  logic i_restore,
    input  logic i_flip_pending,
    output logic o_busy,
    output logic o_copying,

    // commands
    input  logic                            i_cmd_valid,
    output logic                            o_cmd_ready,
    input  table_cmd_e                      i_cmd,
    input  stream_key_t                     i_cmd_key,
    input  stream_info_t                    i_cmd_info,
    output logic                            o_cmd_done,
    output logic                            o_cmd_err,
    output table_result_e                   o_cmd_result,
    output stream_info_t                    o_cmd_info,
    output logic          [KEY_COUNT_W-1:0] o_count_active,
    output logic          [KEY_COUNT_W-1:0] o_count_shadow
);

  localparam int unsigned TOTAL_WAYS = NUM_SUBTABLES * NUM_WAYS;
  localparam int unsigned SLOT_W = $clog2(TOTAL_WAYS);

  typedef enum logic [2:0] {
    ST_INIT,
    ST_IDLE,
    ST_COPY,
    ST_LOOKUP,
    ST_WAIT,
    ST_APPLY
  } state_e;

  typedef struct packed {
    stream_key_t  key;
    stream_info_t info;
  } stash_entry_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic logic [KEY_CHUNKS-1:0] chunk_equal(input stream_key_t a, input stream_key_t b);
    logic [KEY_CHUNKS*KEY_CHUNK_W-1:0] wide_a;
    logic [KEY_CHUNKS*KEY_CHUNK_W-1:0] wide_b;
    logic [KEY_CHUNKS-1:0] equal;
    wide_a = (KEY_CHUNKS * KEY_CHUNK_W)'(a);
    wide_b = (KEY_CHUNKS * KEY_CHUNK_W)'(b);
    for (int c = 0; c < KEY_CHUNKS; c++) begin
      equal[c] = (wide_a[KEY_CHUNK_W*c+:KEY_CHUNK_W] == wide_b[KEY_CHUNK_W*c+:KEY_CHUNK_W]);
    end
    return equal;
  endfunction

  function automatic logic [2:0] ones4(input logic [NUM_WAYS-1:0] bits);
    return 3'(bits[0]) + 3'(bits[1]) + 3'(bits[2]) + 3'(bits[3]);
  endfunction

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  state_e                           state_r;
  logic                             init_done_r;
  logic          [TABLE_ADDR_W-1:0] sweep_r;
  logic                             active_r;
  logic          [ KEY_COUNT_W-1:0] count_r         [NUM_BANKS];
  logic          [ STASH_DEPTH-1:0] stash_valid_r   [NUM_BANKS];
  stash_entry_t                     stash_r         [NUM_BANKS] [STASH_DEPTH];

  // Command registers
  table_cmd_e                       cmd_r;
  stream_key_t                      cmd_key_r;
  stream_info_t                     cmd_info_r;
  logic                             cmd_bank_r;
  logic                             done_r;
  logic                             done_err_r;
  table_result_e                    result_r;
  stream_info_t                     result_info_r;

  // Decision for the apply step
  logic                             dec_ram_we_r;
  logic          [      SLOT_W-1:0] dec_slot_r;
  logic          [    BUCKET_W-1:0] dec_bucket_r;
  logic                             dec_stash_we_r;
  logic          [     STASH_W-1:0] dec_stash_idx_r;
  logic                             dec_valid_r;
  logic                             dec_inc_r;
  logic                             dec_dec_r;
  table_result_e                    dec_result_r;
  stream_info_t                     dec_info_r;

  // Copy engine
  logic          [      BUCKET_W:0] copy_rd_idx_r;
  logic                             copy_wr_r;
  logic          [    BUCKET_W-1:0] copy_wr_idx_r;
  logic                             copy_rd;

  // --------------------------------------------------------------------------
  // Front slot: a frame holds the hash stage for its DA and SA keys
  // --------------------------------------------------------------------------
  logic                             fr_valid_r;
  logic                             fr_phase_r;
  logic          [      PORT_W-1:0] fr_port_r;
  logic          [       MAC_W-1:0] fr_da_r;
  logic          [       MAC_W-1:0] fr_sa_r;
  logic          [       VID_W-1:0] fr_vid_r;

  assign o_lk_ready = init_done_r && (!fr_valid_r || fr_phase_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fr_valid_r <= 1'b0;
      fr_phase_r <= 1'b0;
    end else if (i_lk_valid && o_lk_ready) begin
      fr_valid_r <= 1'b1;
      fr_phase_r <= 1'b0;
    end else if (fr_valid_r && fr_phase_r) begin
      fr_valid_r <= 1'b0;
      fr_phase_r <= 1'b0;
    end else if (fr_valid_r) begin
      fr_phase_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_lk_valid && o_lk_ready) begin
      fr_port_r <= i_lk_port;
      fr_da_r   <= i_lk_da;
      fr_sa_r   <= i_lk_sa;
      fr_vid_r  <= i_lk_vid;
    end
  end

  // --------------------------------------------------------------------------
  // Hash stage: lookups first, a command key in free cycles
  // --------------------------------------------------------------------------
  logic                       ctl_take;
  stream_key_t                hash_key;
  logic        [BUCKET_W-1:0] hash0;
  logic        [BUCKET_W-1:0] hash1;

  assign ctl_take = (state_r == ST_LOOKUP) && !fr_valid_r;

  always_comb begin
    if (fr_valid_r) begin
      hash_key.kind = fr_phase_r ? KIND_SOURCE : KIND_NULL;
      hash_key.mac  = fr_phase_r ? fr_sa_r : fr_da_r;
      hash_key.vid  = fr_vid_r;
    end else begin
      hash_key = cmd_key_r;
    end
  end

  rbt_stream_hash u_hash (
      .i_key  (hash_key),
      .o_hash0(hash0),
      .o_hash1(hash1)
  );

  // --------------------------------------------------------------------------
  // Read stage
  // --------------------------------------------------------------------------
  logic                       s1_valid_r;
  logic                       s1_ctl_r;
  logic                       s1_phase_r;
  logic        [  PORT_W-1:0] s1_port_r;
  stream_key_t                s1_key_r;
  logic        [BUCKET_W-1:0] s1_hash_r  [NUM_SUBTABLES];
  logic                       da_bank_r;
  logic                       s1_bank;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= fr_valid_r || ctl_take;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_ctl_r     <= !fr_valid_r;
    s1_phase_r   <= fr_phase_r;
    s1_port_r    <= fr_port_r;
    s1_key_r     <= hash_key;
    s1_hash_r[0] <= hash0;
    s1_hash_r[1] <= hash1;
  end

  // A frame reads its SA key from the bank its DA key used, so both keys of
  // one frame see the same bank even when a flip falls between them.
  assign s1_bank = s1_ctl_r ? cmd_bank_r : (s1_phase_r ? da_bank_r : active_r);

  always_ff @(posedge i_clk) begin
    if (s1_valid_r && !s1_ctl_r && !s1_phase_r) begin
      da_bank_r <= active_r;
    end
  end

  // --------------------------------------------------------------------------
  // Bucket RAMs, one per sub-table and way
  // --------------------------------------------------------------------------
  logic                    rd_en;
  logic [TABLE_ADDR_W-1:0] rd_addr[NUM_SUBTABLES];
  logic [     ENTRY_W-1:0] rd_data[NUM_SUBTABLES] [NUM_WAYS];
  logic [  TOTAL_WAYS-1:0] wr_en;
  logic [TABLE_ADDR_W-1:0] wr_addr[NUM_SUBTABLES] [NUM_WAYS];
  logic [     ENTRY_W-1:0] wr_data[NUM_SUBTABLES] [NUM_WAYS];

  assign copy_rd = (state_r == ST_COPY) && !s1_valid_r && (copy_rd_idx_r < (BUCKET_W + 1)'(NUM_BUCKETS));
  assign rd_en = s1_valid_r || copy_rd;

  always_comb begin
    for (int sub = 0; sub < NUM_SUBTABLES; sub++) begin
      rd_addr[sub] = s1_valid_r ? {s1_bank, s1_hash_r[sub]} : {active_r, copy_rd_idx_r[BUCKET_W-1:0]};
    end
  end

  always_comb begin
    for (int sub = 0; sub < NUM_SUBTABLES; sub++) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        wr_en[sub*NUM_WAYS+way] = 1'b0;
        wr_addr[sub][way] = {!active_r, copy_wr_idx_r};
        wr_data[sub][way] = rd_data[sub][way];
        unique case (state_r)
          ST_INIT: begin
            wr_en[sub*NUM_WAYS+way] = 1'b1;
            wr_addr[sub][way] = sweep_r;
            wr_data[sub][way] = '0;
          end
          ST_COPY: begin
            wr_en[sub*NUM_WAYS+way] = copy_wr_r;
          end
          ST_APPLY: begin
            wr_en[sub*NUM_WAYS+way] = dec_ram_we_r && (32'(dec_slot_r) == sub * NUM_WAYS + way);
            wr_addr[sub][way] = {cmd_bank_r, dec_bucket_r};
            wr_data[sub][way] = dec_valid_r ? {1'b1, cmd_key_r, cmd_info_r} : '0;
          end
          default: begin
          end
        endcase
      end
    end
  end

  for (genvar sub = 0; sub < NUM_SUBTABLES; sub++) begin : g_sub
    for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way
      rbt_ram_1r1w #(
          .DEPTH (TABLE_DEPTH),
          .WIDTH (ENTRY_W),
          .ADDR_W(TABLE_ADDR_W)
      ) u_ram (
          .i_clk    (i_clk),
          .i_wr_en  (wr_en[sub*NUM_WAYS+way]),
          .i_wr_addr(wr_addr[sub][way]),
          .i_wr_data(wr_data[sub][way]),
          .i_rd_en  (rd_en),
          .i_rd_addr(rd_addr[sub]),
          .o_rd_data(rd_data[sub][way])
      );
    end
  end

  // --------------------------------------------------------------------------
  // Compare stage: stash keys in the read cycle, bucket ways when data returns
  // --------------------------------------------------------------------------
  logic                          s2_valid_r;
  logic                          s2_ctl_r;
  logic                          s2_phase_r;
  logic        [     PORT_W-1:0] s2_port_r;
  stream_key_t                   s2_key_r;
  logic                          s2_bank_r;
  logic        [   BUCKET_W-1:0] s2_hash_r        [NUM_SUBTABLES];
  logic        [ KEY_CHUNKS-1:0] s2_stash_eq_r    [  STASH_DEPTH];
  logic        [STASH_DEPTH-1:0] s2_stash_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_ctl_r         <= s1_ctl_r;
    s2_phase_r       <= s1_phase_r;
    s2_port_r        <= s1_port_r;
    s2_key_r         <= s1_key_r;
    s2_bank_r        <= s1_bank;
    s2_hash_r        <= s1_hash_r;
    s2_stash_valid_r <= stash_valid_r[s1_bank];
    for (int i = 0; i < STASH_DEPTH; i++) begin
      s2_stash_eq_r[i] <= chunk_equal(stash_r[s1_bank][i].key, s1_key_r);
    end
  end

  logic                           s3_valid_r;
  logic                           s3_ctl_r;
  logic                           s3_phase_r;
  logic         [     PORT_W-1:0] s3_port_r;
  logic         [   BUCKET_W-1:0] s3_hash_r        [NUM_SUBTABLES];
  logic         [ KEY_CHUNKS-1:0] s3_way_eq_r      [   TOTAL_WAYS];
  logic         [ TOTAL_WAYS-1:0] s3_way_valid_r;
  stream_info_t                   s3_way_info_r    [   TOTAL_WAYS];
  logic         [STASH_DEPTH-1:0] s3_stash_hit_r;
  logic         [STASH_DEPTH-1:0] s3_stash_valid_r;
  stream_info_t                   s3_stash_info_r;
  logic         [STASH_DEPTH-1:0] stash_hit;
  stream_info_t                   stash_info;

  always_comb begin
    stash_info = '0;
    for (int i = 0; i < STASH_DEPTH; i++) begin
      stash_hit[i] = s2_stash_valid_r[i] && (s2_stash_eq_r[i] == '1);
      stash_info   = stash_info | (stash_hit[i] ? stash_r[s2_bank_r][i].info : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    table_entry_t entry;
    s3_ctl_r         <= s2_ctl_r;
    s3_phase_r       <= s2_phase_r;
    s3_port_r        <= s2_port_r;
    s3_hash_r        <= s2_hash_r;
    s3_stash_hit_r   <= stash_hit;
    s3_stash_valid_r <= s2_stash_valid_r;
    s3_stash_info_r  <= stash_info;
    for (int sub = 0; sub < NUM_SUBTABLES; sub++) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        entry = table_entry_t'(rd_data[sub][way]);
        s3_way_eq_r[sub*NUM_WAYS+way]    <= chunk_equal(entry.key, s2_key_r);
        s3_way_valid_r[sub*NUM_WAYS+way] <= entry.valid;
        s3_way_info_r[sub*NUM_WAYS+way]  <= entry.info;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Match stage
  // --------------------------------------------------------------------------
  logic         [TOTAL_WAYS-1:0] way_hit;
  stream_info_t                  match_info;

  always_comb begin
    match_info = (s3_stash_hit_r != '0) ? s3_stash_info_r : '0;
    for (int slot = 0; slot < TOTAL_WAYS; slot++) begin
      way_hit[slot] = s3_way_valid_r[slot] && (s3_way_eq_r[slot] == '1);
      match_info    = match_info | (way_hit[slot] ? s3_way_info_r[slot] : '0);
    end
  end

  logic                           s4_valid_r;
  logic                           s4_ctl_r;
  logic                           s4_phase_r;
  logic         [     PORT_W-1:0] s4_port_r;
  logic         [   BUCKET_W-1:0] s4_hash_r        [NUM_SUBTABLES];
  logic                           s4_hit_r;
  stream_info_t                   s4_info_r;
  logic         [ TOTAL_WAYS-1:0] s4_way_hit_r;
  logic         [ TOTAL_WAYS-1:0] s4_way_valid_r;
  logic         [STASH_DEPTH-1:0] s4_stash_hit_r;
  logic         [STASH_DEPTH-1:0] s4_stash_valid_r;
  logic                           da_hit_r;
  stream_info_t                   da_info_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_ctl_r         <= s3_ctl_r;
    s4_phase_r       <= s3_phase_r;
    s4_port_r        <= s3_port_r;
    s4_hash_r        <= s3_hash_r;
    s4_hit_r         <= (way_hit != '0) || (s3_stash_hit_r != '0);
    s4_info_r        <= match_info;
    s4_way_hit_r     <= way_hit;
    s4_way_valid_r   <= s3_way_valid_r;
    s4_stash_hit_r   <= s3_stash_hit_r;
    s4_stash_valid_r <= s3_stash_valid_r;
  end

  // --------------------------------------------------------------------------
  // Frame result: the null-stream (DA) match wins
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (s4_valid_r && !s4_ctl_r && !s4_phase_r) begin
      da_hit_r  <= s4_hit_r;
      da_info_r <= s4_info_r;
    end
  end

  assign o_res_valid = s4_valid_r && !s4_ctl_r && s4_phase_r;
  assign o_res_port  = s4_port_r;
  assign o_res_hit   = da_hit_r || s4_hit_r;
  assign o_res_info  = da_hit_r ? da_info_r : s4_info_r;

  // --------------------------------------------------------------------------
  // Command decision
  // --------------------------------------------------------------------------
  logic               found;
  logic [ SLOT_W-1:0] hit_slot;
  logic [STASH_W-1:0] hit_stash;
  logic [        2:0] used0;
  logic [        2:0] used1;
  logic               bucket_room;
  logic               pick_sub;
  logic [  WAY_W-1:0] free_way;
  logic               stash_room;
  logic [STASH_W-1:0] free_stash;
  logic               bank_full;

  always_comb begin
    found     = (s4_way_hit_r != '0) || (s4_stash_hit_r != '0);
    hit_slot  = '0;
    hit_stash = '0;
    for (int slot = TOTAL_WAYS - 1; slot >= 0; slot--) begin
      if (s4_way_hit_r[slot]) begin
        hit_slot = SLOT_W'(slot);
      end
    end
    for (int i = STASH_DEPTH - 1; i >= 0; i--) begin
      if (s4_stash_hit_r[i]) begin
        hit_stash = STASH_W'(i);
      end
    end

    // Emptier bucket, sub-table 0 on a tie
    used0       = ones4(s4_way_valid_r[NUM_WAYS-1:0]);
    used1       = ones4(s4_way_valid_r[TOTAL_WAYS-1:NUM_WAYS]);
    bucket_room = (used0 < 3'(NUM_WAYS)) || (used1 < 3'(NUM_WAYS));
    pick_sub    = (used1 < used0);
    free_way    = '0;
    for (int way = NUM_WAYS - 1; way >= 0; way--) begin
      if (!s4_way_valid_r[(pick_sub?NUM_WAYS : 0)+way]) begin
        free_way = WAY_W'(way);
      end
    end

    stash_room = (s4_stash_valid_r != '1);
    free_stash = '0;
    for (int i = STASH_DEPTH - 1; i >= 0; i--) begin
      if (!s4_stash_valid_r[i]) begin
        free_stash = STASH_W'(i);
      end
    end

    bank_full = (count_r[cmd_bank_r] == KEY_COUNT_W'(MAX_KEYS));
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_WAIT) begin
      dec_ram_we_r    <= 1'b0;
      dec_stash_we_r  <= 1'b0;
      dec_valid_r     <= 1'b0;
      dec_inc_r       <= 1'b0;
      dec_dec_r       <= 1'b0;
      dec_slot_r      <= hit_slot;
      dec_bucket_r    <= s4_hash_r[hit_slot[SLOT_W-1]];
      dec_stash_idx_r <= hit_stash;
      dec_result_r    <= found ? RESULT_OK : RESULT_NOT_FOUND;
      dec_info_r      <= s4_info_r;
      unique case (cmd_r)
        CMD_INSERT: begin
          dec_valid_r  <= 1'b1;
          dec_result_r <= RESULT_OK;
          if (s4_way_hit_r != '0) begin
            dec_ram_we_r <= 1'b1;
          end else if (s4_stash_hit_r != '0) begin
            dec_stash_we_r <= 1'b1;
          end else if (bank_full) begin
            dec_result_r <= RESULT_FULL;
          end else if (bucket_room) begin
            dec_ram_we_r <= 1'b1;
            dec_inc_r    <= 1'b1;
            dec_slot_r   <= {pick_sub, free_way};
            dec_bucket_r <= s4_hash_r[pick_sub];
          end else if (stash_room) begin
            dec_stash_we_r  <= 1'b1;
            dec_stash_idx_r <= free_stash;
            dec_inc_r       <= 1'b1;
          end else begin
            dec_result_r <= RESULT_FULL;
          end
        end
        CMD_DELETE: begin
          dec_ram_we_r   <= (s4_way_hit_r != '0);
          dec_stash_we_r <= (s4_way_hit_r == '0) && (s4_stash_hit_r != '0);
          dec_dec_r      <= found;
        end
        default: begin
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Control sequence
  // --------------------------------------------------------------------------
  logic flip_now;
  logic restore_now;
  logic cmd_start;

  assign o_cmd_ready = (state_r == ST_IDLE) && !i_flip && !i_restore;
  assign cmd_start = i_cmd_valid && o_cmd_ready;
  assign flip_now    = (state_r == ST_IDLE) &&
                       (i_flip || (cmd_start && (i_cmd == CMD_FLIP) && !i_flip_pending));
  assign restore_now = (state_r == ST_IDLE) && i_restore && !i_flip;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= ST_INIT;
      init_done_r   <= 1'b0;
      sweep_r       <= '0;
      active_r      <= 1'b0;
      done_r        <= 1'b0;
      done_err_r    <= 1'b0;
      result_r      <= RESULT_OK;
      copy_rd_idx_r <= '0;
      copy_wr_r     <= 1'b0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        count_r[bank]       <= '0;
        stash_valid_r[bank] <= '0;
      end
    end else begin
      done_r     <= 1'b0;
      done_err_r <= 1'b0;
      copy_wr_r  <= copy_rd;
      // The new shadow bank counts as a full copy from the flip on, because
      // no command can run before the copy ends.
      if (flip_now) begin
        active_r          <= !active_r;
        count_r[active_r] <= count_r[!active_r];
      end
      if (restore_now) begin
        count_r[!active_r] <= count_r[active_r];
      end

      unique case (state_r)
        ST_INIT: begin
          sweep_r <= sweep_r + 1'b1;
          if (sweep_r == '1) begin
            state_r     <= ST_IDLE;
            init_done_r <= 1'b1;
          end
        end

        ST_IDLE: begin
          copy_rd_idx_r <= '0;
          if (flip_now || restore_now) begin
            state_r <= ST_COPY;
          end
          if (cmd_start) begin
            unique case (i_cmd)
              CMD_FLIP, CMD_INSERT, CMD_DELETE: begin
                if (i_flip_pending) begin
                  done_r     <= 1'b1;
                  done_err_r <= 1'b1;
                  result_r   <= RESULT_REFUSED;
                end else if (i_cmd == CMD_FLIP) begin
                  done_r   <= 1'b1;
                  result_r <= RESULT_OK;
                end else begin
                  state_r <= ST_LOOKUP;
                end
              end
              CMD_READ_SHADOW, CMD_READ_ACTIVE: begin
                state_r <= ST_LOOKUP;
              end
              default: begin
                done_r     <= 1'b1;
                done_err_r <= 1'b1;
              end
            endcase
          end
        end

        ST_COPY: begin
          if (copy_rd) begin
            copy_rd_idx_r <= copy_rd_idx_r + 1'b1;
          end
          if ((copy_rd_idx_r == (BUCKET_W + 1)'(NUM_BUCKETS)) && !copy_wr_r) begin
            state_r                  <= ST_IDLE;
            stash_valid_r[!active_r] <= stash_valid_r[active_r];
          end
        end

        ST_LOOKUP: begin
          if (ctl_take) begin
            state_r <= ST_WAIT;
          end
        end

        ST_WAIT: begin
          if (s4_valid_r && s4_ctl_r) begin
            state_r <= ST_APPLY;
          end
        end

        ST_APPLY: begin
          state_r  <= ST_IDLE;
          done_r   <= 1'b1;
          result_r <= dec_result_r;
          if (dec_stash_we_r) begin
            stash_valid_r[cmd_bank_r][dec_stash_idx_r] <= dec_valid_r;
          end
          if (dec_inc_r) begin
            count_r[cmd_bank_r] <= count_r[cmd_bank_r] + 1'b1;
          end else if (dec_dec_r) begin
            count_r[cmd_bank_r] <= count_r[cmd_bank_r] - 1'b1;
          end
        end

        default: begin
          state_r <= ST_IDLE;
        end
      endcase
    end
  end

  // Command operands and stash contents
  always_ff @(posedge i_clk) begin
    if (cmd_start) begin
      cmd_r      <= i_cmd;
      cmd_key_r  <= i_cmd_key;
      cmd_info_r <= i_cmd_info;
      cmd_bank_r <= (i_cmd == CMD_READ_ACTIVE) ? active_r : !active_r;
    end
    if (state_r == ST_APPLY) begin
      result_info_r <= dec_info_r;
      if (dec_stash_we_r && dec_valid_r) begin
        stash_r[cmd_bank_r][dec_stash_idx_r] <= '{key: cmd_key_r, info: cmd_info_r};
      end
    end
    if ((state_r == ST_COPY) && (copy_rd_idx_r == (BUCKET_W + 1)'(NUM_BUCKETS)) && !copy_wr_r) begin
      stash_r[!active_r] <= stash_r[active_r];
    end
  end

  always_ff @(posedge i_clk) begin
    copy_wr_idx_r <= copy_rd_idx_r[BUCKET_W-1:0];
  end

  assign o_init_done    = init_done_r;
  assign o_busy         = (state_r != ST_IDLE);
  assign o_copying      = (state_r == ST_COPY);
  assign o_cmd_done     = done_r;
  assign o_cmd_err      = done_err_r;
  assign o_cmd_result   = result_r;
  assign o_cmd_info     = result_info_r;
  assign o_count_active = count_r[active_r];
  assign o_count_shadow = count_r[!active_r];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_restore_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restore |-> !o_busy && !i_flip);
  a_flip_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flip |-> !o_busy);
  a_count_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (32'(count_r[0]) <= MAX_KEYS) && (32'(count_r[1]) <= MAX_KEYS));
  a_cmd_writes_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_APPLY) && (dec_ram_we_r || dec_stash_we_r) |-> cmd_bank_r != active_r);
  a_copy_writes_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_COPY) && copy_wr_r |-> wr_addr[0][0][TABLE_ADDR_W-1] != active_r);
  a_lookup_reads_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && !s1_ctl_r && s1_phase_r |-> $past(
      s1_valid_r && !s1_ctl_r && !s1_phase_r
  ));
  a_no_read_write_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_en && (wr_en != '0) |-> rd_addr[0][TABLE_ADDR_W-1] != wr_addr[0][0][TABLE_ADDR_W-1] ||
      state_r == ST_APPLY);
  a_unique_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s4_valid_r |-> $onehot0(
      {s4_way_hit_r, s4_stash_hit_r}
  ));
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_done |=> !o_cmd_done);
`endif

endmodule
