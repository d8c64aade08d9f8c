// ============================================================================
// rbt_psfp_sgate_pick.sv : stream gate sequencer job pick
// ============================================================================
module rbt_psfp_sgate_pick
  import rbt_pkg::*;
  import rbt_psfp_pkg::*;
  import rbt_psfp_sgate_pkg::*;
(
    input sg_job_e                  i_job_kind,
    input logic    [NUM_SGATES-1:0] i_need,
    input logic    [NUM_SGATES-1:0] i_busy,
    input logic    [NUM_SGATES-1:0] i_restart,
    input logic    [NUM_SGATES-1:0] i_copy,

    input logic               i_job_valid,
    input logic [SGATE_W-1:0] i_job_gate,

    output logic               o_found,
    output logic [SGATE_W-1:0] o_gate,
    output job_e               o_job
);

  // --------------------------------------------------------------------------
  // Restarts, then registers, then copies
  // --------------------------------------------------------------------------
  // Next edges have a pipeline of their own. A register job waits while its
  // own gate has list work queued or in the edge pipeline, and one that
  // takes the admin bank also waits for the copy of its gate. Register jobs
  // go ahead of copies, so that the copies after a swap of many gates do not
  // hold every register access. Within a kind the lowest gate wins.
  always_comb begin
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
    if (i_job_valid && !i_need[i_job_gate] && !i_busy[i_job_gate] && !i_restart[i_job_gate]
        && !(i_copy[i_job_gate] && (i_job_kind inside {SG_JOB_READ_ADMIN, SG_JOB_WRITE_ADMIN,
                                                       SG_JOB_COMMIT}))) begin
      o_found = 1'b1;
      o_gate  = i_job_gate;
      o_job   = JOB_REG;
    end
    for (int g = NUM_SGATES - 1; g >= 0; g--) begin
      if (i_restart[g]) begin
        o_found = 1'b1;
        o_gate  = SGATE_W'(g);
        o_job   = JOB_RESTART;
      end
    end
  end

endmodule
