// ============================================================================
// rbt_psfp_sgate_next.sv : stream gate next-edge pipeline
// ============================================================================
module rbt_psfp_sgate_next
  import rbt_pkg::*;
  import rbt_psfp_pkg::*;
  import rbt_psfp_sgate_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_time_step,

    // per-gate requests and state
    input logic     [NUM_SGATES-1:0] i_need,
    input logic     [NUM_SGATES-1:0] i_restart,
    input logic     [NUM_SGATES-1:0] i_hold,
    input sg_edge_e [NUM_SGATES-1:0] i_applied,
    input sg_slot_t [NUM_SGATES-1:0] i_slot,
    input logic     [NUM_SGATES-1:0] i_pending,
    input logic     [NUM_SGATES-1:0] i_promote,
    input logic     [NUM_SGATES-1:0] i_bank,

    output logic                  o_issue,
    output logic [   SGATE_W-1:0] o_issue_gate,
    output logic [NUM_SGATES-1:0] o_busy,

    // context RAM, read at the issue and written in stage 6
    output logic                  o_ctx_rd,
    output logic    [SGATE_W-1:0] o_ctx_rd_addr,
    input  sg_ctx_t               i_ctx_rdata,
    output logic                  o_ctx_wr,
    output logic    [SGATE_W-1:0] o_ctx_wr_addr,
    output sg_ctx_t               o_ctx_wdata,

    // entry RAM banks, read in stages 0 and 5
    output logic      [                  1:0] o_ent_rd,
    output logic      [SGATE_W+SG_SLOT_W-1:0] o_ent_rd_addr,
    input  sg_entry_t                         i_ent_rdata  [2],

    // next edge of the gate in stage 6
    output logic                      o_set,
    output logic        [SGATE_W-1:0] o_set_gate,
    output logic        [ TIME_W-1:0] o_edge,
    output sg_edge_e                  o_kind,
    output sg_slot_t                  o_slot,
    output gate_state_t               o_state
);

  localparam int unsigned HALF_W = SQ_HALF_W;
  localparam int unsigned OFF_W = SQ_OFF_W;

  // One record per job, passed down the stages. Fields are filled as the
  // stages compute them.
  typedef struct packed {
    logic               gate_valid;
    logic [SGATE_W-1:0] gate;
    sg_edge_e           kind;
    sg_slot_t           slot;
    logic               pending;
    logic               promote;
    logic               bank;
    sg_ctx_t            ctx;
    logic [TIME_W-1:0]  start;
    logic [OFF_W-1:0]   fin;
    logic [HALF_W:0]    cend_lo;
    logic [OFF_W-1:0]   reach;
    logic [HALF_W:0]    ch_lo;
    logic [TIME_W-1:0]  cend;
    logic               cswap;
    logic [TIME_W-1:0]  diff;
    logic               neg;
    logic [HALF_W:0]    fin_lo;
    logic [TIME_W-1:0]  edge_at;
    logic               entry_first;
  } job_t;

  localparam int unsigned STAGES = 7;

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------
  job_t                      stage_r      [STAGES];
  job_t                      stage_nxt    [STAGES];
  logic                      parity_r;
  logic     [NUM_SGATES-1:0] busy_r;
  logic     [NUM_SGATES-1:0] eligible;
  logic     [NUM_SGATES-1:0] above;
  logic                      pick_valid_r;
  logic     [   SGATE_W-1:0] pick_gate_r;
  logic                      pick_valid;
  logic     [   SGATE_W-1:0] pick_gate;
  logic     [   SGATE_W-1:0] next_ptr_r;
  logic                      issue;
  logic                      read_bank;
  sg_slot_t                  read_slot;

  // --------------------------------------------------------------------------
  // Round-robin pick
  // --------------------------------------------------------------------------
  // The pick is made in the cycle before an issue cycle, from gates that
  // have applied an edge and are held neither by a restart nor by the control
  // sequencer. Each gate has at most one request or job, so a request waits
  // for at most the other 63.
  always_comb begin
    for (int g = 0; g < NUM_SGATES; g++) begin
      eligible[g] = i_need[g] && !i_restart[g] && !i_hold[g] && !busy_r[g];
      above[g]    = eligible[g] && (SGATE_W'(g) >= next_ptr_r);
    end
    pick_valid = 1'b0;
    pick_gate  = '0;
    for (int g = NUM_SGATES - 1; g >= 0; g--) begin
      if (eligible[g]) begin
        pick_valid = 1'b1;
        pick_gate  = SGATE_W'(g);
      end
    end
    for (int g = NUM_SGATES - 1; g >= 0; g--) begin
      if (above[g]) begin
        pick_gate = SGATE_W'(g);
      end
    end
  end

  // Jobs issue on even cycles only, so that the context RAM is read on even
  // and written on odd cycles, and the two entry reads of the jobs in flight
  // never meet.
  assign issue = !parity_r && pick_valid_r && !i_time_step && i_need[pick_gate_r]
               && !i_hold[pick_gate_r] && !i_restart[pick_gate_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parity_r     <= 1'b0;
      pick_valid_r <= 1'b0;
      pick_gate_r  <= '0;
      next_ptr_r   <= '0;
    end else begin
      parity_r     <= !parity_r;
      pick_valid_r <= pick_valid && parity_r;
      pick_gate_r  <= pick_gate;
      if (issue) begin
        next_ptr_r <= pick_gate_r + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stages
  // --------------------------------------------------------------------------
  always_comb begin
    job_t                 job;
    sg_ctx_t              loaded;
    logic    [HALF_W-1:0] hi_diff;
    logic    [ OFF_W-1:0] base_fin;
    // The carry out of a high half is not used.
    /* verilator lint_off UNUSEDSIGNAL */
    logic    [  HALF_W:0] sum;
    /* verilator lint_on UNUSEDSIGNAL */

    for (int s = 0; s < STAGES; s++) begin
      stage_nxt[s] = '0;
    end
    hi_diff        = '0;
    base_fin       = '0;
    sum            = '0;

    // 0: context read, gate state taken
    job            = '0;
    job.gate_valid = issue;
    job.gate       = pick_gate_r;
    job.kind       = i_applied[pick_gate_r];
    job.slot       = i_slot[pick_gate_r];
    job.pending    = i_pending[pick_gate_r];
    job.promote    = i_promote[pick_gate_r];
    job.bank       = i_bank[pick_gate_r];
    stage_nxt[0]   = job;

    // 1: context loaded, start of the cycle or entry, entry read
    job            = stage_r[0];
    loaded         = i_ctx_rdata;
    if (job.promote) begin
      loaded.oper = loaded.pend;
    end
    job.ctx = loaded;
    job.start = (job.kind == SG_EDGE_ENTRY) ? loaded.start : loaded.cycle_end;
    stage_nxt[1] = job;

    // 2: entry end in the cycle, cycle end and change distance low halves
    job = stage_r[1];
    base_fin = (job.kind == SG_EDGE_ENTRY) ? job.ctx.fin : '0;
    sum = add_cs(base_fin[HALF_W-1:0], HALF_W'(i_ent_rdata[job.bank].gap), 1'b0);
    job.fin = {base_fin[HALF_W] ^ sum[HALF_W], sum[HALF_W-1:0]};
    job.cend_lo = add_cs(job.start[HALF_W-1:0], job.ctx.oper.cycle, 1'b0);
    job.reach = add_cs(job.ctx.oper.cycle, job.ctx.oper.ext, 1'b0);
    job.ch_lo = sub_cs(job.ctx.change[HALF_W-1:0], job.start[HALF_W-1:0], 1'b0);
    stage_nxt[2] = job;

    // 3: high halves, entry end low half
    job = stage_r[2];
    sum = add_cs(job.start[TIME_W-1:HALF_W], '0, job.cend_lo[HALF_W]);
    job.cend = {sum[HALF_W-1:0], job.cend_lo[HALF_W-1:0]};
    {job.neg, hi_diff} =
        sub_cs(job.ctx.change[TIME_W-1:HALF_W], job.start[TIME_W-1:HALF_W], job.ch_lo[HALF_W]);
    job.diff = {hi_diff, job.ch_lo[HALF_W-1:0]};
    job.fin_lo = add_cs(job.start[HALF_W-1:0], job.fin[HALF_W-1:0], 1'b0);
    stage_nxt[3] = job;

    // 4: cycle end decided, entry end as a time
    // An entry end keeps the stored cycle end unless a change is pending. A
    // change ends the cycle when it lies in it, or when the next cycle would
    // start less than the extension before it.
    job = stage_r[3];
    if (job.kind == SG_EDGE_ENTRY && !job.pending) begin
      job.cend  = job.ctx.cycle_end;
      job.cswap = job.ctx.cycle_swap;
    end else begin
      job.cswap = 1'b0;
      if (job.pending && (job.neg || (job.diff[TIME_W-1:HALF_W] == '0
                                      && (job.diff[HALF_W-1:0] <= job.ctx.oper.cycle
                                          || {1'b0, job.diff[HALF_W-1:0]} < job.reach)))) begin
        job.cend  = job.ctx.change;
        job.cswap = 1'b1;
      end
    end
    job.edge_at = {
      job.start[TIME_W-1:HALF_W] + HALF_W'(job.fin[OFF_W-1:HALF_W]) + HALF_W'(job.fin_lo[HALF_W]),
      job.fin_lo[HALF_W-1:0]
    };
    stage_nxt[4] = job;

    // 5: the earlier of the entry end and the cycle end
    job = stage_r[4];
    job.entry_first = ({1'b0, job.slot} + 1'b1 < job.ctx.oper.len)
                    && (job.cswap || job.fin < OFF_W'(job.ctx.oper.cycle))
                    && (job.edge_at < job.cend);
    stage_nxt[5] = job;

    // 6: entry read of the state that the next edge brings
    job = stage_r[5];
    if (!job.entry_first) begin
      job.edge_at = job.cend;
    end
    stage_nxt[6] = job;

    // A time step drops every job in flight.
    if (i_time_step) begin
      for (int s = 0; s < STAGES; s++) begin
        stage_nxt[s].gate_valid = 1'b0;
      end
    end
  end

  // Only the valid flags are reset, the job data follows them.
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < STAGES; s++) begin
      stage_r[s] <= stage_nxt[s];
      if (!i_rst_n) begin
        stage_r[s].gate_valid <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Gates in flight
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_time_step) begin
      busy_r <= '0;
    end else begin
      if (issue) begin
        busy_r[pick_gate_r] <= 1'b1;
      end
      if (stage_r[6].gate_valid) begin
        busy_r[stage_r[6].gate] <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // RAM ports and results
  // --------------------------------------------------------------------------
  assign read_bank = stage_r[5].entry_first ? stage_r[5].bank : stage_r[5].bank ^ stage_r[5].cswap;
  assign read_slot = stage_r[5].entry_first ? stage_r[5].slot + 1'b1 : '0;

  always_comb begin
    o_ent_rd      = '0;
    o_ent_rd_addr = {stage_r[0].gate, stage_r[0].slot};
    if (stage_r[0].gate_valid) begin
      o_ent_rd[stage_r[0].bank] = 1'b1;
    end
    if (stage_r[5].gate_valid) begin
      o_ent_rd[read_bank] = 1'b1;
      o_ent_rd_addr       = {stage_r[5].gate, read_slot};
    end
  end

  assign o_issue       = issue;
  assign o_issue_gate  = pick_gate_r;
  assign o_busy        = busy_r;
  assign o_ctx_rd      = issue;
  assign o_ctx_rd_addr = pick_gate_r;

  always_comb begin
    o_ctx_wdata            = stage_r[6].ctx;
    o_ctx_wdata.start      = stage_r[6].start;
    o_ctx_wdata.fin        = stage_r[6].fin;
    o_ctx_wdata.cycle_end  = stage_r[6].cend;
    o_ctx_wdata.cycle_swap = stage_r[6].cswap;
  end

  assign o_ctx_wr = stage_r[6].gate_valid;
  assign o_ctx_wr_addr = stage_r[6].gate;
  assign o_set = stage_r[6].gate_valid;
  assign o_set_gate = stage_r[6].gate;
  assign o_edge = stage_r[6].edge_at;
  assign o_kind        = stage_r[6].entry_first ? SG_EDGE_ENTRY
                       : (stage_r[6].cswap ? SG_EDGE_SWAP : SG_EDGE_CYCLE);
  assign o_slot = stage_r[6].entry_first ? stage_r[6].slot + 1'b1 : '0;
  assign o_state       = i_ent_rdata[stage_r[6].entry_first ? stage_r[6].bank
                                                            : stage_r[6].bank ^ stage_r[6].cswap].state;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_issue_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_issue |-> !parity_r);
  a_ctx_write_odd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ctx_wr |-> parity_r);
  a_one_entry_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(stage_r[0].gate_valid && stage_r[5].gate_valid));
  a_one_job_per_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_issue |-> !busy_r[o_issue_gate]);
  a_entry_before_cycle_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_r[6].gate_valid && stage_r[6].entry_first |-> stage_r[6].edge_at < stage_r[6].cend);
`endif

endmodule
