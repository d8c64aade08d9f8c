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
    input logic         i_patch_hit,
    input meter_wr_t    i_wr,
    // verilator lint_on UNUSEDSIGNAL

    output color_e                o_color,
    output logic                  o_drop_yellow,
    output logic   [BUCKET_W-1:0] o_committed,
    output logic   [BUCKET_W-1:0] o_excess,
    output logic                  o_red
);

  // Every sum is taken against a threshold prepared a stage earlier, so the
  // loop from the write stage back to here holds one carry chain. The
  // forwarding select is decided a stage early for the same reason. The loop
  // values stay within the bucket width, so their top bits go unused.
  /* verilator lint_off UNUSEDSIGNAL */
  meter_stage_t                stage;
  token_t                      bucket_c;
  token_t                      bucket_e;
  token_t                      coupled_sat;
  token_t                      coupled_fit;
  logic                        over;
  logic                        green_fits;
  token_t                      committed_refill;
  token_t                      committed_green;
  logic                        coupled;
  logic                        sat_a;
  logic                        sat_b;
  logic                        yellow_fits;
  token_t                      excess_refill;
  token_t                      excess_yellow;
  logic                        red_in;
  logic                        green;
  logic                        yellow;
  logic         [BUCKET_W-1:0] committed_new;
  logic         [BUCKET_W-1:0] excess_new;
  logic                        red_new;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    stage = i_stage;
    if (i_patch_hit) begin
      if (i_wr.en_committed) stage.committed = i_wr.committed;
      if (i_wr.en_excess) stage.excess = i_wr.excess;
      if (i_wr.en_red) stage.red = i_wr.red;
    end
    bucket_c         = token_t'(stage.committed);
    bucket_e         = token_t'(stage.excess);

    // three-operand sums, each one carry chain
    coupled_sat      = bucket_c + bucket_e + i_prep.coupled_bias;
    coupled_fit      = bucket_c + bucket_e + i_prep.coupled_yellow_bias;

    // committed bucket
    over             = bucket_c > i_prep.over_limit;
    green_fits       = over ? i_prep.green_when_full : (bucket_c >= i_prep.green_limit);
    committed_refill = over ? i_prep.committed_full : bucket_c + i_prep.add_committed;
    committed_green  = over ? i_prep.committed_less_len : bucket_c + i_prep.green_offset;

    // excess bucket, with the committed overflow when coupled
    coupled          = stage.cfg.coupling && over;
    sat_a            = bucket_e > i_prep.excess_limit;
    sat_b            = !coupled_sat[TOKEN_W-1];
    if (coupled) begin
      yellow_fits = sat_b ? i_prep.yellow_when_full : !coupled_fit[TOKEN_W-1];
      excess_refill = sat_b ? i_prep.excess_full : bucket_c + bucket_e + i_prep.coupled_offset;
      excess_yellow = sat_b ? i_prep.excess_less_len
                            : bucket_c + bucket_e + i_prep.coupled_yellow_bias;
    end else begin
      yellow_fits   = sat_a ? i_prep.yellow_when_full : (bucket_e >= i_prep.yellow_limit);
      excess_refill = sat_a ? i_prep.excess_full : bucket_e + i_prep.add_excess;
      excess_yellow = sat_a ? i_prep.excess_less_len : bucket_e + i_prep.yellow_offset;
    end

    // color
    red_in        = stage.cfg.mark_all_red && stage.red;
    green         = !red_in && !(stage.cfg.color_aware && stage.dei) && green_fits;
    yellow        = !red_in && !green && yellow_fits;

    committed_new = BUCKET_W'(committed_refill);
    excess_new    = BUCKET_W'(excess_refill);
    red_new       = stage.red;
    if (stage.charge) begin
      if (green) committed_new = BUCKET_W'(committed_green);
      if (yellow) excess_new = BUCKET_W'(excess_yellow);
      if (!green && !yellow && stage.cfg.mark_all_red) red_new = 1'b1;
    end
  end

  assign o_color       = green ? COLOR_GREEN : (yellow ? COLOR_YELLOW : COLOR_RED);
  assign o_drop_yellow = stage.cfg.drop_yellow;
  assign o_committed   = committed_new;
  assign o_excess      = excess_new;
  assign o_red         = red_new;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_buckets_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && stage.committed <= BUCKET_W'({stage.cfg.cbs, FRAC_W'(0)})
      |-> committed_new <= BUCKET_W'({stage.cfg.cbs, FRAC_W'(0)}));
`endif

endmodule
