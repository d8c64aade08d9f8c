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

  typedef struct packed {
    logic                green;
    logic                yellow;
    logic [BUCKET_W-1:0] committed;
    logic [BUCKET_W-1:0] excess;
    logic                red;
  } loop_t;

  // Every sum is taken against a threshold prepared a stage earlier, so the
  // loop from the write stage back to here holds one carry chain. The loop
  // values stay within the bucket width, so their top bits go unused, and
  // only the bucket, color and configuration fields of the stage are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic loop_t run(input meter_stage_t stage, input meter_prep_t prep);
    token_t bucket_c;
    token_t bucket_e;
    token_t coupled_sat;
    token_t coupled_fit;
    logic   over;
    logic   green_fits;
    token_t committed_refill;
    token_t committed_green;
    logic   coupled;
    logic   sat_a;
    logic   sat_b;
    logic   yellow_fits;
    token_t excess_refill;
    token_t excess_yellow;
    logic   red_in;
    loop_t  result;

    bucket_c         = token_t'(stage.committed);
    bucket_e         = token_t'(stage.excess);

    // three-operand sums, each one carry chain
    coupled_sat      = bucket_c + bucket_e + prep.coupled_bias;
    coupled_fit      = bucket_c + bucket_e + prep.coupled_yellow_bias;

    // committed bucket
    over             = bucket_c > prep.over_limit;
    green_fits       = over ? prep.green_when_full : (bucket_c >= prep.green_limit);
    committed_refill = over ? prep.committed_full : bucket_c + prep.add_committed;
    committed_green  = over ? prep.committed_less_len : bucket_c + prep.green_offset;

    // excess bucket, with the committed overflow when coupled
    coupled          = stage.cfg.coupling && over;
    sat_a            = bucket_e > prep.excess_limit;
    sat_b            = !coupled_sat[TOKEN_W-1];
    if (coupled) begin
      yellow_fits = sat_b ? prep.yellow_when_full : !coupled_fit[TOKEN_W-1];
      excess_refill = sat_b ? prep.excess_full : bucket_c + bucket_e + prep.coupled_offset;
      excess_yellow = sat_b ? prep.excess_less_len : bucket_c + bucket_e + prep.coupled_yellow_bias;
    end else begin
      yellow_fits   = sat_a ? prep.yellow_when_full : (bucket_e >= prep.yellow_limit);
      excess_refill = sat_a ? prep.excess_full : bucket_e + prep.add_excess;
      excess_yellow = sat_a ? prep.excess_less_len : bucket_e + prep.yellow_offset;
    end

    // color
    red_in           = stage.cfg.mark_all_red && stage.red;
    result.green     = !red_in && !(stage.cfg.color_aware && stage.dei) && green_fits;
    result.yellow    = !red_in && !result.green && yellow_fits;

    result.committed = BUCKET_W'(committed_refill);
    result.excess    = BUCKET_W'(excess_refill);
    result.red       = stage.red;
    if (stage.charge) begin
      if (result.green) result.committed = BUCKET_W'(committed_green);
      if (result.yellow) result.excess = BUCKET_W'(excess_yellow);
      if (!result.green && !result.yellow && stage.cfg.mark_all_red) result.red = 1'b1;
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The loop runs on the stage as read and on the stage patched with the
  // write of the cycle before, and the forwarding select picks the result,
  // so the select ends the loop instead of starting it.
  meter_stage_t patched;
  loop_t        plain_result;
  loop_t        patched_result;
  loop_t        result;

  always_comb begin
    patched = i_stage;
    if (i_wr.en_committed) patched.committed = i_wr.committed;
    if (i_wr.en_excess) patched.excess = i_wr.excess;
    if (i_wr.en_red) patched.red = i_wr.red;
    plain_result   = run(i_stage, i_prep);
    patched_result = run(patched, i_prep);
    result         = i_patch_hit ? patched_result : plain_result;
  end

  assign o_color       = result.green ? COLOR_GREEN : (result.yellow ? COLOR_YELLOW : COLOR_RED);
  assign o_drop_yellow = i_stage.cfg.drop_yellow;
  assign o_committed   = result.committed;
  assign o_excess      = result.excess;
  assign o_red         = result.red;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_buckets_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && (i_patch_hit ? patched.committed : i_stage.committed)
                 <= BUCKET_W'({i_stage.cfg.cbs, FRAC_W'(0)})
      |-> result.committed <= BUCKET_W'({i_stage.cfg.cbs, FRAC_W'(0)}));
`endif

endmodule
