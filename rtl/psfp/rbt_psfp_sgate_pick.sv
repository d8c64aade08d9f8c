// ============================================================================
// rbt_psfp_sgate_pick.sv : stream gate sequencer job pick
// ============================================================================
module rbt_psfp_sgate_pick
  import rbt_pkg::*;
  import rbt_psfp_pkg::*;
  import rbt_psfp_sgate_pkg::*;
(
    input logic [NUM_SGATES-1:0] i_need,
    input logic [NUM_SGATES-1:0] i_restart,
    input logic [NUM_SGATES-1:0] i_copy,

    input logic               i_job_valid,
    input logic [SGATE_W-1:0] i_job_gate,

    output logic               o_found,
    output logic [SGATE_W-1:0] o_gate,
    output job_e               o_job,
    output logic [SGATE_W-1:0] o_list_gate
);

  logic [NUM_SGATES-1:0] want_next;

  // --------------------------------------------------------------------------
  // Next edges, then restarts, then copies, then registers
  // --------------------------------------------------------------------------
  // Next edges go first, so that a restart job delays the edges of running
  // gates by at most its own length. Within a kind the lowest gate wins.
  always_comb begin
    for (int g = 0; g < NUM_SGATES; g++) begin
      want_next[g] = i_need[g] && !i_restart[g];
    end
    o_found = 1'b0;
    o_gate  = '0;
    o_job   = JOB_NONE;
    for (int g = NUM_SGATES - 1; g >= 0; g--) begin
      if (i_copy[g]) begin
        o_found = 1'b1;
        o_gate  = SGATE_W'(g);
        o_job   = JOB_COPY;
      end
    end
    for (int g = NUM_SGATES - 1; g >= 0; g--) begin
      if (i_restart[g]) begin
        o_found = 1'b1;
        o_gate  = SGATE_W'(g);
        o_job   = JOB_RESTART;
      end
    end
    for (int g = NUM_SGATES - 1; g >= 0; g--) begin
      if (want_next[g]) begin
        o_found = 1'b1;
        o_gate  = SGATE_W'(g);
        o_job   = JOB_NEXT;
      end
    end

    // Register jobs wait while the same gate has list work queued. The gate
    // of the list work is given apart, so that the kind of its last edge is
    // read without the register request in the path.
    o_list_gate = o_gate;
    if (!o_found && i_job_valid && !i_need[i_job_gate] && !i_copy[i_job_gate]
        && !i_restart[i_job_gate]) begin
      o_found = 1'b1;
      o_gate  = i_job_gate;
      o_job   = JOB_REG;
    end
  end

endmodule
