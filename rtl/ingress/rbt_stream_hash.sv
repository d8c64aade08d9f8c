// ============================================================================
// rbt_stream_hash.sv : two CRC bucket hashes of a stream key
// ============================================================================
module rbt_stream_hash
  import rbt_pkg::*;
  import rbt_ingress_pkg::*;
(
    input  stream_key_t                i_key,
    output logic        [BUCKET_W-1:0] o_hash0,
    output logic        [BUCKET_W-1:0] o_hash1
);

  // Key bits enter most significant first with a zero start value. The loop
  // unrolls into one XOR tree per hash bit.
  function automatic logic [BUCKET_W-1:0] crc(input logic [KEY_W-1:0] data,
                                              input logic [BUCKET_W-1:0] poly);
    logic [BUCKET_W-1:0] state;
    logic                feedback;
    state = '0;
    for (int i = KEY_W - 1; i >= 0; i--) begin
      feedback = state[BUCKET_W-1] ^ data[i];
      state    = {state[BUCKET_W-2:0], 1'b0} ^ (feedback ? poly : '0);
    end
    return state;
  endfunction

  // The CRC is linear with a zero start, so each hash bit is the parity of
  // the key bits whose own CRC sets it. Written as one reduction per bit, the
  // trees are balanced and do not follow the serial order of the loop.
  function automatic logic [BUCKET_W-1:0][KEY_W-1:0] crc_matrix(input logic [BUCKET_W-1:0] poly);
    logic [BUCKET_W-1:0][KEY_W-1:0] matrix;
    logic [BUCKET_W-1:0]            column;
    for (int i = 0; i < KEY_W; i++) begin
      column = crc(KEY_W'(1) << i, poly);
      for (int b = 0; b < BUCKET_W; b++) begin
        matrix[b][i] = column[b];
      end
    end
    return matrix;
  endfunction

  localparam logic [BUCKET_W-1:0][KEY_W-1:0] MATRIX0 = crc_matrix(HASH0_POLY);
  localparam logic [BUCKET_W-1:0][KEY_W-1:0] MATRIX1 = crc_matrix(HASH1_POLY);

  always_comb begin
    for (int b = 0; b < BUCKET_W; b++) begin
      o_hash0[b] = ^(KEY_W'(i_key) & MATRIX0[b]);
      o_hash1[b] = ^(KEY_W'(i_key) & MATRIX1[b]);
    end
  end

endmodule
