// ============================================================================
// rbt_stream_lookup.sv : stream table lookup pipeline
// ============================================================================
module rbt_stream_lookup
  import rbt_pkg::*;
  import rbt_ingress_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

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

    // command keys, taken when no frame holds the front slot
    output logic        o_front_busy,
    input  logic        i_ctl_take,
    input  stream_key_t i_cmd_key,
    input  logic        i_cmd_bank,

    // banks and stash
    input logic                           i_active,
    input logic                           i_active_nxt,
    input stream_key_t                    i_stash_key  [NUM_BANKS][STASH_DEPTH],
    input stream_info_t                   i_stash_info [NUM_BANKS][STASH_DEPTH],
    input logic         [STASH_DEPTH-1:0] i_stash_valid[NUM_BANKS],

    // bucket reads, given one cycle ahead of the read
    output logic                    o_read_nxt,
    output logic [TABLE_ADDR_W-1:0] o_read_addr_nxt[NUM_SUBTABLES],
    input  logic [TABLE_ADDR_W-1:0] i_idle_addr_nxt,
    output logic                    o_read,
    input  logic [     ENTRY_W-1:0] i_read_data    [NUM_SUBTABLES][NUM_WAYS],

    // match of a command key
    output logic                                      o_match_valid,
    output logic                                      o_match_ctl,
    output logic         [              BUCKET_W-1:0] o_match_hash       [NUM_SUBTABLES],
    output logic                                      o_match_hit,
    output stream_info_t                              o_match_info,
    output logic         [NUM_SUBTABLES*NUM_WAYS-1:0] o_match_way_hit,
    output logic         [NUM_SUBTABLES*NUM_WAYS-1:0] o_match_way_valid,
    output logic         [           STASH_DEPTH-1:0] o_match_stash_hit,
    output logic         [           STASH_DEPTH-1:0] o_match_stash_valid
);

  localparam int unsigned TOTAL_WAYS = NUM_SUBTABLES * NUM_WAYS;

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

  // --------------------------------------------------------------------------
  // Front slot: a frame holds the hash stage for its DA and SA keys
  // --------------------------------------------------------------------------
  logic              fr_valid_r;
  logic              fr_phase_r;
  logic [PORT_W-1:0] fr_port_r;
  logic [ MAC_W-1:0] fr_da_r;
  logic [ MAC_W-1:0] fr_sa_r;
  logic [ VID_W-1:0] fr_vid_r;

  assign o_lk_ready   = i_init_done && (!fr_valid_r || fr_phase_r);
  assign o_front_busy = fr_valid_r;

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

  // The key registers load whenever the slot can take a frame, valid or not,
  // so the arbiter's late valid does not reach their enables.
  always_ff @(posedge i_clk) begin
    if (o_lk_ready) begin
      fr_port_r <= i_lk_port;
      fr_da_r   <= i_lk_da;
      fr_sa_r   <= i_lk_sa;
      fr_vid_r  <= i_lk_vid;
    end
  end

  // --------------------------------------------------------------------------
  // Hash stage: lookups first, a command key in free cycles
  // --------------------------------------------------------------------------
  stream_key_t                hash_key;
  stream_key_t                da_key;
  stream_key_t                sa_key;
  logic        [BUCKET_W-1:0] hash     [NUM_SUBTABLES];
  logic        [BUCKET_W-1:0] da_hash  [NUM_SUBTABLES];
  logic        [BUCKET_W-1:0] sa_hash  [NUM_SUBTABLES];
  logic        [BUCKET_W-1:0] cmd_hash [NUM_SUBTABLES];
  logic                       bank_nxt;

  always_comb begin
    if (fr_valid_r) begin
      hash_key.kind = fr_phase_r ? KIND_SOURCE : KIND_NULL;
      hash_key.mac  = fr_phase_r ? fr_sa_r : fr_da_r;
      hash_key.vid  = fr_vid_r;
    end else begin
      hash_key = i_cmd_key;
    end
  end

  // Each key has its own hash, so the key choice acts on eight bits and not
  // in front of the XOR trees, which feed the staged RAM addresses.
  assign da_key = '{kind: KIND_NULL, mac: fr_da_r, vid: fr_vid_r};
  assign sa_key = '{kind: KIND_SOURCE, mac: fr_sa_r, vid: fr_vid_r};

  rbt_stream_hash u_da_hash (
      .i_key  (da_key),
      .o_hash0(da_hash[0]),
      .o_hash1(da_hash[1])
  );

  rbt_stream_hash u_sa_hash (
      .i_key  (sa_key),
      .o_hash0(sa_hash[0]),
      .o_hash1(sa_hash[1])
  );

  rbt_stream_hash u_cmd_hash (
      .i_key  (i_cmd_key),
      .o_hash0(cmd_hash[0]),
      .o_hash1(cmd_hash[1])
  );

  always_comb begin
    for (int sub = 0; sub < NUM_SUBTABLES; sub++) begin
      if (!fr_valid_r) begin
        hash[sub] = cmd_hash[sub];
      end else if (fr_phase_r) begin
        hash[sub] = sa_hash[sub];
      end else begin
        hash[sub] = da_hash[sub];
      end
    end
  end

  // A frame reads both keys from the bank that is active when its DA key is
  // read, so a flip between the two keys cannot split the frame. The SA key
  // is hashed one cycle after the DA key, when that bank is already active_r.
  assign bank_nxt   = !fr_valid_r ? i_cmd_bank : (fr_phase_r ? i_active : i_active_nxt);
  assign o_read_nxt = i_rst_n && (fr_valid_r || i_ctl_take);

  // The frame hashes are the deepest input of the RAM address, so the frame
  // choice is made last, ahead of the command and the idle address.
  always_comb begin
    for (int sub = 0; sub < NUM_SUBTABLES; sub++) begin
      if (fr_valid_r && i_rst_n) begin
        o_read_addr_nxt[sub] = fr_phase_r ? {i_active, sa_hash[sub]} : {i_active_nxt, da_hash[sub]};
      end else if (o_read_nxt) begin
        o_read_addr_nxt[sub] = {i_cmd_bank, cmd_hash[sub]};
      end else begin
        o_read_addr_nxt[sub] = i_idle_addr_nxt;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read stage
  // --------------------------------------------------------------------------
  logic                       s1_valid_r;
  logic                       s1_ctl_r;
  logic                       s1_phase_r;
  logic        [  PORT_W-1:0] s1_port_r;
  stream_key_t                s1_key_r;
  logic        [BUCKET_W-1:0] s1_hash_r  [NUM_SUBTABLES];
  logic                       s1_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= fr_valid_r || i_ctl_take;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_ctl_r   <= !fr_valid_r;
    s1_phase_r <= fr_phase_r;
    s1_port_r  <= fr_port_r;
    s1_key_r   <= hash_key;
    s1_hash_r  <= hash;
    s1_bank_r  <= bank_nxt;
  end

  assign o_read = s1_valid_r;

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
    s2_bank_r        <= s1_bank_r;
    s2_hash_r        <= s1_hash_r;
    s2_stash_valid_r <= i_stash_valid[s1_bank_r];
    for (int i = 0; i < STASH_DEPTH; i++) begin
      s2_stash_eq_r[i] <= chunk_equal(i_stash_key[s1_bank_r][i], s1_key_r);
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
      stash_info   = stash_info | (stash_hit[i] ? i_stash_info[s2_bank_r][i] : '0);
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
        entry = table_entry_t'(i_read_data[sub][way]);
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

  assign o_match_valid       = s4_valid_r;
  assign o_match_ctl         = s4_ctl_r;
  assign o_match_hash        = s4_hash_r;
  assign o_match_hit         = s4_hit_r;
  assign o_match_info        = s4_info_r;
  assign o_match_way_hit     = s4_way_hit_r;
  assign o_match_way_valid   = s4_way_valid_r;
  assign o_match_stash_hit   = s4_stash_hit_r;
  assign o_match_stash_valid = s4_stash_valid_r;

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
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_lookup_reads_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && !s1_ctl_r && s1_phase_r |-> $past(
      s1_valid_r && !s1_ctl_r && !s1_phase_r
  ));
  a_frame_keeps_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && !s1_ctl_r && s1_phase_r |-> s1_bank_r == $past(
      s1_bank_r
  ));
  a_unique_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s4_valid_r |-> $onehot0(
      {s4_way_hit_r, s4_stash_hit_r}
  ));
`endif

endmodule
