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

  assign o_hash0 = crc(i_key, HASH0_POLY);
  assign o_hash1 = crc(i_key, HASH1_POLY);

endmodule
