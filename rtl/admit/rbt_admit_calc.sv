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

    input logic                                     i_start,
    input logic                                     i_fast,
    input logic      [NUM_CLASSES-1:0][  LEN_W-1:0] i_qmax_sdu,
    input logic      [NUM_CLASSES-1:0]              i_express,
    input logic      [      LEN_W-1:0]              i_residue,
    input logic      [ INTERVAL_W-1:0]              i_ungated_cycle,
    input logic      [NUM_CLASSES-1:0][BURST_W-1:0] i_burst_sum,
    input logic                                     i_new_valid,
    input logic      [    CLASS_W-1:0]              i_new_class,
    input logic      [    BURST_W-1:0]              i_new_burst,
    input list_sum_t [NUM_CLASSES-1:0]              i_sum_oper,
    input list_sum_t [NUM_CLASSES-1:0]              i_sum_admin,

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
    ST_JUNCTION,
    ST_REST,
    ST_FIT,
    ST_SELECT,
    ST_TOTAL,
    ST_CARRY,
    ST_STORE
  } state_e;

  localparam int unsigned WIDE_W = LAT_W + 8;
  localparam int unsigned WAIT_W = WIDE_W + 4;
  localparam int unsigned HALF_W = WIDE_W / 2;
  localparam int unsigned NUM_STATES = int'(ST_STORE) + 1;
  localparam int unsigned NUM_COUNTS = 7;  // n = 2 to 8 bursts

  // Bounds of one class: oper list, admin list and the junction between them
  localparam int unsigned NUM_KINDS = 3;
  localparam int unsigned K_OPER = 0;
  localparam int unsigned K_ADMIN = 1;
  localparam int unsigned K_JUNCTION = 2;

  state_e                                        state_r;
  state_e                                        state_nxt;
  logic      [   NUM_STATES-1:0]                 step_r;
  logic      [      CLASS_W-1:0]                 class_r;
  logic      [      CLASS_W-1:0]                 class_nxt;

  logic      [  NUM_CLASSES-1:0][    WIRE_W-1:0] guard_r;
  logic      [       WIRE_W-1:0]                 residue_wire_r;
  logic      [  NUM_CLASSES-1:0][    WIRE_W-1:0] block_all_r;
  logic      [  NUM_CLASSES-1:0][    WIRE_W-1:0] block_express_r;
  logic                                          any_preemptable;
  logic      [   INTERVAL_W-1:0]                 cycle_ns_oper_r;
  logic      [   INTERVAL_W-1:0]                 cycle_ns_admin_r;
  logic      [       WIDE_W-1:0]                 cycle_oper;
  logic      [       WIDE_W-1:0]                 cycle_admin;
  list_sum_t                                     oper_sel_r;
  list_sum_t                                     admin_sel_r;
  logic      [       WIRE_W-1:0]                 guard_sel_r;

  logic      [  NUM_CLASSES-1:0][    WIDE_W-1:0] own_all;
  logic      [       WIDE_W-1:0]                 own_r;
  logic      [       WIDE_W-1:0]                 burst_r;
  logic                                          burst_carry_r;
  logic      [WIDE_W-HALF_W-1:0]                 own_high_r;
  logic      [       WIDE_W-1:0]                 block_r;
  logic      [       WIDE_W-1:0]                 base_r;
  logic      [       WIDE_W-1:0]                 guard_block_r;
  logic      [       WIDE_W-1:0]                 guard_blocks_r;
  logic      [       WIDE_W-1:0]                 closed_oper;
  logic      [       WIDE_W-1:0]                 closed_admin;
  logic      [       WIDE_W-1:0]                 open_oper;
  logic      [       WIDE_W-1:0]                 open_admin;
  logic      [       WIDE_W-1:0]                 junction_ns;
  logic      [       WIDE_W-1:0]                 junction_sum;
  logic      [       WIDE_W-1:0]                 junction;
  logic      [       WIDE_W-1:0]                 gate_oper_r;
  logic      [       WIDE_W-1:0]                 gate_admin_r;
  logic                                          open_short_oper_r;
  logic                                          open_short_admin_r;

  logic      [    NUM_KINDS-1:0][    WIDE_W-1:0] rest_r;
  logic      [   NUM_COUNTS-1:0][    WAIT_W-1:0] multiple;
  logic      [   NUM_COUNTS-1:0][    WAIT_W-1:0] limit_oper;
  logic      [   NUM_COUNTS-1:0][    WAIT_W-1:0] limit_admin;
  logic      [   NUM_COUNTS-1:0][      WAIT_W:0] margin_oper;
  logic      [   NUM_COUNTS-1:0][      WAIT_W:0] margin_admin;
  logic      [    NUM_KINDS-1:0][NUM_COUNTS-1:0] fit_r;
  logic      [    NUM_KINDS-1:0][    WIDE_W-1:0] rest_delay_r;
  logic      [    NUM_KINDS-1:0][    WAIT_W-1:0] chosen_r;
  logic      [    NUM_KINDS-1:0]                 finite_r;
  logic      [    NUM_KINDS-1:0][    WAIT_W-1:0] total;

  bound_t    [  NUM_CLASSES-1:0]                 bound_oper_r;
  bound_t    [  NUM_CLASSES-1:0]                 bound_pend_r;
  logic                                          done_r;

  // Constant multiples 1 to 8 by shifts and at most one add, given as the
  // two terms and the carry of that add
  function automatic logic [2*WAIT_W:0] times_terms(input logic [WAIT_W-1:0] value, input int n);
    unique case (n)
      1: return {value, WAIT_W'(0), 1'b0};
      2: return {value << 1, WAIT_W'(0), 1'b0};
      3: return {value << 1, value, 1'b0};
      4: return {value << 2, WAIT_W'(0), 1'b0};
      5: return {value << 2, value, 1'b0};
      6: return {value << 2, value << 1, 1'b0};
      7: return {value << 3, ~value, 1'b1};
      default: return {value << 3, WAIT_W'(0), 1'b0};
    endcase
  endfunction

  function automatic bound_t limit(input logic [WAIT_W-1:0] value, input logic infinite);
    bound_t result;
    result.infinite = infinite;
    if (infinite) begin
      result.value = '1;
    end else if (value > WAIT_W'(BOUND_LIMIT)) begin
      result.value = BOUND_LIMIT;
    end else begin
      result.value = value[BOUND_W-1:0];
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
      ST_SUM: state_nxt = ST_JUNCTION;
      ST_JUNCTION: state_nxt = ST_REST;
      ST_REST: state_nxt = ST_FIT;
      ST_FIT: state_nxt = ST_SELECT;
      ST_SELECT: state_nxt = ST_TOTAL;
      ST_TOTAL: state_nxt = ST_CARRY;
      ST_CARRY: state_nxt = ST_STORE;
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
        cycle_ns_oper_r  <= i_sum_oper[0].cycle_time;
        cycle_ns_admin_r <= i_sum_admin[0].cycle_time;
      end else begin
        cycle_ns_oper_r  <= i_ungated_cycle;
        cycle_ns_admin_r <= i_ungated_cycle;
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

  // --------------------------------------------------------------------------
  // Wide sums in two stages
  // --------------------------------------------------------------------------
  // Every sum wider than about 30 bits is split over two registers. Each
  // follows registers that hold for at least the two cycles before it is
  // read, so the sums run every cycle: the cycle multiples and own bursts
  // once per run, the others per class, with the JUNCTION and CARRY steps
  // waiting for the junction time and the total.
  rbt_admit_adder #(
      .WIDTH(WIDE_W)
  ) u_cycle_oper (
      .i_clk  (i_clk),
      .i_a    (WIDE_W'(cycle_ns_oper_r) << 3),
      .i_b    (WIDE_W'(cycle_ns_oper_r) << 1),
      .i_carry(1'b0),
      .o_sum  (cycle_oper)
  );

  rbt_admit_adder #(
      .WIDTH(WIDE_W)
  ) u_cycle_admin (
      .i_clk  (i_clk),
      .i_a    (WIDE_W'(cycle_ns_admin_r) << 3),
      .i_b    (WIDE_W'(cycle_ns_admin_r) << 1),
      .i_carry(1'b0),
      .o_sum  (cycle_admin)
  );

  for (genvar i = 0; i < NUM_COUNTS; i++) begin : g_count
    logic [2*WAIT_W:0] limit_oper_terms;
    logic [2*WAIT_W:0] limit_admin_terms;
    logic [2*WAIT_W:0] multiple_terms;

    assign limit_oper_terms  = times_terms(WAIT_W'(cycle_oper), i + 1);
    assign limit_admin_terms = times_terms(WAIT_W'(cycle_admin), i + 1);
    assign multiple_terms    = times_terms(WAIT_W'(burst_r), i + 2);

    rbt_admit_adder #(
        .WIDTH(WAIT_W)
    ) u_limit_oper (
        .i_clk  (i_clk),
        .i_a    (limit_oper_terms[2*WAIT_W:WAIT_W+1]),
        .i_b    (limit_oper_terms[WAIT_W:1]),
        .i_carry(limit_oper_terms[0]),
        .o_sum  (limit_oper[i])
    );

    rbt_admit_adder #(
        .WIDTH(WAIT_W)
    ) u_limit_admin (
        .i_clk  (i_clk),
        .i_a    (limit_admin_terms[2*WAIT_W:WAIT_W+1]),
        .i_b    (limit_admin_terms[WAIT_W:1]),
        .i_carry(limit_admin_terms[0]),
        .o_sum  (limit_admin[i])
    );

    rbt_admit_adder #(
        .WIDTH(WAIT_W)
    ) u_multiple (
        .i_clk  (i_clk),
        .i_a    (multiple_terms[2*WAIT_W:WAIT_W+1]),
        .i_b    (multiple_terms[WAIT_W:1]),
        .i_carry(multiple_terms[0]),
        .o_sum  (multiple[i])
    );

    // (n - 1) x T - n x B, with a sign bit
    rbt_admit_adder #(
        .WIDTH(WAIT_W + 1)
    ) u_margin_oper (
        .i_clk  (i_clk),
        .i_a    ({1'b0, limit_oper[i]}),
        .i_b    (~{1'b0, multiple[i]}),
        .i_carry(1'b1),
        .o_sum  (margin_oper[i])
    );

    rbt_admit_adder #(
        .WIDTH(WAIT_W + 1)
    ) u_margin_admin (
        .i_clk  (i_clk),
        .i_a    ({1'b0, limit_admin[i]}),
        .i_b    (~{1'b0, multiple[i]}),
        .i_carry(1'b1),
        .o_sum  (margin_admin[i])
    );
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    rbt_admit_adder #(
        .WIDTH(WIDE_W)
    ) u_own (
        .i_clk  (i_clk),
        .i_a    (WIDE_W'(i_burst_sum[c])),
        .i_b    ((i_new_valid && (i_new_class == CLASS_W'(c))) ? WIDE_W'(i_new_burst) : '0),
        .i_carry(1'b0),
        .o_sum  (own_all[c])
    );
  end

  // List times of the class, from the OWN step on, when class_r is set
  rbt_admit_adder #(
      .WIDTH(WIDE_W)
  ) u_closed_oper (
      .i_clk  (i_clk),
      .i_a    (WIDE_W'(i_sum_oper[class_r].closed_max) << 3),
      .i_b    (WIDE_W'(i_sum_oper[class_r].closed_max) << 1),
      .i_carry(1'b0),
      .o_sum  (closed_oper)
  );

  rbt_admit_adder #(
      .WIDTH(WIDE_W)
  ) u_closed_admin (
      .i_clk  (i_clk),
      .i_a    (WIDE_W'(i_sum_admin[class_r].closed_max) << 3),
      .i_b    (WIDE_W'(i_sum_admin[class_r].closed_max) << 1),
      .i_carry(1'b0),
      .o_sum  (closed_admin)
  );

  rbt_admit_adder #(
      .WIDTH(WIDE_W)
  ) u_open_oper (
      .i_clk  (i_clk),
      .i_a    (WIDE_W'(i_sum_oper[class_r].open_min) << 3),
      .i_b    (WIDE_W'(i_sum_oper[class_r].open_min) << 1),
      .i_carry(1'b0),
      .o_sum  (open_oper)
  );

  rbt_admit_adder #(
      .WIDTH(WIDE_W)
  ) u_open_admin (
      .i_clk  (i_clk),
      .i_a    (WIDE_W'(i_sum_admin[class_r].open_min) << 3),
      .i_b    (WIDE_W'(i_sum_admin[class_r].open_min) << 1),
      .i_carry(1'b0),
      .o_sum  (open_admin)
  );

  rbt_admit_adder #(
      .WIDTH(WIDE_W)
  ) u_junction_ns (
      .i_clk  (i_clk),
      .i_a    (WIDE_W'(i_sum_oper[class_r].trail_closed)),
      .i_b    (WIDE_W'(i_sum_oper[class_r].cycle_ext)),
      .i_carry(1'b0),
      .o_sum  (junction_ns)
  );

  rbt_admit_adder #(
      .WIDTH(WIDE_W)
  ) u_junction_sum (
      .i_clk  (i_clk),
      .i_a    (junction_ns),
      .i_b    (WIDE_W'(i_sum_admin[class_r].lead_closed)),
      .i_carry(1'b0),
      .o_sum  (junction_sum)
  );

  rbt_admit_adder #(
      .WIDTH(WIDE_W)
  ) u_junction (
      .i_clk  (i_clk),
      .i_a    (junction_sum << 3),
      .i_b    (junction_sum << 1),
      .i_carry(1'b0),
      .o_sum  (junction)
  );

  for (genvar k = 0; k < NUM_KINDS; k++) begin : g_kind
    rbt_admit_adder #(
        .WIDTH(WAIT_W)
    ) u_total (
        .i_clk  (i_clk),
        .i_a    (WAIT_W'(rest_delay_r[k])),
        .i_b    (chosen_r[k]),
        .i_carry(1'b0),
        .o_sum  (total[k])
    );
  end

  // --------------------------------------------------------------------------
  // Per-class terms, descending classes so Burst accumulates
  // --------------------------------------------------------------------------
  // Only the accumulator and the selected class are loaded at their step.
  // Every later term is a pure function of them and of the run's settings,
  // so it is formed every cycle and has settled by the step that reads it.
  // The steps are decoded from a one-hot copy of the state, which keeps the
  // decode out of the sums.
  // The accumulator adds its low half at BURST and its high half at SCALE,
  // so Burst has settled one cycle later than the selected class.
  always_ff @(posedge i_clk) begin
    if (step_r[ST_PREFIX]) begin
      burst_r <= '0;
    end
    if (step_r[ST_BURST]) begin
      {burst_carry_r, burst_r[HALF_W-1:0]} <= {1'b0, burst_r[HALF_W-1:0]} + {1'b0, own_r[HALF_W-1:0]};
      own_high_r <= own_r[WIDE_W-1:HALF_W];
    end
    if (step_r[ST_SCALE]) begin
      burst_r[WIDE_W-1:HALF_W] <= burst_r[WIDE_W-1:HALF_W] + own_high_r
                                + (WIDE_W - HALF_W)'(burst_carry_r);
    end
    if (step_r[ST_BURST]) begin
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
    own_r <= own_all[class_r];

    // scale, from the class selected at BURST
    base_r <= burst_r + block_r;
    guard_block_r <= WIDE_W'(guard_sel_r) + block_r;

    // gate, none while the port has its gates off
    gate_oper_r <= (oper_sel_r.gated && (oper_sel_r.closed_max != '0)) ?
        closed_oper + guard_block_r : '0;
    gate_admin_r <= (admin_sel_r.gated && (admin_sel_r.closed_max != '0)) ?
        closed_admin + guard_block_r : '0;
    guard_blocks_r <= guard_block_r + block_r;
    open_short_oper_r <= oper_sel_r.gated && (open_oper < base_r);
    open_short_admin_r <= admin_sel_r.gated && (open_admin < base_r);

    // sum and rest
    rest_r[K_OPER] <= block_r + gate_oper_r;
    rest_r[K_ADMIN] <= block_r + gate_admin_r;
    rest_r[K_JUNCTION] <= (oper_sel_r.gated && (junction != '0)) ? junction + guard_blocks_r : block_r;
  end

  // --------------------------------------------------------------------------
  // Bursts within the wait
  // --------------------------------------------------------------------------
  // A wait of n - 1 cycles can meet n bursts of every reservation. Every n
  // from 2 to 8 is tried side by side: (n - 1) x T - n x B is formed ahead,
  // compared with the rest at FIT, and the smallest n that fits is taken.
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_KINDS; k++) begin
      for (int i = 0; i < NUM_COUNTS; i++) begin
        logic [WAIT_W:0] margin;
        margin = (k == K_ADMIN) ? margin_admin[i] : margin_oper[i];
        fit_r[k][i] <= !margin[WAIT_W] && (margin[WAIT_W-1:0] >= WAIT_W'(rest_r[k]));
      end
      rest_delay_r[k] <= rest_r[k] + WIDE_W'(BRIDGE_DELAY);
    end

    for (int k = 0; k < NUM_KINDS; k++) begin
      chosen_r[k] <= multiple[NUM_COUNTS-1];
      for (int i = NUM_COUNTS - 1; i >= 0; i--) begin
        if (fit_r[k][i]) begin
          chosen_r[k] <= multiple[i];
        end
      end
      finite_r[k] <= |fit_r[k];
    end

    if (step_r[ST_STORE]) begin
      bound_oper_r[class_r] <= limit(total[K_OPER], open_short_oper_r || !finite_r[K_OPER]);
      if (!admin_sel_r.valid) begin
        bound_pend_r[class_r] <= '0;
      end else if (open_short_admin_r || !finite_r[K_ADMIN] || !finite_r[K_JUNCTION]) begin
        bound_pend_r[class_r] <= limit(total[K_ADMIN], 1'b1);
      end else if (total[K_ADMIN] > total[K_JUNCTION]) begin
        bound_pend_r[class_r] <= limit(total[K_ADMIN], 1'b0);
      end else begin
        bound_pend_r[class_r] <= limit(total[K_JUNCTION], 1'b0);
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
      state_r inside {ST_SCALE, ST_GATE, ST_SUM, ST_JUNCTION, ST_REST, ST_FIT, ST_SELECT, ST_TOTAL,
                      ST_CARRY, ST_STORE}
      |-> oper_sel_r == i_sum_oper[class_r] && admin_sel_r == i_sum_admin[class_r]
          && guard_sel_r == guard_r[class_r]);
  a_step_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r == NUM_STATES'(1) << state_r);
  a_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_STORE |-> !burst_r[WIDE_W-1]);
  a_multiples_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_FIT |-> !multiple[NUM_COUNTS-1][WAIT_W-1] && !limit_oper[NUM_COUNTS-1][WAIT_W-1]
      && !limit_admin[NUM_COUNTS-1][WAIT_W-1]);
`endif

endmodule
