// ============================================================================
// rbt_psfp_meter.sv : two-rate three-color flow meter engine
// ============================================================================
module rbt_psfp_meter
  import rbt_pkg::*;
  import rbt_psfp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic               i_req_valid,
    input logic [METER_W-1:0] i_req_meter,
    input logic               i_req_charge,
    input logic [  LEN_W-1:0] i_req_length,
    input logic               i_req_dei,

    output logic   o_res_valid,
    output color_e o_res_color,
    output logic   o_res_drop_yellow,

    output logic     o_init_done,
    input  ctl_req_t i_ctl_req,
    output cfg_rsp_t o_ctl_rsp
);

  // frame and burst sizes, summed ahead of the products
  typedef struct packed {
    token_t committed_full;
    token_t excess_full;
    token_t length;
    token_t coupled_full;
    token_t coupled_length;
    token_t committed_less_len;
    token_t excess_less_len;
    logic   green_when_full;
    logic   yellow_when_full;
  } sizes_t;

  // --------------------------------------------------------------------------
  // Free-running cycle counter
  // --------------------------------------------------------------------------
  logic [31:0] stamp_low_r;
  logic [31:0] stamp_high_r;
  logic [31:0] stamp_high_less_r;
  logic        stamp_carry_r;

  // The high half steps together with the wrap of the low half, so the
  // carry is prepared one cycle early.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stamp_low_r <= '0;
      stamp_high_r <= '0;
      stamp_high_less_r <= '1;
      stamp_carry_r <= 1'b0;
    end else begin
      stamp_low_r  <= stamp_low_r + 32'd1;
      stamp_high_r <= stamp_high_r + 32'(stamp_carry_r);
      if (stamp_carry_r) stamp_high_less_r <= stamp_high_r;
      stamp_carry_r <= (stamp_low_r == 32'hFFFF_FFFE);
    end
  end

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------
  logic                         fill_valid;
  meter_wr_t                    fill;

  logic                         ctl_read;
  logic                         ram_rd_en;
  logic         [  METER_W-1:0] ram_rd_addr;
  logic                         cfg_wr_en;
  logic         [  METER_W-1:0] cfg_wr_addr;
  meter_cfg_t                   cfg_wr_data;
  meter_cfg_t                   cfg_rd_data;
  logic         [ BUCKET_W-1:0] committed_rd;
  logic         [ BUCKET_W-1:0] excess_rd;
  logic                         red_rd;
  logic         [  STAMP_W-1:0] stamp_rd;

  meter_wr_t                    wr_r;
  meter_wr_t                    wr_nxt;
  meter_wr_t                    wr_last_r;

  meter_stage_t                 s2_r;
  meter_stage_t                 s3_r;
  meter_stage_t                 s4_r;
  meter_stage_t                 s5_r;
  meter_stage_t                 s6_r;
  logic                         s2_valid_r;
  logic                         s3_valid_r;
  logic                         s4_valid_r;
  logic                         s5_valid_r;
  logic                         s6_valid_r;
  logic         [         31:0] s2_high_less_r;
  logic                         s2_found_r;
  logic         [          2:0] s2_found_age_r;
  logic                         s2_found_fill_r;
  logic                         wr_frame_r;
  meter_prep_t                  prep_r;
  sizes_t                       sizes_r;

  logic         [ELAPSED_W-1:0] elapsed;
  logic         [ REFILL_W-1:0] add_committed;
  logic         [ REFILL_W-1:0] add_excess;

  // --------------------------------------------------------------------------
  // Forwarding of bucket writes
  // --------------------------------------------------------------------------
  // The stamp is not forwarded, because stage 1 finds it among the frames
  // in flight.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic meter_stage_t patch(input meter_stage_t stage, input meter_wr_t wr);
    meter_stage_t result;
    result = stage;
    if (wr.valid && wr.meter == stage.meter) begin
      if (wr.en_committed) result.committed = wr.committed;
      if (wr.en_excess) result.excess = wr.excess;
      if (wr.en_red) result.red = wr.red;
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Tables
  // --------------------------------------------------------------------------
  assign ram_rd_en   = i_req_valid || ctl_read;
  assign ram_rd_addr = i_req_valid ? i_req_meter : i_ctl_req.index[METER_W-1:0];

  rbt_ram_1r1w #(
      .DEPTH(NUM_METERS),
      .WIDTH($bits(meter_cfg_t))
  ) u_cfg_ram (
      .i_clk    (i_clk),
      .i_wr_en  (cfg_wr_en),
      .i_wr_addr(cfg_wr_addr),
      .i_wr_data(cfg_wr_data),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_addr),
      .o_rd_data(cfg_rd_data)
  );

  rbt_ram_1r1w #(
      .DEPTH(NUM_METERS),
      .WIDTH(BUCKET_W)
  ) u_committed_ram (
      .i_clk    (i_clk),
      .i_wr_en  (wr_r.valid && wr_r.en_committed),
      .i_wr_addr(wr_r.meter),
      .i_wr_data(wr_r.committed),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_addr),
      .o_rd_data(committed_rd)
  );

  rbt_ram_1r1w #(
      .DEPTH(NUM_METERS),
      .WIDTH(BUCKET_W)
  ) u_excess_ram (
      .i_clk    (i_clk),
      .i_wr_en  (wr_r.valid && wr_r.en_excess),
      .i_wr_addr(wr_r.meter),
      .i_wr_data(wr_r.excess),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_addr),
      .o_rd_data(excess_rd)
  );

  rbt_ram_1r1w #(
      .DEPTH(NUM_METERS),
      .WIDTH(1)
  ) u_red_ram (
      .i_clk    (i_clk),
      .i_wr_en  (wr_r.valid && wr_r.en_red),
      .i_wr_addr(wr_r.meter),
      .i_wr_data(wr_r.red),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_addr),
      .o_rd_data(red_rd)
  );

  rbt_ram_1r1w #(
      .DEPTH(NUM_METERS),
      .WIDTH(STAMP_W)
  ) u_stamp_ram (
      .i_clk    (i_clk),
      .i_wr_en  (wr_r.valid && wr_r.en_stamp),
      .i_wr_addr(wr_r.meter),
      .i_wr_data(wr_r.stamp),
      .i_rd_en  (i_req_valid),
      .i_rd_addr(i_req_meter),
      .o_rd_data(stamp_rd)
  );

  // --------------------------------------------------------------------------
  // Stage 1: last update of the same meter still in flight
  // --------------------------------------------------------------------------
  // The stamp steps once a cycle, so a frame found in flight at stage k was
  // stamped k - 1 cycles before the request, and the write stage six. Fill
  // writes stamp 0. The age alone is carried, which keeps the subtract of
  // stage 2 on the table read.
  logic       found;
  logic [2:0] found_age;
  logic       found_fill;

  always_comb begin
    found      = 1'b1;
    found_age  = 3'd1;
    found_fill = 1'b0;
    if (s2_valid_r && s2_r.meter == i_req_meter) begin
      found_age = 3'd1;
    end else if (s3_valid_r && s3_r.meter == i_req_meter) begin
      found_age = 3'd2;
    end else if (s4_valid_r && s4_r.meter == i_req_meter) begin
      found_age = 3'd3;
    end else if (s5_valid_r && s5_r.meter == i_req_meter) begin
      found_age = 3'd4;
    end else if (s6_valid_r && s6_r.meter == i_req_meter) begin
      found_age = 3'd5;
    end else if (wr_r.valid && wr_r.en_stamp && wr_r.meter == i_req_meter) begin
      found_age  = 3'd6;
      found_fill = !wr_frame_r;
    end else begin
      found = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= i_req_valid;
    end
    s2_r.meter      <= i_req_meter;
    s2_r.charge     <= i_req_charge;
    s2_r.length     <= i_req_length;
    s2_r.dei        <= i_req_dei;
    s2_r.stamp      <= {stamp_high_r, stamp_low_r};
    s2_r.cfg        <= '0;
    s2_r.committed  <= '0;
    s2_r.excess     <= '0;
    s2_r.red        <= 1'b0;
    s2_high_less_r  <= stamp_high_less_r;
    s2_found_r      <= found;
    s2_found_age_r  <= found_age;
    s2_found_fill_r <= found_fill;
  end

  // --------------------------------------------------------------------------
  // Stage 2: read data, elapsed cycles
  // --------------------------------------------------------------------------
  meter_stage_t                 s2_data;
  logic         [         32:0] low_diff;
  logic                         same_high;
  logic                         next_high;
  logic         [ELAPSED_W-1:0] read_elapsed;
  logic         [ELAPSED_W-1:0] found_elapsed;

  always_comb begin
    s2_data = s2_r;
    s2_data.cfg = cfg_rd_data;
    s2_data.committed = committed_rd;
    s2_data.excess = excess_rd;
    s2_data.red = red_rd;
    s2_data = patch(patch(s2_data, wr_last_r), wr_r);

    // A gap of 2^32 cycles or more saturates, which fills any bucket whose
    // rate brings it from empty to full within 8.9 s.
    low_diff = {1'b0, s2_r.stamp[31:0]} - {1'b0, stamp_rd[31:0]};
    same_high = (s2_r.stamp[63:32] == stamp_rd[63:32]);
    next_high = (s2_high_less_r == stamp_rd[63:32]) && low_diff[32];
    read_elapsed = (same_high || next_high) ? low_diff[31:0] : '1;

    if (!s2_found_fill_r) begin
      found_elapsed = ELAPSED_W'(s2_found_age_r);
    end else if (s2_r.stamp[63:32] == '0) begin
      found_elapsed = s2_r.stamp[31:0];
    end else begin
      found_elapsed = '1;
    end
    elapsed = s2_found_r ? found_elapsed : read_elapsed;
  end

  rbt_psfp_mul u_mul_committed (
      .i_clk    (i_clk),
      .i_elapsed(elapsed),
      .i_rate   (s3_r.cfg.cir),
      .o_product(add_committed)
  );

  rbt_psfp_mul u_mul_excess (
      .i_clk    (i_clk),
      .i_elapsed(elapsed),
      .i_rate   (s3_r.cfg.eir),
      .o_product(add_excess)
  );

  // --------------------------------------------------------------------------
  // Stages 3 to 5: carry the frame beside the multipliers
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
      s5_valid_r <= 1'b0;
      s6_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
      s5_valid_r <= s4_valid_r;
      s6_valid_r <= s5_valid_r;
    end
    s3_r <= patch(s2_data, wr_r);
    s4_r <= patch(s3_r, wr_r);
    s5_r <= patch(s4_r, wr_r);
    // The write of this cycle is patched in at the end, so the bucket loop
    // starts from a register and the select ends the loop.
    s6_r <= patch(patch(s5_r, wr_r), wr_nxt);
  end

  // --------------------------------------------------------------------------
  // Stages 4 and 5: sizes, then thresholds for the bucket loop
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    token_t cf;
    token_t ef;
    token_t lf;
    cf = token_t'({s4_r.cfg.cbs, FRAC_W'(0)});
    ef = token_t'({s4_r.cfg.ebs, FRAC_W'(0)});
    lf = token_t'({s4_r.length, FRAC_W'(0)});
    sizes_r.committed_full     <= cf;
    sizes_r.excess_full        <= ef;
    sizes_r.length             <= lf;
    sizes_r.coupled_full       <= cf + ef + token_t'(1);
    sizes_r.coupled_length     <= cf + lf;
    sizes_r.committed_less_len <= cf - lf;
    sizes_r.excess_less_len    <= ef - lf;
    sizes_r.green_when_full    <= (lf <= cf);
    sizes_r.yellow_when_full   <= (lf <= ef);
  end

  always_ff @(posedge i_clk) begin
    token_t ac;
    token_t ae;
    ac = token_t'(add_committed);
    ae = token_t'(add_excess);
    prep_r.committed_full      <= sizes_r.committed_full;
    prep_r.excess_full         <= sizes_r.excess_full;
    prep_r.add_committed       <= ac;
    prep_r.add_excess          <= ae;
    prep_r.over_limit          <= sizes_r.committed_full - ac;
    prep_r.green_limit         <= sizes_r.length - ac;
    prep_r.green_offset        <= ac - sizes_r.length;
    prep_r.committed_less_len  <= sizes_r.committed_less_len;
    prep_r.green_when_full     <= sizes_r.green_when_full;
    prep_r.excess_limit        <= sizes_r.excess_full - ae;
    prep_r.yellow_limit        <= sizes_r.length - ae;
    prep_r.yellow_offset       <= ae - sizes_r.length;
    prep_r.coupled_offset      <= ac + ae - sizes_r.committed_full;
    prep_r.coupled_bias        <= ac + ae - sizes_r.coupled_full;
    prep_r.coupled_yellow_bias <= ac + ae - sizes_r.coupled_length;
    prep_r.excess_less_len     <= sizes_r.excess_less_len;
    prep_r.yellow_when_full    <= sizes_r.yellow_when_full;
  end

  // --------------------------------------------------------------------------
  // Stage 6: bucket loop
  // --------------------------------------------------------------------------
  color_e                loop_color;
  logic                  loop_drop_yellow;
  logic   [BUCKET_W-1:0] committed_new;
  logic   [BUCKET_W-1:0] excess_new;
  logic                  red_new;

  rbt_psfp_meter_loop u_loop (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (s6_valid_r),
      .i_stage      (s6_r),
      .i_prep       (prep_r),
      .o_color      (loop_color),
      .o_drop_yellow(loop_drop_yellow),
      .o_committed  (committed_new),
      .o_excess     (excess_new),
      .o_red        (red_new)
  );

  assign o_res_valid       = s6_valid_r;
  assign o_res_color       = loop_color;
  assign o_res_drop_yellow = loop_drop_yellow;

  // --------------------------------------------------------------------------
  // Write stage
  // --------------------------------------------------------------------------
  always_comb begin
    wr_nxt = '0;
    if (s6_valid_r) begin
      wr_nxt.valid        = 1'b1;
      wr_nxt.meter        = s6_r.meter;
      wr_nxt.en_committed = 1'b1;
      wr_nxt.en_excess    = 1'b1;
      wr_nxt.en_red       = 1'b1;
      wr_nxt.en_stamp     = 1'b1;
      wr_nxt.committed    = committed_new;
      wr_nxt.excess       = excess_new;
      wr_nxt.red          = red_new;
      wr_nxt.stamp        = s6_r.stamp;
    end else if (fill_valid) begin
      wr_nxt = fill;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_r.valid      <= 1'b0;
      wr_last_r.valid <= 1'b0;
      wr_frame_r      <= 1'b0;
    end else begin
      wr_r.valid      <= wr_nxt.valid;
      wr_last_r.valid <= wr_r.valid;
      wr_frame_r      <= s6_valid_r;
    end
    wr_r[$bits(meter_wr_t)-2:0]      <= wr_nxt[$bits(meter_wr_t)-2:0];
    wr_last_r[$bits(meter_wr_t)-2:0] <= wr_r[$bits(meter_wr_t)-2:0];
  end

  // --------------------------------------------------------------------------
  // Register access and initialization sweep
  // --------------------------------------------------------------------------
  rbt_psfp_meter_ctl u_ctl (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (i_req_valid),
      .i_frame_busy (s6_valid_r),
      .o_init_done  (o_init_done),
      .i_ctl_req    (i_ctl_req),
      .o_ctl_rsp    (o_ctl_rsp),
      .o_read       (ctl_read),
      .i_cfg_rd_data(cfg_rd_data),
      .i_red_rd     (red_rd),
      .o_cfg_wr_en  (cfg_wr_en),
      .o_cfg_wr_addr(cfg_wr_addr),
      .o_cfg_wr_data(cfg_wr_data),
      .o_fill_valid (fill_valid),
      .o_fill       (fill)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_result_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid |-> ##(METER_LATENCY) o_res_valid);
  a_write_after_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s6_valid_r |=> wr_r.valid && wr_r.en_stamp);
  a_fill_stamp_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_r.valid && wr_r.en_stamp && !wr_frame_r |-> wr_r.stamp == '0);
  a_frame_stamp_age :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_r.valid && wr_frame_r |-> wr_r.stamp == {stamp_high_r, stamp_low_r} - STAMP_W'(6));
`endif

endmodule
