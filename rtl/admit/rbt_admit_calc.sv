// ============================================================================
// rbt_admit_calc.sv : per-class latency bounds of one port
// ============================================================================
module rbt_admit_calc
  import rbt_pkg::*;
  import rbt_admit_pkg::*;
#(
    parameter bit PREEMPT_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                                   i_start,
    input logic                                   i_fast,
    input logic      [NUM_CLASSES-1:0][LEN_W-1:0] i_qmax_sdu,
    input logic      [NUM_CLASSES-1:0]            i_express,
    input logic      [      LEN_W-1:0]            i_residue,
    input logic      [ INTERVAL_W-1:0]            i_ungated_cycle,
    input logic      [NUM_CLASSES-1:0][LAT_W-1:0] i_burst_sum,
    input logic                                   i_new_valid,
    input logic      [    CLASS_W-1:0]            i_new_class,
    input logic      [      LAT_W-1:0]            i_new_burst,
    input list_sum_t [NUM_CLASSES-1:0]            i_sum_oper,
    input list_sum_t [NUM_CLASSES-1:0]            i_sum_admin,

    output logic                     o_done,
    output bound_t [NUM_CLASSES-1:0] o_bound_oper,
    output bound_t [NUM_CLASSES-1:0] o_bound_pend
);

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  typedef enum logic [3:0] {
    ST_IDLE,
    ST_WIRE,
    ST_PREFIX,
    ST_OWN,
    ST_BURST,
    ST_SCALE,
    ST_GATE,
    ST_SUM,
    ST_REST,
    ST_FIT,
    ST_SELECT,
    ST_TOTAL,
    ST_STORE
  } state_e;

  localparam int unsigned WIDE_W = LAT_W + 6;
  localparam int unsigned WAIT_W = WIDE_W + 4;
  localparam int unsigned NUM_STATES = int'(ST_STORE) + 1;
  localparam int unsigned NUM_COUNTS = 7;  // n = 2 to 8 bursts

  // Bounds of one class: oper list, admin list and the junction between them
  localparam int unsigned NUM_KINDS = 3;
  localparam int unsigned K_OPER = 0;
  localparam int unsigned K_ADMIN = 1;
  localparam int unsigned K_JUNCTION = 2;

  state_e                                      state_r;
  state_e                                      state_nxt;
  logic      [ NUM_STATES-1:0]                 step_r;
  logic      [    CLASS_W-1:0]                 class_r;
  logic      [    CLASS_W-1:0]                 class_nxt;

  logic      [NUM_CLASSES-1:0][    WIRE_W-1:0] guard_r;
  logic      [     WIRE_W-1:0]                 residue_wire_r;
  logic      [NUM_CLASSES-1:0][    WIRE_W-1:0] block_all_r;
  logic      [NUM_CLASSES-1:0][    WIRE_W-1:0] block_express_r;
  logic                                        any_preemptable;
  logic      [     WIDE_W-1:0]                 cycle_oper_r;
  logic      [     WIDE_W-1:0]                 cycle_admin_r;
  list_sum_t                                   oper_sel_r;
  list_sum_t                                   admin_sel_r;
  logic      [     WIRE_W-1:0]                 guard_sel_r;

  logic      [NUM_CLASSES-1:0][    WIDE_W-1:0] own_all_r;
  logic      [     WIDE_W-1:0]                 own_r;
  logic      [     WIDE_W-1:0]                 burst_r;
  logic      [     WIDE_W-1:0]                 block_r;
  logic      [     WIDE_W-1:0]                 base_r;
  logic      [     WIDE_W-1:0]                 guard_block_r;
  logic      [     WIDE_W-1:0]                 guard_blocks_r;
  logic      [     WIDE_W-1:0]                 closed_oper_r;
  logic      [     WIDE_W-1:0]                 closed_admin_r;
  logic      [     WIDE_W-1:0]                 open_oper_r;
  logic      [     WIDE_W-1:0]                 open_admin_r;
  logic      [     WIDE_W-1:0]                 junction_ns_r;
  logic      [     WIDE_W-1:0]                 junction_sum_r;
  logic      [     WIDE_W-1:0]                 junction_r;
  logic      [     WIDE_W-1:0]                 gate_oper_r;
  logic      [     WIDE_W-1:0]                 gate_admin_r;
  logic                                        open_short_oper_r;
  logic                                        open_short_admin_r;

  logic      [  NUM_KINDS-1:0][    WIDE_W-1:0] rest_r;
  logic      [ NUM_COUNTS-1:0][    WAIT_W-1:0] multiple_r;
  logic      [ NUM_COUNTS-1:0][    WAIT_W-1:0] limit_oper_r;
  logic      [ NUM_COUNTS-1:0][    WAIT_W-1:0] limit_admin_r;
  logic      [ NUM_COUNTS-1:0][      WAIT_W:0] margin_oper_r;
  logic      [ NUM_COUNTS-1:0][      WAIT_W:0] margin_admin_r;
  logic      [  NUM_KINDS-1:0][NUM_COUNTS-1:0] fit_r;
  logic      [  NUM_KINDS-1:0][    WIDE_W-1:0] rest_delay_r;
  logic      [  NUM_KINDS-1:0][    WAIT_W-1:0] chosen_r;
  logic      [  NUM_KINDS-1:0]                 finite_r;
  logic      [  NUM_KINDS-1:0][    WAIT_W-1:0] total_r;

  bound_t    [NUM_CLASSES-1:0]                 bound_oper_r;
  bound_t    [NUM_CLASSES-1:0]                 bound_pend_r;
  logic                                        done_r;

  // Constant multiples 1 to 8 by shifts and at most one add
  function automatic logic [WAIT_W-1:0] times(input logic [WAIT_W-1:0] value, input int n);
    unique case (n)
      1: return value;
      2: return value << 1;
      3: return (value << 1) + value;
      4: return value << 2;
      5: return (value << 2) + value;
      6: return (value << 2) + (value << 1);
      7: return (value << 3) - value;
      default: return value << 3;
    endcase
  endfunction

  function automatic logic [WIDE_W-1:0] times10(input logic [INTERVAL_W-1:0] ns);
    return (WIDE_W'(ns) << 3) + (WIDE_W'(ns) << 1);
  endfunction

  function automatic bound_t saturate(input logic [WAIT_W-1:0] value, input logic infinite);
    bound_t result;
    result.infinite = infinite;
    if (infinite) begin
      result.value = '1;
    end else if (value > WAIT_W'(LAT_MAX)) begin
      result.value = LAT_MAX;
    end else begin
      result.value = value[LAT_W-1:0];
    end
    return result;
  endfunction

  assign any_preemptable = PREEMPT_EN && !(&i_express);

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------
  always_comb begin
    state_nxt = state_r;
    class_nxt = class_r;
    unique case (state_r)
      ST_IDLE: begin
        if (i_start) begin
          state_nxt = ST_WIRE;
        end
      end
      ST_WIRE: begin
        state_nxt = ST_PREFIX;
        class_nxt = '0;
      end
      ST_PREFIX: begin
        class_nxt = class_r + 1'b1;
        if (class_r == CLASS_W'(NUM_CLASSES - 1)) begin
          state_nxt = ST_OWN;
          class_nxt = CLASS_W'(NUM_CLASSES - 1);
        end
      end
      ST_OWN: state_nxt = ST_BURST;
      ST_BURST: state_nxt = ST_SCALE;
      ST_SCALE: state_nxt = ST_GATE;
      ST_GATE: state_nxt = ST_SUM;
      ST_SUM: state_nxt = ST_REST;
      ST_REST: state_nxt = ST_FIT;
      ST_FIT: state_nxt = ST_SELECT;
      ST_SELECT: state_nxt = ST_TOTAL;
      ST_TOTAL: state_nxt = ST_STORE;
      ST_STORE: begin
        class_nxt = class_r - 1'b1;
        state_nxt = (class_r == '0) ? ST_IDLE : ST_OWN;
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      step_r  <= NUM_STATES'(1) << ST_IDLE;
      class_r <= '0;
      done_r  <= 1'b0;
    end else begin
      state_r <= state_nxt;
      step_r  <= NUM_STATES'(1) << state_nxt;
      class_r <= class_nxt;
      done_r  <= (state_r == ST_STORE) && (class_r == '0);
    end
  end

  // --------------------------------------------------------------------------
  // Wire times and block prefixes, ascending classes
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (state_r == ST_WIRE) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        guard_r[c] <=
            wire_time((LEN_W + 1)'(i_qmax_sdu[c]) + (LEN_W + 1)'(CTAG_BYTES + RTAG_BYTES), i_fast);
      end
      residue_wire_r <= wire_time((LEN_W + 1)'(i_residue), i_fast);
      // A port without gate control counts FPI in its own cycle register.
      if (i_sum_oper[0].gated) begin
        cycle_oper_r  <= times10(i_sum_oper[0].cycle_time);
        cycle_admin_r <= times10(i_sum_admin[0].cycle_time);
      end else begin
        cycle_oper_r  <= times10(i_ungated_cycle);
        cycle_admin_r <= times10(i_ungated_cycle);
      end
    end
    if (state_r == ST_PREFIX) begin
      if (class_r == '0) begin
        block_all_r[0]     <= '0;
        block_express_r[0] <= '0;
      end
      for (int c = 1; c < NUM_CLASSES; c++) begin
        if (class_r == CLASS_W'(c)) begin
          block_all_r[c] <= (guard_r[c-1] > block_all_r[c-1]) ? guard_r[c-1] : block_all_r[c-1];
          block_express_r[c] <= (i_express[c-1] && (guard_r[c-1] > block_express_r[c-1])) ?
              guard_r[c-1] : block_express_r[c-1];
        end
      end
    end
  end

  // Cycle multiples and own bursts follow registers that hold through the
  // run, so they are formed every cycle.
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_COUNTS; i++) begin
      limit_oper_r[i]  <= times(WAIT_W'(cycle_oper_r), i + 1);
      limit_admin_r[i] <= times(WAIT_W'(cycle_admin_r), i + 1);
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      own_all_r[c] <= WIDE_W'(i_burst_sum[c])
                    + ((i_new_valid && (i_new_class == CLASS_W'(c))) ? WIDE_W'(i_new_burst) : '0);
    end
  end

  // --------------------------------------------------------------------------
  // Per-class terms, descending classes so Burst accumulates
  // --------------------------------------------------------------------------
  // Only the accumulator and the selected class are loaded at their step.
  // Every later term is a pure function of them and of the run's settings,
  // so it is formed every cycle and has settled by the step that reads it.
  // The steps are decoded from a one-hot copy of the state, which keeps the
  // decode out of the sums.
  always_ff @(posedge i_clk) begin
    if (step_r[ST_PREFIX]) begin
      burst_r <= '0;
    end
    if (step_r[ST_BURST]) begin
      burst_r <= burst_r + own_r;
      if (i_express[class_r] && any_preemptable) begin
        block_r <= WIDE_W'(residue_wire_r) + WIDE_W'(block_express_r[class_r]);
      end else begin
        block_r <= WIDE_W'(block_all_r[class_r]);
      end
      oper_sel_r  <= i_sum_oper[class_r];
      admin_sel_r <= i_sum_admin[class_r];
      guard_sel_r <= guard_r[class_r];
    end
  end

  always_ff @(posedge i_clk) begin
    own_r          <= own_all_r[class_r];

    // scale, from the class selected at BURST
    closed_oper_r  <= times10(oper_sel_r.closed_max);
    closed_admin_r <= times10(admin_sel_r.closed_max);
    open_oper_r    <= times10(oper_sel_r.open_min);
    open_admin_r   <= times10(admin_sel_r.open_min);
    junction_ns_r  <= WIDE_W'(oper_sel_r.trail_closed) + WIDE_W'(oper_sel_r.cycle_ext);
    base_r         <= burst_r + block_r;
    guard_block_r  <= WIDE_W'(guard_sel_r) + block_r;
    for (int i = 0; i < NUM_COUNTS; i++) begin
      multiple_r[i] <= times(WAIT_W'(burst_r), i + 2);
    end

    // gate
    gate_oper_r        <= (oper_sel_r.closed_max != '0) ? closed_oper_r + guard_block_r : '0;
    gate_admin_r       <= (admin_sel_r.closed_max != '0) ? closed_admin_r + guard_block_r : '0;
    junction_sum_r     <= junction_ns_r + WIDE_W'(admin_sel_r.lead_closed);
    guard_blocks_r     <= guard_block_r + block_r;
    open_short_oper_r  <= oper_sel_r.gated && (open_oper_r < base_r);
    open_short_admin_r <= admin_sel_r.gated && (open_admin_r < base_r);
    for (int i = 0; i < NUM_COUNTS; i++) begin
      margin_oper_r[i]  <= {1'b0, limit_oper_r[i]} - {1'b0, multiple_r[i]};
      margin_admin_r[i] <= {1'b0, limit_admin_r[i]} - {1'b0, multiple_r[i]};
    end

    // sum and rest
    rest_r[K_OPER] <= block_r + gate_oper_r;
    rest_r[K_ADMIN] <= block_r + gate_admin_r;
    junction_r <= times10(
        (|junction_sum_r[WIDE_W-1:INTERVAL_W]) ? '1 : junction_sum_r[INTERVAL_W-1:0]
    );
    rest_r[K_JUNCTION] <= (junction_r != '0) ? junction_r + guard_blocks_r : block_r;
  end

  // --------------------------------------------------------------------------
  // Bursts within the wait
  // --------------------------------------------------------------------------
  // A wait of n - 1 cycles can meet n bursts of every reservation. Every n
  // from 2 to 8 is tried side by side: (n - 1) x T - n x B is formed at GATE,
  // compared with the rest at FIT, and the smallest n that fits is taken.
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_KINDS; k++) begin
      for (int i = 0; i < NUM_COUNTS; i++) begin
        logic [WAIT_W:0] margin;
        margin = (k == K_ADMIN) ? margin_admin_r[i] : margin_oper_r[i];
        fit_r[k][i] <= !margin[WAIT_W] && (margin[WAIT_W-1:0] >= WAIT_W'(rest_r[k]));
      end
      rest_delay_r[k] <= rest_r[k] + WIDE_W'(BRIDGE_DELAY);
    end

    for (int k = 0; k < NUM_KINDS; k++) begin
      chosen_r[k] <= multiple_r[NUM_COUNTS-1];
      for (int i = NUM_COUNTS - 1; i >= 0; i--) begin
        if (fit_r[k][i]) begin
          chosen_r[k] <= multiple_r[i];
        end
      end
      finite_r[k] <= |fit_r[k];
      total_r[k]  <= WAIT_W'(rest_delay_r[k]) + chosen_r[k];
    end

    if (step_r[ST_STORE]) begin
      bound_oper_r[class_r] <= saturate(total_r[K_OPER], open_short_oper_r || !finite_r[K_OPER]);
      if (!admin_sel_r.valid) begin
        bound_pend_r[class_r] <= '0;
      end else if (open_short_admin_r || !finite_r[K_ADMIN] || !finite_r[K_JUNCTION]) begin
        bound_pend_r[class_r] <= saturate(total_r[K_ADMIN], 1'b1);
      end else if (total_r[K_ADMIN] > total_r[K_JUNCTION]) begin
        bound_pend_r[class_r] <= saturate(total_r[K_ADMIN], 1'b0);
      end else begin
        bound_pend_r[class_r] <= saturate(total_r[K_JUNCTION], 1'b0);
      end
    end
  end

  assign o_done       = done_r;
  assign o_bound_oper = bound_oper_r;
  assign o_bound_pend = bound_pend_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);
  a_selection_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {ST_SCALE, ST_GATE, ST_SUM, ST_REST, ST_FIT, ST_SELECT, ST_TOTAL, ST_STORE}
      |-> oper_sel_r == i_sum_oper[class_r] && admin_sel_r == i_sum_admin[class_r]
          && guard_sel_r == guard_r[class_r]);
  a_step_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r == NUM_STATES'(1) << state_r);
  a_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_STORE |-> !burst_r[WIDE_W-1]);
  a_multiples_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_FIT |-> !multiple_r[NUM_COUNTS-1][WAIT_W-1] && !limit_oper_r[NUM_COUNTS-1][WAIT_W-1]
      && !limit_admin_r[NUM_COUNTS-1][WAIT_W-1]);
`endif

endmodule
