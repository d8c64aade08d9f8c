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

  typedef logic signed [TOKEN_W-1:0] token_t;

  typedef enum logic [2:0] {
    CTL_SWEEP,
    CTL_IDLE,
    CTL_DATA,
    CTL_FILL,
    CTL_DONE
  } ctl_state_e;

  // bucket state written back by a frame or by the control path
  typedef struct packed {
    logic                valid;
    logic [METER_W-1:0]  meter;
    logic                en_committed;
    logic                en_excess;
    logic                en_red;
    logic                en_stamp;
    logic [BUCKET_W-1:0] committed;
    logic [BUCKET_W-1:0] excess;
    logic                red;
    logic [STAMP_W-1:0]  stamp;
  } state_wr_t;

  typedef struct packed {
    logic [METER_W-1:0]  meter;
    logic                charge;
    logic [LEN_W-1:0]    length;
    logic                dei;
    logic [STAMP_W-1:0]  stamp;
    meter_cfg_t          cfg;
    logic [BUCKET_W-1:0] committed;
    logic [BUCKET_W-1:0] excess;
    logic                red;
  } stage_t;

  // thresholds prepared ahead of the bucket loop
  typedef struct packed {
    token_t committed_full;
    token_t excess_full;
    token_t add_committed;
    token_t add_excess;
    token_t over_limit;
    token_t green_limit;
    token_t green_offset;
    token_t committed_less_len;
    logic   green_when_full;
    token_t excess_limit;
    token_t yellow_limit;
    token_t yellow_offset;
    token_t coupled_offset;
    token_t coupled_bias;
    token_t coupled_yellow_bias;

    token_t excess_less_len;
    logic   yellow_when_full;
  } prep_t;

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
  ctl_state_e                 ctl_state_r;
  ctl_state_e                 ctl_state_nxt;
  logic       [  METER_W-1:0] sweep_index_r;
  logic                       init_done_r;
  cfg_rsp_t                   rsp_r;
  cfg_rsp_t                   rsp_nxt;
  state_wr_t                  fill_r;
  state_wr_t                  fill_nxt;

  logic                       ctl_read;
  logic                       ram_rd_en;
  logic       [  METER_W-1:0] ram_rd_addr;
  logic                       cfg_wr_en;
  logic       [  METER_W-1:0] cfg_wr_addr;
  meter_cfg_t                 cfg_wr_data;
  meter_cfg_t                 cfg_rd_data;
  meter_cfg_t                 cfg_merged;
  logic       [ BUCKET_W-1:0] committed_rd;
  logic       [ BUCKET_W-1:0] excess_rd;
  logic                       red_rd;
  logic       [  STAMP_W-1:0] stamp_rd;

  state_wr_t                  wr_r;
  state_wr_t                  wr_nxt;
  state_wr_t                  wr_last_r;

  stage_t                     s2_r;
  stage_t                     s3_r;
  stage_t                     s4_r;
  stage_t                     s5_r;
  stage_t                     s6_r;
  logic                       s2_valid_r;
  logic                       s3_valid_r;
  logic                       s4_valid_r;
  logic                       s5_valid_r;
  logic                       s6_valid_r;
  logic       [         31:0] s2_high_less_r;
  logic       [ELAPSED_W-1:0] elapsed_r;
  logic                       s2_found_r;
  logic       [          2:0] s2_found_age_r;
  logic                       s2_found_fill_r;
  logic                       wr_frame_r;
  prep_t                      prep_r;
  sizes_t                     sizes_r;
  logic                       patch_hit_r;

  logic       [ELAPSED_W-1:0] elapsed;
  logic       [ REFILL_W-1:0] add_committed;
  logic       [ REFILL_W-1:0] add_excess;

  // --------------------------------------------------------------------------
  // Forwarding of bucket writes
  // --------------------------------------------------------------------------
  // The stamp is not forwarded, because stage 1 finds it among the frames
  // in flight.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic stage_t patch(input stage_t stage, input state_wr_t wr);
    stage_t result;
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
  stage_t                 s2_data;
  logic   [         32:0] low_diff;
  logic                   same_high;
  logic                   next_high;
  logic   [ELAPSED_W-1:0] read_elapsed;
  logic   [ELAPSED_W-1:0] found_elapsed;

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
      .i_elapsed(elapsed_r),
      .i_rate   (s3_r.cfg.cir),
      .o_product(add_committed)
  );

  rbt_psfp_mul u_mul_excess (
      .i_clk    (i_clk),
      .i_elapsed(elapsed_r),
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
    elapsed_r <= elapsed;
    s3_r <= patch(s2_data, wr_r);
    s4_r <= patch(s3_r, wr_r);
    s5_r <= patch(s4_r, wr_r);
    s6_r <= patch(s5_r, wr_r);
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
  // Every sum is taken against a threshold prepared in stage 5, so the loop
  // from the write stage back to here holds one carry chain. The forwarding
  // select is decided a stage early for the same reason. The loop values
  // stay within the bucket width, so their top bits go unused.
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t                s6_data;
  token_t                bucket_c;
  token_t                bucket_e;
  token_t                coupled_sat;
  token_t                coupled_fit;
  logic                  over;
  logic                  green_fits;
  token_t                committed_refill;
  token_t                committed_green;
  logic                  coupled;
  logic                  sat_a;
  logic                  sat_b;
  logic                  yellow_fits;
  token_t                excess_refill;
  token_t                excess_yellow;
  logic                  red_in;
  logic                  green;
  logic                  yellow;
  logic   [BUCKET_W-1:0] committed_new;
  logic   [BUCKET_W-1:0] excess_new;
  logic                  red_new;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    s6_data = s6_r;
    if (patch_hit_r) begin
      if (wr_r.en_committed) s6_data.committed = wr_r.committed;
      if (wr_r.en_excess) s6_data.excess = wr_r.excess;
      if (wr_r.en_red) s6_data.red = wr_r.red;
    end
    bucket_c         = token_t'(s6_data.committed);
    bucket_e         = token_t'(s6_data.excess);

    // three-operand sums, each one carry chain
    coupled_sat      = bucket_c + bucket_e + prep_r.coupled_bias;
    coupled_fit      = bucket_c + bucket_e + prep_r.coupled_yellow_bias;

    // committed bucket
    over             = bucket_c > prep_r.over_limit;
    green_fits       = over ? prep_r.green_when_full : (bucket_c >= prep_r.green_limit);
    committed_refill = over ? prep_r.committed_full : bucket_c + prep_r.add_committed;
    committed_green  = over ? prep_r.committed_less_len : bucket_c + prep_r.green_offset;

    // excess bucket, with the committed overflow when coupled
    coupled          = s6_data.cfg.coupling && over;
    sat_a            = bucket_e > prep_r.excess_limit;
    sat_b            = !coupled_sat[TOKEN_W-1];
    if (coupled) begin
      yellow_fits = sat_b ? prep_r.yellow_when_full : !coupled_fit[TOKEN_W-1];
      excess_refill = sat_b ? prep_r.excess_full : bucket_c + bucket_e + prep_r.coupled_offset;
      excess_yellow = sat_b ? prep_r.excess_less_len
                            : bucket_c + bucket_e + prep_r.coupled_yellow_bias;
    end else begin
      yellow_fits   = sat_a ? prep_r.yellow_when_full : (bucket_e >= prep_r.yellow_limit);
      excess_refill = sat_a ? prep_r.excess_full : bucket_e + prep_r.add_excess;
      excess_yellow = sat_a ? prep_r.excess_less_len : bucket_e + prep_r.yellow_offset;
    end

    // color
    red_in        = s6_data.cfg.mark_all_red && s6_data.red;
    green         = !red_in && !(s6_data.cfg.color_aware && s6_data.dei) && green_fits;
    yellow        = !red_in && !green && yellow_fits;

    committed_new = BUCKET_W'(committed_refill);
    excess_new    = BUCKET_W'(excess_refill);
    red_new       = s6_data.red;
    if (s6_data.charge) begin
      if (green) committed_new = BUCKET_W'(committed_green);
      if (yellow) excess_new = BUCKET_W'(excess_yellow);
      if (!green && !yellow && s6_data.cfg.mark_all_red) red_new = 1'b1;
    end
  end

  assign o_res_valid       = s6_valid_r;
  assign o_res_color       = green ? COLOR_GREEN : (yellow ? COLOR_YELLOW : COLOR_RED);
  assign o_res_drop_yellow = s6_data.cfg.drop_yellow;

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
    end else if (ctl_state_r == CTL_SWEEP || ctl_state_r == CTL_FILL) begin
      wr_nxt = fill_r;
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
    wr_r[$bits(state_wr_t)-2:0]      <= wr_nxt[$bits(state_wr_t)-2:0];
    patch_hit_r                      <= wr_nxt.valid && (wr_nxt.meter == s5_r.meter);
    wr_last_r[$bits(state_wr_t)-2:0] <= wr_r[$bits(state_wr_t)-2:0];
  end

  // --------------------------------------------------------------------------
  // Register access and initialization sweep
  // --------------------------------------------------------------------------
  assign ctl_read = (ctl_state_r == CTL_IDLE) && i_ctl_req.valid && !i_req_valid
                 && (i_ctl_req.sel <= SEL_METER_CFG);

  always_comb begin
    cfg_merged = cfg_rd_data;
    case (i_ctl_req.sel)
      SEL_CIR: cfg_merged.cir = i_ctl_req.wdata;
      SEL_CBS: cfg_merged.cbs = i_ctl_req.wdata[BURST_W-1:0];
      SEL_EIR: cfg_merged.eir = i_ctl_req.wdata;
      SEL_EBS: cfg_merged.ebs = i_ctl_req.wdata[BURST_W-1:0];
      default: begin
        cfg_merged.coupling     = i_ctl_req.wdata[0];
        cfg_merged.color_aware  = i_ctl_req.wdata[1];
        cfg_merged.drop_yellow  = i_ctl_req.wdata[2];
        cfg_merged.mark_all_red = i_ctl_req.wdata[3];
      end
    endcase
  end

  always_comb begin
    ctl_state_nxt = ctl_state_r;
    rsp_nxt       = '0;
    fill_nxt      = fill_r;
    cfg_wr_en     = 1'b0;
    cfg_wr_addr   = i_ctl_req.index[METER_W-1:0];
    cfg_wr_data   = cfg_merged;

    case (ctl_state_r)
      CTL_SWEEP: begin
        cfg_wr_en = 1'b1;
        cfg_wr_addr = sweep_index_r;
        cfg_wr_data = '0;
        fill_nxt = '{
            valid: 1'b1,
            meter: sweep_index_r + 1'b1,
            en_committed: 1'b1,
            en_excess: 1'b1,
            en_red: 1'b1,
            en_stamp: 1'b1,
            default: '0
        };
        if (sweep_index_r == METER_W'(NUM_METERS - 1)) begin
          ctl_state_nxt = CTL_IDLE;
        end
      end

      CTL_IDLE: begin
        if (i_ctl_req.valid) begin
          if (i_ctl_req.sel > SEL_METER_CFG) begin
            rsp_nxt       = '{ready: 1'b1, err: 1'b1, rdata: '0};
            ctl_state_nxt = CTL_DONE;
          end else if (ctl_read) begin
            ctl_state_nxt = CTL_DATA;
          end
        end
      end

      CTL_DATA: begin
        if (!i_ctl_req.write) begin
          rsp_nxt.ready = 1'b1;
          case (i_ctl_req.sel)
            SEL_CIR: rsp_nxt.rdata = cfg_rd_data.cir;
            SEL_CBS: rsp_nxt.rdata = 32'(cfg_rd_data.cbs);
            SEL_EIR: rsp_nxt.rdata = cfg_rd_data.eir;
            SEL_EBS: rsp_nxt.rdata = 32'(cfg_rd_data.ebs);
            default: begin
              rsp_nxt.rdata = {
                27'h0,
                red_rd,
                cfg_rd_data.mark_all_red,
                cfg_rd_data.drop_yellow,
                cfg_rd_data.color_aware,
                cfg_rd_data.coupling
              };
            end
          endcase
          ctl_state_nxt = CTL_DONE;
        end else begin
          cfg_wr_en             = 1'b1;
          fill_nxt              = '0;
          fill_nxt.valid        = 1'b1;
          fill_nxt.meter        = i_ctl_req.index[METER_W-1:0];
          fill_nxt.committed    = {i_ctl_req.wdata[BURST_W-1:0], FRAC_W'(0)};
          fill_nxt.excess       = {i_ctl_req.wdata[BURST_W-1:0], FRAC_W'(0)};
          fill_nxt.en_committed = (i_ctl_req.sel == SEL_CBS);
          fill_nxt.en_excess    = (i_ctl_req.sel == SEL_EBS);
          fill_nxt.en_red       = (i_ctl_req.sel == SEL_METER_CFG) && !i_ctl_req.wdata[4];
          if (fill_nxt.en_committed || fill_nxt.en_excess || fill_nxt.en_red) begin
            ctl_state_nxt = CTL_FILL;
          end else begin
            rsp_nxt.ready = 1'b1;
            ctl_state_nxt = CTL_DONE;
          end
        end
      end

      CTL_FILL: begin
        if (!s6_valid_r) begin
          rsp_nxt.ready = 1'b1;
          ctl_state_nxt = CTL_DONE;
        end
      end

      default: begin
        ctl_state_nxt = CTL_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_state_r <= CTL_SWEEP;
      sweep_index_r <= '0;
      init_done_r <= 1'b0;
      rsp_r <= '0;
      fill_r <= '{
          valid: 1'b1,
          en_committed: 1'b1,
          en_excess: 1'b1,
          en_red: 1'b1,
          en_stamp: 1'b1,
          default: '0
      };
    end else begin
      ctl_state_r   <= ctl_state_nxt;
      sweep_index_r <= sweep_index_r + METER_W'(ctl_state_r == CTL_SWEEP);
      init_done_r   <= init_done_r || (ctl_state_r == CTL_SWEEP && ctl_state_nxt == CTL_IDLE);
      rsp_r         <= rsp_nxt;
      fill_r        <= fill_nxt;
    end
  end

  assign o_ctl_rsp   = rsp_r;
  assign o_init_done = init_done_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_frame_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctl_state_r == CTL_SWEEP |-> !i_req_valid);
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
  a_buckets_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s6_valid_r && s6_data.committed <= BUCKET_W'({s6_data.cfg.cbs, FRAC_W'(0)})
      |-> committed_new <= BUCKET_W'({s6_data.cfg.cbs, FRAC_W'(0)}));
  a_rsp_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ctl_rsp.ready |=> !o_ctl_rsp.ready);
`endif

endmodule
