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
  localparam int unsigned ROW_W = NUM_WAYS * ENTRY_W;

  typedef enum logic [2:0] {
    ST_INIT,
    ST_IDLE,
    ST_COPY,
    ST_LOOKUP,
    ST_WAIT,
    ST_APPLY
  } state_e;

  function automatic logic [2:0] ones4(input logic [NUM_WAYS-1:0] bits);
    return 3'(bits[0]) + 3'(bits[1]) + 3'(bits[2]) + 3'(bits[3]);
  endfunction

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  state_e                           state_r;
  state_e                           state_nxt;
  logic                             init_done_r;
  logic          [TABLE_ADDR_W-1:0] sweep_r;
  logic                             active_r;
  logic                             active_nxt;
  logic          [ KEY_COUNT_W-1:0] count_r         [    NUM_BANKS];
  logic          [ STASH_DEPTH-1:0] stash_valid_r   [    NUM_BANKS];
  stream_key_t                      stash_key_r     [    NUM_BANKS] [STASH_DEPTH];
  stream_info_t                     stash_info_r    [    NUM_BANKS] [STASH_DEPTH];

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
  logic          [      BUCKET_W:0] copy_rd_idx_nxt;
  logic                             copy_wr_r;
  logic          [    BUCKET_W-1:0] copy_wr_idx_r;
  logic                             copy_rd;
  logic                             copy_rd_nxt;

  // --------------------------------------------------------------------------
  // Lookup pipeline
  // --------------------------------------------------------------------------
  logic                             front_busy;
  logic                             ctl_take;
  logic                             lookup_read;
  logic                             lookup_read_nxt;
  logic          [TABLE_ADDR_W-1:0] lookup_addr_nxt [NUM_SUBTABLES];
  logic          [     ENTRY_W-1:0] rd_data         [NUM_SUBTABLES] [   NUM_WAYS];
  logic                             s4_valid;
  logic                             s4_ctl;
  logic          [    BUCKET_W-1:0] s4_hash         [NUM_SUBTABLES];
  stream_info_t                     s4_info;
  logic          [  TOTAL_WAYS-1:0] s4_way_hit;
  logic          [  TOTAL_WAYS-1:0] s4_way_valid;
  logic          [ STASH_DEPTH-1:0] s4_stash_hit;
  logic          [ STASH_DEPTH-1:0] s4_stash_valid;

  assign ctl_take = (state_r == ST_LOOKUP) && !front_busy;

  // The command decision reads the match from its own fields.
  // verilator lint_off PINCONNECTEMPTY
  rbt_stream_lookup u_lookup (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_init_done        (init_done_r),
      .i_lk_valid         (i_lk_valid),
      .o_lk_ready         (o_lk_ready),
      .i_lk_port          (i_lk_port),
      .i_lk_da            (i_lk_da),
      .i_lk_sa            (i_lk_sa),
      .i_lk_vid           (i_lk_vid),
      .o_res_valid        (o_res_valid),
      .o_res_port         (o_res_port),
      .o_res_hit          (o_res_hit),
      .o_res_info         (o_res_info),
      .o_front_busy       (front_busy),
      .i_ctl_take         (ctl_take),
      .i_cmd_key          (cmd_key_r),
      .i_cmd_bank         (cmd_bank_r),
      .i_active           (active_r),
      .i_active_nxt       (active_nxt),
      .i_stash_key        (stash_key_r),
      .i_stash_info       (stash_info_r),
      .i_stash_valid      (stash_valid_r),
      .o_read_nxt         (lookup_read_nxt),
      .o_read_addr_nxt    (lookup_addr_nxt),
      .i_idle_addr_nxt    ({active_nxt, copy_rd_idx_nxt[BUCKET_W-1:0]}),
      .o_read             (lookup_read),
      .i_read_data        (rd_data),
      .o_match_valid      (s4_valid),
      .o_match_ctl        (s4_ctl),
      .o_match_hash       (s4_hash),
      .o_match_hit        (),
      .o_match_info       (s4_info),
      .o_match_way_hit    (s4_way_hit),
      .o_match_way_valid  (s4_way_valid),
      .o_match_stash_hit  (s4_stash_hit),
      .o_match_stash_valid(s4_stash_valid)
  );
  // verilator lint_on PINCONNECTEMPTY

  // --------------------------------------------------------------------------
  // Bucket RAMs, one per sub-table with the four ways side by side
  // --------------------------------------------------------------------------
  // The RAMs register their inputs, which fan out to many macros. Reads are
  // given from next-state values, so a read still returns its data in the
  // cycle after the lookup read stage. Writes reach the RAM one cycle after
  // they are given here, and no read of the written bank follows that closely.
  logic                     rd_en_nxt;
  logic [ TABLE_ADDR_W-1:0] rd_addr_nxt[NUM_SUBTABLES];
  logic [   TOTAL_WAYS-1:0] wr_en;
  logic [ TABLE_ADDR_W-1:0] wr_addr    [NUM_SUBTABLES];
  logic [      ENTRY_W-1:0] wr_data    [NUM_SUBTABLES] [NUM_WAYS];
  logic [NUM_SUBTABLES-1:0] row_wr_en;
  logic [        ROW_W-1:0] row_wr_data[NUM_SUBTABLES];
  logic [        ROW_W-1:0] row_rd_data[NUM_SUBTABLES];
  logic [        ROW_W-1:0] cmd_row_r  [NUM_SUBTABLES];
  logic                     cmd_read_r;
  logic                     cmd_data_r;

  assign copy_rd = (state_r == ST_COPY) && !lookup_read && (copy_rd_idx_r < (BUCKET_W + 1)'(NUM_BUCKETS));
  assign copy_rd_nxt = (state_nxt == ST_COPY) && !lookup_read_nxt &&
                       (copy_rd_idx_nxt < (BUCKET_W + 1)'(NUM_BUCKETS));
  assign rd_en_nxt = lookup_read_nxt || copy_rd_nxt;

  always_comb begin
    for (int sub = 0; sub < NUM_SUBTABLES; sub++) begin
      rd_addr_nxt[sub] = lookup_addr_nxt[sub];
      for (int way = 0; way < NUM_WAYS; way++) begin
        rd_data[sub][way] = row_rd_data[sub][way*ENTRY_W+:ENTRY_W];
      end
    end
  end

  always_comb begin
    for (int sub = 0; sub < NUM_SUBTABLES; sub++) begin
      wr_addr[sub] = {!active_r, copy_wr_idx_r};
      unique case (state_r)
        ST_INIT:  wr_addr[sub] = sweep_r;
        ST_APPLY: wr_addr[sub] = {cmd_bank_r, dec_bucket_r};
        default: begin
        end
      endcase
      for (int way = 0; way < NUM_WAYS; way++) begin
        wr_en[sub*NUM_WAYS+way] = 1'b0;
        wr_data[sub][way] = rd_data[sub][way];
        unique case (state_r)
          ST_INIT: begin
            wr_en[sub*NUM_WAYS+way] = i_rst_n;
            wr_data[sub][way] = '0;
          end
          ST_COPY: begin
            wr_en[sub*NUM_WAYS+way] = copy_wr_r;
          end
          ST_APPLY: begin
            wr_en[sub*NUM_WAYS+way] = dec_ram_we_r && (32'(dec_slot_r) == sub * NUM_WAYS + way);
            wr_data[sub][way] = dec_valid_r ? {1'b1, cmd_key_r, cmd_info_r} : '0;
          end
          default: begin
          end
        endcase
      end
    end
  end

  // A command writes one way of a bucket, so the other ways of the row are
  // those its own lookup read. Nothing writes the bank between that read and
  // the apply step, because commands run one at a time and copies only in
  // between.
  always_comb begin
    for (int sub = 0; sub < NUM_SUBTABLES; sub++) begin
      row_wr_en[sub] = (wr_en[sub*NUM_WAYS+:NUM_WAYS] != '0);
      for (int way = 0; way < NUM_WAYS; way++) begin
        row_wr_data[sub][way*ENTRY_W+:ENTRY_W] = wr_en[sub*NUM_WAYS+way] ?
            wr_data[sub][way] : cmd_row_r[sub][way*ENTRY_W+:ENTRY_W];
      end
    end
  end

  // The command read reaches the RAM one cycle after the hash stage takes
  // it, and its row is on the read data in the cycle after that.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_read_r <= 1'b0;
      cmd_data_r <= 1'b0;
    end else begin
      cmd_read_r <= ctl_take;
      cmd_data_r <= cmd_read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_data_r) begin
      cmd_row_r <= row_rd_data;
    end
  end

  for (genvar sub = 0; sub < NUM_SUBTABLES; sub++) begin : g_sub
    rbt_ram_1r1w #(
        .DEPTH (TABLE_DEPTH),
        .WIDTH (ROW_W),
        .ADDR_W(TABLE_ADDR_W),
        .STAGE (1'b1)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (row_wr_en[sub]),
        .i_wr_addr(wr_addr[sub]),
        .i_wr_data(row_wr_data[sub]),
        .i_rd_en  (rd_en_nxt),
        .i_rd_addr(rd_addr_nxt[sub]),
        .o_rd_data(row_rd_data[sub])
    );
  end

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
    found     = (s4_way_hit != '0) || (s4_stash_hit != '0);
    hit_slot  = '0;
    hit_stash = '0;
    for (int slot = TOTAL_WAYS - 1; slot >= 0; slot--) begin
      if (s4_way_hit[slot]) begin
        hit_slot = SLOT_W'(slot);
      end
    end
    for (int i = STASH_DEPTH - 1; i >= 0; i--) begin
      if (s4_stash_hit[i]) begin
        hit_stash = STASH_W'(i);
      end
    end

    // Emptier bucket, sub-table 0 on a tie
    used0       = ones4(s4_way_valid[NUM_WAYS-1:0]);
    used1       = ones4(s4_way_valid[TOTAL_WAYS-1:NUM_WAYS]);
    bucket_room = (used0 < 3'(NUM_WAYS)) || (used1 < 3'(NUM_WAYS));
    pick_sub    = (used1 < used0);
    free_way    = '0;
    for (int way = NUM_WAYS - 1; way >= 0; way--) begin
      if (!s4_way_valid[(pick_sub?NUM_WAYS : 0)+way]) begin
        free_way = WAY_W'(way);
      end
    end

    stash_room = (s4_stash_valid != '1);
    free_stash = '0;
    for (int i = STASH_DEPTH - 1; i >= 0; i--) begin
      if (!s4_stash_valid[i]) begin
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
      dec_bucket_r    <= s4_hash[hit_slot[SLOT_W-1]];
      dec_stash_idx_r <= hit_stash;
      dec_result_r    <= found ? RESULT_OK : RESULT_NOT_FOUND;
      dec_info_r      <= s4_info;
      unique case (cmd_r)
        CMD_INSERT: begin
          dec_valid_r  <= 1'b1;
          dec_result_r <= RESULT_OK;
          if (s4_way_hit != '0) begin
            dec_ram_we_r <= 1'b1;
          end else if (s4_stash_hit != '0) begin
            dec_stash_we_r <= 1'b1;
          end else if (bank_full) begin
            dec_result_r <= RESULT_FULL;
          end else if (bucket_room) begin
            dec_ram_we_r <= 1'b1;
            dec_inc_r    <= 1'b1;
            dec_slot_r   <= {pick_sub, free_way};
            dec_bucket_r <= s4_hash[pick_sub];
          end else if (stash_room) begin
            dec_stash_we_r  <= 1'b1;
            dec_stash_idx_r <= free_stash;
            dec_inc_r       <= 1'b1;
          end else begin
            dec_result_r <= RESULT_FULL;
          end
        end
        CMD_DELETE: begin
          dec_ram_we_r   <= (s4_way_hit != '0);
          dec_stash_we_r <= (s4_way_hit == '0) && (s4_stash_hit != '0);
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

  assign active_nxt = flip_now ? !active_r : active_r;

  // The state and the copy index are needed one cycle ahead for the RAM reads.
  always_comb begin
    state_nxt       = state_r;
    copy_rd_idx_nxt = copy_rd_idx_r;
    unique case (state_r)
      ST_INIT: begin
        if (sweep_r == '1) begin
          state_nxt = ST_IDLE;
        end
      end

      ST_IDLE: begin
        copy_rd_idx_nxt = '0;
        if (flip_now || restore_now) begin
          state_nxt = ST_COPY;
        end
        if (cmd_start) begin
          unique case (i_cmd)
            CMD_INSERT, CMD_DELETE: begin
              if (!i_flip_pending) begin
                state_nxt = ST_LOOKUP;
              end
            end
            CMD_READ_SHADOW, CMD_READ_ACTIVE: begin
              state_nxt = ST_LOOKUP;
            end
            default: begin
            end
          endcase
        end
      end

      ST_COPY: begin
        if (copy_rd) begin
          copy_rd_idx_nxt = copy_rd_idx_r + 1'b1;
        end
        if ((copy_rd_idx_r == (BUCKET_W + 1)'(NUM_BUCKETS)) && !copy_wr_r) begin
          state_nxt = ST_IDLE;
        end
      end

      ST_LOOKUP: begin
        if (ctl_take) begin
          state_nxt = ST_WAIT;
        end
      end

      ST_WAIT: begin
        if (s4_valid && s4_ctl) begin
          state_nxt = ST_APPLY;
        end
      end

      default: begin
        state_nxt = ST_IDLE;
      end
    endcase

    if (!i_rst_n) begin
      state_nxt       = ST_INIT;
      copy_rd_idx_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    state_r       <= state_nxt;
    copy_rd_idx_r <= copy_rd_idx_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      sweep_r     <= '0;
      active_r    <= 1'b0;
      done_r      <= 1'b0;
      done_err_r  <= 1'b0;
      result_r    <= RESULT_OK;
      copy_wr_r   <= 1'b0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        count_r[bank]       <= '0;
        stash_valid_r[bank] <= '0;
      end
    end else begin
      done_r     <= 1'b0;
      done_err_r <= 1'b0;
      copy_wr_r  <= copy_rd;
      active_r   <= active_nxt;
      // The new shadow bank counts as a full copy from the flip on, because
      // no command can run before the copy ends.
      if (flip_now) begin
        count_r[active_r] <= count_r[!active_r];
      end
      if (restore_now) begin
        count_r[!active_r] <= count_r[active_r];
      end

      unique case (state_r)
        ST_INIT: begin
          sweep_r <= sweep_r + 1'b1;
          if (sweep_r == '1) begin
            init_done_r <= 1'b1;
          end
        end

        ST_IDLE: begin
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
                end
              end
              CMD_READ_SHADOW, CMD_READ_ACTIVE: begin
              end
              default: begin
                done_r     <= 1'b1;
                done_err_r <= 1'b1;
              end
            endcase
          end
        end

        ST_COPY: begin
          if ((copy_rd_idx_r == (BUCKET_W + 1)'(NUM_BUCKETS)) && !copy_wr_r) begin
            stash_valid_r[!active_r] <= stash_valid_r[active_r];
          end
        end

        ST_APPLY: begin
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
        stash_key_r[cmd_bank_r][dec_stash_idx_r]  <= cmd_key_r;
        stash_info_r[cmd_bank_r][dec_stash_idx_r] <= cmd_info_r;
      end
    end
    if ((state_r == ST_COPY) && (copy_rd_idx_r == (BUCKET_W + 1)'(NUM_BUCKETS)) && !copy_wr_r) begin
      stash_key_r[!active_r]  <= stash_key_r[active_r];
      stash_info_r[!active_r] <= stash_info_r[active_r];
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
      (state_r == ST_COPY) && copy_wr_r |-> wr_addr[0][TABLE_ADDR_W-1] != active_r);
  // Reads and writes given in one cycle reach the RAMs together.
  a_no_read_write_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_en_nxt && (wr_en != '0) |->
      rd_addr_nxt[0][TABLE_ADDR_W-1] != wr_addr[0][TABLE_ADDR_W-1] || state_r == ST_APPLY);
  // The row merged by the apply step is the one its own command read. The
  // read is issued at the take, so a write given in that cycle or later
  // leaves the row stale.
  logic                    row_fresh_r;
  logic [TABLE_ADDR_W-1:0] row_addr_r  [NUM_SUBTABLES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_fresh_r <= 1'b0;
    end else if (ctl_take) begin
      row_fresh_r <= (row_wr_en == '0);
    end else if (row_wr_en != '0) begin
      row_fresh_r <= 1'b0;
    end
    if (ctl_take) begin
      row_addr_r <= rd_addr_nxt;
    end
  end

  a_apply_row_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_APPLY) && (row_wr_en != '0) |-> row_fresh_r);
  a_apply_row_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_APPLY) && row_wr_en[dec_slot_r[SLOT_W-1]] |->
      wr_addr[dec_slot_r[SLOT_W-1]] == row_addr_r[dec_slot_r[SLOT_W-1]]);

  // Kept row against the lookup result
  localparam int unsigned INFO_W = $bits(stream_info_t);

  logic [TOTAL_WAYS-1:0] row_valid;
  logic [TOTAL_WAYS-1:0] row_hit;

  always_comb begin
    for (int sub = 0; sub < NUM_SUBTABLES; sub++) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        row_valid[sub*NUM_WAYS+way] = cmd_row_r[sub][way*ENTRY_W+ENTRY_W-1];
        row_hit[sub*NUM_WAYS+way] = row_valid[sub*NUM_WAYS+way] &&
            (cmd_row_r[sub][way*ENTRY_W+INFO_W+:KEY_W] == KEY_W'(cmd_key_r));
      end
    end
  end

  a_cmd_row_matches_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_WAIT) && s4_valid && s4_ctl |->
      (row_valid == s4_way_valid) && (row_hit == s4_way_hit));
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_done |=> !o_cmd_done);
`endif

endmodule
