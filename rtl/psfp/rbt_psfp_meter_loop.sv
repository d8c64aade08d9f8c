// ============================================================================
// rbt_psfp_meter_loop.sv : bucket loop and color of the flow meter
// ============================================================================
module rbt_psfp_meter_loop
  import rbt_pkg::*;
  import rbt_psfp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // The loop reads only the bucket fields of the stage and the write.
    // verilator lint_off UNUSEDSIGNAL
    input logic         i_valid,
    input meter_stage_t i_stage,
    input meter_prep_t  i_prep,
    // verilator lint_on UNUSEDSIGNAL

    output color_e                o_color,
    output logic                  o_drop_yellow,
    output logic   [BUCKET_W-1:0] o_committed,
    output logic   [BUCKET_W-1:0] o_excess,
    output logic                  o_red
);

  // Every sum is taken against a threshold prepared a stage earlier, so the
  // loop holds one carry chain. The write of a frame ahead is patched into
  // the stage register, so the loop starts from flip-flops. Each candidate
  // sum is kept as a signal of its own, because synthesis otherwise shared
  // one adder behind the colour selects and put two carry chains in the loop. The loop values stay within
  // the bucket width, so their top bits go unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [BUCKET_W-1:0] committed_in;
  logic   [BUCKET_W-1:0] excess_in;
  logic                  red_in;
  token_t                bucket_c;
  token_t                bucket_e;
  (* keep *)token_t                sum_c_refill;
  (* keep *)token_t                sum_c_green;
  (* keep *)token_t                sum_e_refill;
  (* keep *)token_t                sum_e_yellow;
  (* keep *)token_t                sum_coupled_sat;
  (* keep *)token_t                sum_coupled_fit;
  (* keep *)token_t                sum_coupled_refill;
  logic                  over;
  logic                  green_ge;
  logic                  sat_a;
  logic                  yellow_ge;
  logic                  green_fits;
  token_t                committed_refill;
  token_t                committed_green;
  logic                  coupled;
  logic                  sat_b;
  logic                  yellow_fits;
  token_t                excess_refill;
  token_t                excess_yellow;
  logic                  red_mark;
  logic                  green;
  logic                  yellow;
  logic   [BUCKET_W-1:0] committed_new;
  logic   [BUCKET_W-1:0] excess_new;
  logic                  red_new;
  /* verilator lint_on UNUSEDSIGNAL */

  assign committed_in = i_stage.committed;
  assign excess_in    = i_stage.excess;
  assign red_in       = i_stage.red;

  always_comb begin
    bucket_c           = token_t'(committed_in);
    bucket_e           = token_t'(excess_in);

    // candidate sums and compares, side by side
    sum_c_refill       = bucket_c + i_prep.add_committed;
    sum_c_green        = bucket_c + i_prep.green_offset;
    sum_e_refill       = bucket_e + i_prep.add_excess;
    sum_e_yellow       = bucket_e + i_prep.yellow_offset;
    sum_coupled_sat    = bucket_c + bucket_e + i_prep.coupled_bias;
    sum_coupled_fit    = bucket_c + bucket_e + i_prep.coupled_yellow_bias;
    sum_coupled_refill = bucket_c + bucket_e + i_prep.coupled_offset;
    over               = bucket_c > i_prep.over_limit;
    green_ge           = bucket_c >= i_prep.green_limit;
    sat_a              = bucket_e > i_prep.excess_limit;
    yellow_ge          = bucket_e >= i_prep.yellow_limit;
    sat_b              = !sum_coupled_sat[TOKEN_W-1];

    // committed bucket
    green_fits         = over ? i_prep.green_when_full : green_ge;
    committed_refill   = over ? i_prep.committed_full : sum_c_refill;
    committed_green    = over ? i_prep.committed_less_len : sum_c_green;

    // excess bucket, with the committed overflow when coupled
    coupled            = i_stage.cfg.coupling && over;
    if (coupled) begin
      yellow_fits   = sat_b ? i_prep.yellow_when_full : !sum_coupled_fit[TOKEN_W-1];
      excess_refill = sat_b ? i_prep.excess_full : sum_coupled_refill;
      excess_yellow = sat_b ? i_prep.excess_less_len : sum_coupled_fit;
    end else begin
      yellow_fits   = sat_a ? i_prep.yellow_when_full : yellow_ge;
      excess_refill = sat_a ? i_prep.excess_full : sum_e_refill;
      excess_yellow = sat_a ? i_prep.excess_less_len : sum_e_yellow;
    end

    // colour
    red_mark      = i_stage.cfg.mark_all_red && red_in;
    green         = !red_mark && !(i_stage.cfg.color_aware && i_stage.dei) && green_fits;
    yellow        = !red_mark && !green && yellow_fits;

    committed_new = BUCKET_W'(committed_refill);
    excess_new    = BUCKET_W'(excess_refill);
    red_new       = red_in;
    if (i_stage.charge) begin
      if (green) committed_new = BUCKET_W'(committed_green);
      if (yellow) excess_new = BUCKET_W'(excess_yellow);
      if (!green && !yellow && i_stage.cfg.mark_all_red) red_new = 1'b1;
    end
  end

  assign o_color       = green ? COLOR_GREEN : (yellow ? COLOR_YELLOW : COLOR_RED);
  assign o_drop_yellow = i_stage.cfg.drop_yellow;
  assign o_committed   = committed_new;
  assign o_excess      = excess_new;
  assign o_red         = red_new;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_buckets_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && committed_in <= BUCKET_W'({i_stage.cfg.cbs, FRAC_W'(0)})
      |-> committed_new <= BUCKET_W'({i_stage.cfg.cbs, FRAC_W'(0)}));
`endif

endmodule
