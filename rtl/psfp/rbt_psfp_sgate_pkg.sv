// ============================================================================
// rbt_psfp_sgate_pkg.sv : stream gate sequencer states and list context
// ============================================================================
package rbt_psfp_sgate_pkg;
  import rbt_pkg::*;
  import rbt_psfp_pkg::*;

  localparam int unsigned SQ_HALF_W = TIME_W / 2;
  localparam int unsigned SQ_OFF_W = INTERVAL_W + 1;
  localparam int unsigned SQ_COUNT = 35;

  typedef enum logic [2:0] {
    JOB_NONE,
    JOB_PLACE,
    JOB_RESTART,
    JOB_COPY,
    JOB_REG
  } job_e;

  typedef enum logic [5:0] {
    SQ_SWEEP,
    SQ_IDLE,
    SQ_START,
    SQ_CTX,
    SQ_CE_LO,
    SQ_CE_HI,
    SQ_CH_DECIDE,
    SQ_EE_LO,
    SQ_EE_HI,
    SQ_PICK,
    SQ_PAY,
    SQ_RS_LO,
    SQ_RS_HI,
    SQ_RS_DIV,
    SQ_RS_POS,
    SQ_RS_CS_LO,
    SQ_RS_CS_HI,
    SQ_RS_EX_LO,
    SQ_RS_EX_HI,
    SQ_RS_EX_SET,
    SQ_WALK_RD,
    SQ_WALK_ADD,
    SQ_WALK_CMP,
    SQ_CM_LO,
    SQ_CM_HI,
    SQ_CM_DIV,
    SQ_CM_BACK_LO,
    SQ_CM_BACK_HI,
    SQ_CM_FWD,
    SQ_CM_READ,
    SQ_CM_LOAD,
    SQ_CM_PLACE,
    SQ_COPY_RD,
    SQ_COPY_WR,
    SQ_REG_DATA
  } seq_e;

  // list context of one gate
  typedef struct packed {
    sg_admin_t           oper;
    sg_admin_t           pend;
    logic [TIME_W-1:0]   change;
    logic [TIME_W-1:0]   start;       // current cycle start
    logic [SQ_OFF_W-1:0] fin;         // current entry end in the cycle
    logic [TIME_W-1:0]   cycle_end;   // end of the current cycle, or the change
    logic                cycle_swap;  // the current cycle ends with the change
  } sg_ctx_t;

  // a >= b on times, as a balanced tree of greater and equal terms. Written
  // out, because the stream gates compare the time straight from the chip
  // input, where a carry chain missed the clock.
  function automatic logic time_ge(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b);
    logic [TIME_W-1:0] gt;
    logic [TIME_W-1:0] eq;
    for (int i = 0; i < TIME_W; i++) begin
      gt[i] = a[i] & ~b[i];
      eq[i] = ~(a[i] ^ b[i]);
    end
    for (int span = 1; span < TIME_W; span *= 2) begin
      for (int i = 0; i < TIME_W; i += 2 * span) begin
        gt[i] = gt[i+span] | (eq[i+span] & gt[i]);
        eq[i] = eq[i+span] & eq[i];
      end
    end
    return gt[0] | eq[0];
  endfunction

  // Sums and differences of half times with their carry or borrow out, as two
  // 16-bit halves with the upper half selected by the lower carry. Synthesis
  // builds plain adders as ripple chains, which missed the clock at 32 bits.
  function automatic logic [SQ_HALF_W:0] add_cs(input logic [SQ_HALF_W-1:0] a,
                                                input logic [SQ_HALF_W-1:0] b, input logic cin);
    localparam int unsigned Q = SQ_HALF_W / 2;
    logic [Q:0] low;
    logic [Q:0] high0;
    logic [Q:0] high1;
    low   = {1'b0, a[Q-1:0]} + {1'b0, b[Q-1:0]} + (Q + 1)'(cin);
    high0 = {1'b0, a[SQ_HALF_W-1:Q]} + {1'b0, b[SQ_HALF_W-1:Q]};
    high1 = {1'b0, a[SQ_HALF_W-1:Q]} + {1'b0, b[SQ_HALF_W-1:Q]} + (Q + 1)'(1);
    return low[Q] ? {high1, low[Q-1:0]} : {high0, low[Q-1:0]};
  endfunction

  // a - b - bin, with the borrow out on top
  function automatic logic [SQ_HALF_W:0] sub_cs(input logic [SQ_HALF_W-1:0] a,
                                                input logic [SQ_HALF_W-1:0] b, input logic bin);
    logic [SQ_HALF_W:0] sum;
    sum = add_cs(a, ~b, !bin);
    return {!sum[SQ_HALF_W], sum[SQ_HALF_W-1:0]};
  endfunction

endpackage
