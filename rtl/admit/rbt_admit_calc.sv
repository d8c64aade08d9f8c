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
    ST_BURST,
    ST_SCALE,
    ST_GATE,
    ST_SUM,
    ST_TOTAL,
    ST_JUNCTION,
    ST_STORE
  } state_e;

  localparam int unsigned WIDE_W = LAT_W + 6;
  localparam int unsigned NUM_STATES = int'(ST_STORE) + 1;

  state_e                                  state_r;
  state_e                                  state_nxt;
  logic      [ NUM_STATES-1:0]             step_r;
  logic      [    CLASS_W-1:0]             class_r;
  logic      [    CLASS_W-1:0]             class_nxt;

  logic      [NUM_CLASSES-1:0][WIRE_W-1:0] guard_r;
  logic      [     WIRE_W-1:0]             residue_wire_r;
  logic      [NUM_CLASSES-1:0][WIRE_W-1:0] block_all_r;
  logic      [NUM_CLASSES-1:0][WIRE_W-1:0] block_express_r;
  logic                                    any_preemptable;
  logic      [     WIDE_W-1:0]             cycle10_r;
  list_sum_t                               oper_sel_r;
  list_sum_t                               admin_sel_r;
  logic      [     WIRE_W-1:0]             guard_sel_r;

  logic      [     WIDE_W-1:0]             burst_r;
  logic      [     WIDE_W-1:0]             block_r;
  logic      [     WIDE_W-1:0]             closed_oper_r;
  logic      [     WIDE_W-1:0]             closed_admin_r;
  logic      [     WIDE_W-1:0]             open_oper_r;
  logic      [     WIDE_W-1:0]             open_admin_r;
  logic      [     WIDE_W-1:0]             junction_r;
  logic      [     WIDE_W-1:0]             gate_oper_r;
  logic      [     WIDE_W-1:0]             gate_admin_r;
  logic      [     WIDE_W-1:0]             base_r;
  logic      [     WIDE_W-1:0]             total_oper_r;
  logic      [     WIDE_W-1:0]             total_admin_r;
  logic      [     WIDE_W-1:0]             total_junction_r;
  logic      [     WIDE_W-1:0]             junction_two_r;
  logic      [     WIDE_W-1:0]             junction_three_r;
  logic                                    inf_oper_r;
  logic                                    inf_admin_r;

  bound_t    [NUM_CLASSES-1:0]             bound_oper_r;
  bound_t    [NUM_CLASSES-1:0]             bound_pend_r;
  logic                                    done_r;

  function automatic logic [WIDE_W-1:0] times10(input logic [INTERVAL_W-1:0] ns);
    return (WIDE_W'(ns) << 3) + (WIDE_W'(ns) << 1);
  endfunction

  function automatic bound_t saturate(input logic [WIDE_W-1:0] value, input logic infinite);
    bound_t result;
    result.infinite = infinite;
    if (infinite) begin
      result.value = '1;
    end else if (value > WIDE_W'(LAT_MAX)) begin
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
          state_nxt = ST_BURST;
          class_nxt = CLASS_W'(NUM_CLASSES - 1);
        end
      end
      ST_BURST: state_nxt = ST_SCALE;
      ST_SCALE: state_nxt = ST_GATE;
      ST_GATE: state_nxt = ST_SUM;
      ST_SUM: state_nxt = ST_TOTAL;
      ST_TOTAL: state_nxt = ST_JUNCTION;
      ST_JUNCTION: state_nxt = ST_STORE;
      ST_STORE: begin
        class_nxt = class_r - 1'b1;
        state_nxt = (class_r == '0) ? ST_IDLE : ST_BURST;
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
      cycle10_r      <= times10(i_sum_oper[0].cycle_time);
    end
    if (state_r == ST_PREFIX) begin
      if (class_r == '0) begin
        block_all_r[0]     <= '0;
        block_express_r[0] <= '0;
      end else begin
        block_all_r[class_r] <= (guard_r[class_r-1] > block_all_r[class_r-1]) ?
            guard_r[class_r-1] : block_all_r[class_r-1];
        block_express_r[class_r] <=
            (i_express[class_r-1] && (guard_r[class_r-1] > block_express_r[class_r-1])) ?
            guard_r[class_r-1] : block_express_r[class_r-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Per-class bound, descending classes so Burst accumulates
  // --------------------------------------------------------------------------
  // The steps are decoded from a one-hot copy of the state, which keeps the
  // decode out of the sums. The case is not unique, because the copy holds
  // any value until the reset has been applied.
  always_ff @(posedge i_clk) begin
    case (1'b1)
      step_r[ST_PREFIX]: begin
        burst_r <= '0;
      end
      step_r[ST_BURST]: begin
        burst_r <= burst_r + WIDE_W'(i_burst_sum[class_r])
                 + ((i_new_valid && (i_new_class == class_r)) ? WIDE_W'(i_new_burst) : '0);
        if (i_express[class_r] && any_preemptable) begin
          block_r <= WIDE_W'(residue_wire_r) + WIDE_W'(block_express_r[class_r]);
        end else begin
          block_r <= WIDE_W'(block_all_r[class_r]);
        end
        oper_sel_r  <= i_sum_oper[class_r];
        admin_sel_r <= i_sum_admin[class_r];
        guard_sel_r <= guard_r[class_r];
      end
      step_r[ST_SCALE]: begin
        closed_oper_r  <= times10(oper_sel_r.closed_max);
        closed_admin_r <= times10(admin_sel_r.closed_max);
        open_oper_r    <= times10(oper_sel_r.open_min);
        open_admin_r   <= times10(admin_sel_r.open_min);
        junction_r     <= WIDE_W'(oper_sel_r.trail_closed) + WIDE_W'(oper_sel_r.cycle_ext);
        base_r         <= burst_r + block_r;
      end
      step_r[ST_GATE]: begin
        gate_oper_r <= (oper_sel_r.closed_max != '0) ? closed_oper_r + WIDE_W'(guard_sel_r) : '0;
        gate_admin_r <= (admin_sel_r.closed_max != '0) ? closed_admin_r + WIDE_W'(guard_sel_r) : '0;
        junction_r <= junction_r + WIDE_W'(admin_sel_r.lead_closed);
        inf_oper_r <= oper_sel_r.gated && (open_oper_r < base_r);
        inf_admin_r <= admin_sel_r.gated && (open_admin_r < base_r);
        // m bursts across the junction, twice or three times Burst
        junction_two_r <= (burst_r << 1) + block_r + WIDE_W'(BRIDGE_DELAY);
        junction_three_r <= (burst_r << 1) + burst_r + block_r + WIDE_W'(BRIDGE_DELAY);
      end
      step_r[ST_SUM]: begin
        gate_oper_r <= (gate_oper_r != '0) ? gate_oper_r + block_r : '0;
        gate_admin_r <= (gate_admin_r != '0) ? gate_admin_r + block_r : '0;
        junction_r <= times10((|junction_r[WIDE_W-1:INTERVAL_W]) ? '1 : junction_r[INTERVAL_W-1:0]);
        base_r <= base_r + WIDE_W'(BRIDGE_DELAY);
      end
      step_r[ST_TOTAL]: begin
        total_oper_r <= base_r + gate_oper_r;
        total_admin_r <= base_r + gate_admin_r;
        total_junction_r <= (junction_r <= cycle10_r) ? junction_two_r : junction_three_r;
      end
      step_r[ST_JUNCTION]: begin
        if (junction_r != '0) begin
          total_junction_r <= total_junction_r + junction_r + WIDE_W'(guard_sel_r) + block_r;
        end
      end
      step_r[ST_STORE]: begin
        bound_oper_r[class_r] <= saturate(total_oper_r, inf_oper_r);
        if (!admin_sel_r.valid) begin
          bound_pend_r[class_r] <= '0;
        end else if (total_admin_r > total_junction_r) begin
          bound_pend_r[class_r] <= saturate(total_admin_r, inf_admin_r);
        end else begin
          bound_pend_r[class_r] <= saturate(total_junction_r, inf_admin_r);
        end
      end
      default: ;
    endcase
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
      state_r inside {ST_SCALE, ST_GATE, ST_SUM, ST_TOTAL, ST_JUNCTION, ST_STORE}
      |-> oper_sel_r == i_sum_oper[class_r] && admin_sel_r == i_sum_admin[class_r]
          && guard_sel_r == guard_r[class_r]);
  a_step_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r == NUM_STATES'(1) << state_r);
  a_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_STORE |-> !burst_r[WIDE_W-1]);
`endif

endmodule
