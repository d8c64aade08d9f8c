// ============================================================================
// rbt_psfp_filter.sv : stream filter table and decision pipeline
// ============================================================================
module rbt_psfp_filter
  import rbt_pkg::*;
  import rbt_psfp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_evt_valid,
    input  evt_t i_evt,
    output logic o_mid_valid,
    output evt_t o_mid_evt,
    output logic o_evt_valid,
    output evt_t o_evt,

    // stream gate states sampled at START
    input gate_state_t [NUM_SGATES-1:0] i_gate_state,

    // flow meter engine
    output logic                 o_meter_valid,
    output logic   [METER_W-1:0] o_meter_index,
    output logic                 o_meter_charge,
    output logic   [  LEN_W-1:0] o_meter_length,
    output logic                 o_meter_dei,
    input  logic                 i_meter_valid,
    input  color_e               i_meter_color,
    input  logic                 i_meter_drop_yellow,

    output logic     o_init_done,
    input  ctl_req_t i_ctl_req,
    output cfg_rsp_t o_ctl_rsp
);

  localparam int unsigned DEPTH = METER_LATENCY - 1;  // stages 2 to 5 wait for the meter

  typedef enum logic [2:0] {
    CTL_SWEEP,
    CTL_IDLE,
    CTL_DATA,
    CTL_COUNT,
    CTL_CLEAR,
    CTL_DONE
  } ctl_state_e;

  typedef struct packed {
    logic                valid;
    logic [HANDLE_W-1:0] handle;
    logic                blocked;
  } block_wr_t;

  // frame recorded at START for its END, with the filter row of the START
  typedef struct packed {
    logic               matched;
    logic               dropped;
    logic               ipv_valid;
    logic [CLASS_W-1:0] ipv;
    logic               meter_used;
    logic [METER_W-1:0] meter;
    logic               block_oversize;
    logic [LEN_W-1:0]   max_sdu;
  } port_state_t;

  typedef struct packed {
    evt_t                    evt;
    logic [NUM_COUNTERS-1:0] mask;     // counts decided before the meter
    logic                    judge;    // END still to be passed or dropped by color
    logic                    metered;
  } stage_t;

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------
  ctl_state_e                     ctl_state_r;
  ctl_state_e                     ctl_state_nxt;
  logic        [    HANDLE_W-1:0] sweep_index_r;
  logic                           sweep_done_r;
  cfg_rsp_t                       rsp_r;
  cfg_rsp_t                       rsp_nxt;

  logic                           dp_read;
  logic                           ctl_read;
  logic                           ctl_count_read;
  logic                           cfg_rd_en;
  logic        [    HANDLE_W-1:0] cfg_rd_addr;
  filter_cfg_t                    cfg_rd_data;
  logic                           cfg_wr_en;
  logic        [    HANDLE_W-1:0] cfg_wr_addr;
  filter_cfg_t                    cfg_wr_data;
  filter_cfg_t                    cfg_merged;
  logic                           blocked_rd;
  block_wr_t                      block_wr_r;
  block_wr_t                      block_wr_nxt;
  block_wr_t                      block_last_r;

  logic                           s1_valid_r;
  evt_t                           s1_evt_r;
  // verilator lint_off UNUSEDSIGNAL
  port_state_t                    rec0;
  // verilator lint_on UNUSEDSIGNAL
  logic                           sdu_fail0;
  logic                           sdu_fail1_r;
  port_state_t [   NUM_PORTS-1:0] port_state_r;
  port_state_t                    port_state_nxt;
  logic                           port_write;
  logic                           dp_block;

  logic        [       DEPTH-1:0] stage_valid_r;
  stage_t      [       DEPTH-1:0] stage_r;
  stage_t                         s1_out;
  stage_t                         last;

  logic                           count_busy;
  logic                           count_valid;
  logic        [NUM_COUNTERS-1:0] count_mask;
  count_word_t                    count_rd_data;
  logic                           count_init_done;

  logic                           out_valid_r;
  evt_t                           out_evt_r;
  evt_t                           out_evt;

  // --------------------------------------------------------------------------
  // Filter table and blocked flags
  // --------------------------------------------------------------------------
  assign dp_read     = i_evt_valid && i_evt.hit;
  assign cfg_rd_en   = dp_read || ctl_read;
  assign cfg_rd_addr = dp_read ? i_evt.handle : i_ctl_req.index;

  rbt_ram_1r1w #(
      .DEPTH(NUM_STREAMS),
      .WIDTH($bits(filter_cfg_t))
  ) u_cfg_ram (
      .i_clk    (i_clk),
      .i_wr_en  (cfg_wr_en),
      .i_wr_addr(cfg_wr_addr),
      .i_wr_data(cfg_wr_data),
      .i_rd_en  (cfg_rd_en),
      .i_rd_addr(cfg_rd_addr),
      .o_rd_data(cfg_rd_data)
  );

  rbt_ram_1r1w #(
      .DEPTH(NUM_STREAMS),
      .WIDTH(1)
  ) u_blocked_ram (
      .i_clk    (i_clk),
      .i_wr_en  (block_wr_r.valid),
      .i_wr_addr(block_wr_r.handle),
      .i_wr_data(block_wr_r.blocked),
      .i_rd_en  (cfg_rd_en),
      .i_rd_addr(cfg_rd_addr),
      .o_rd_data(blocked_rd)
  );

  // --------------------------------------------------------------------------
  // Stage 0: meter request of an END from the record of its START
  // --------------------------------------------------------------------------
  always_comb begin
    rec0 = port_state_r[i_evt.port];
    sdu_fail0 = (rec0.max_sdu != '0) && (i_evt.length > rec0.max_sdu);
    o_meter_valid  = i_evt_valid && (i_evt.kind == EVT_END) && i_evt.hit && rec0.matched
                  && rec0.meter_used;
    o_meter_index = rec0.meter;
    o_meter_length = i_evt.length;
    o_meter_dei = i_evt.dei;
    // A frame dropped on its way still brings the buckets up to date.
    o_meter_charge = (i_evt.drop == DROP_NONE) && !rec0.dropped && !sdu_fail0;
  end

  // --------------------------------------------------------------------------
  // Stage 1: filter, gate and maximum SDU
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_evt_valid;
    end
    s1_evt_r    <= i_evt;
    sdu_fail1_r <= sdu_fail0;
  end

  logic        blocked;
  gate_state_t gate;
  // verilator lint_off UNUSEDSIGNAL
  port_state_t state;
  // verilator lint_on UNUSEDSIGNAL
  logic        enabled;
  logic        prior;
  logic        start_drop;
  logic        matched_end;
  logic        sdu_fail;

  always_comb begin
    // blocked flag with the writes the read did not see
    blocked = blocked_rd;
    if (block_last_r.valid && block_last_r.handle == s1_evt_r.handle) begin
      blocked = block_last_r.blocked;
    end
    if (block_wr_r.valid && block_wr_r.handle == s1_evt_r.handle) begin
      blocked = block_wr_r.blocked;
    end

    gate = '{open: 1'b1, ipv_valid: 1'b0, ipv: '0};
    if (cfg_rd_data.gate_used) begin
      gate = i_gate_state[cfg_rd_data.gate];
    end

    state          = port_state_r[s1_evt_r.port];
    enabled        = s1_evt_r.hit && cfg_rd_data.enable;
    prior          = (s1_evt_r.drop != DROP_NONE);
    start_drop     = blocked || !gate.open;
    matched_end    = s1_evt_r.hit && state.matched;
    sdu_fail       = 1'b0;
    port_write     = 1'b0;
    port_state_nxt = '0;
    block_wr_nxt   = '0;
    dp_block       = 1'b0;

    s1_out         = '0;
    s1_out.evt     = s1_evt_r;

    if (s1_valid_r && s1_evt_r.kind == EVT_START) begin
      port_write = 1'b1;
      if (enabled) begin
        port_state_nxt.matched        = 1'b1;
        s1_out.mask[CNT_MATCHING]     = 1'b1;
        port_state_nxt.meter_used     = cfg_rd_data.meter_used;
        port_state_nxt.meter          = cfg_rd_data.meter;
        port_state_nxt.block_oversize = cfg_rd_data.block_oversize;
        port_state_nxt.max_sdu        = cfg_rd_data.max_sdu;
        if (!prior && start_drop) begin
          port_state_nxt.dropped = 1'b1;
          s1_out.evt.drop = DROP_FILTER;
          s1_out.mask[CNT_GATE_DROP] = 1'b1;
        end else if (!prior && gate.ipv_valid) begin
          port_state_nxt.ipv_valid = 1'b1;
          port_state_nxt.ipv = gate.ipv;
          s1_out.evt.tclass = gate.ipv;
        end
      end
    end

    if (s1_valid_r && s1_evt_r.kind == EVT_END) begin
      port_write = 1'b1;
      if (state.dropped && !prior) begin
        s1_out.evt.drop = DROP_FILTER;
      end
      if (state.ipv_valid) begin
        s1_out.evt.tclass = state.ipv;
      end
      if (matched_end && !prior && !state.dropped) begin
        sdu_fail = sdu_fail1_r;
        if (sdu_fail) begin
          s1_out.evt.drop = DROP_SDU;
          s1_out.mask[CNT_SDU_DROP] = 1'b1;
          if (state.block_oversize) begin
            dp_block     = 1'b1;
            block_wr_nxt = '{valid: 1'b1, handle: s1_evt_r.handle, blocked: 1'b1};
          end
        end else begin
          s1_out.judge   = 1'b1;
          s1_out.metered = state.meter_used;
        end
      end
    end

    if (!dp_block && ctl_state_r == CTL_SWEEP) begin
      block_wr_nxt = '{valid: 1'b1, handle: sweep_index_r, blocked: 1'b0};
    end else if (!dp_block && ctl_state_r == CTL_CLEAR) begin
      block_wr_nxt = '{valid: 1'b1, handle: i_ctl_req.index, blocked: 1'b0};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_state_r       <= '0;
      block_wr_r.valid   <= 1'b0;
      block_last_r.valid <= 1'b0;
    end else begin
      if (port_write) begin
        port_state_r[s1_evt_r.port] <= port_state_nxt;
      end
      block_wr_r.valid   <= block_wr_nxt.valid;
      block_last_r.valid <= block_wr_r.valid;
    end
    block_wr_r.handle    <= block_wr_nxt.handle;
    block_wr_r.blocked   <= block_wr_nxt.blocked;
    block_last_r.handle  <= block_wr_r.handle;
    block_last_r.blocked <= block_wr_r.blocked;
  end

  // --------------------------------------------------------------------------
  // Stages 2 to 6: wait for the meter
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[DEPTH-2:0], s1_valid_r};
    end
    stage_r <= {stage_r[DEPTH-2:0], s1_out};
  end

  // --------------------------------------------------------------------------
  // Stage 6: color, counters and output
  // --------------------------------------------------------------------------
  assign last = stage_r[DEPTH-1];

  always_comb begin
    out_evt    = last.evt;
    count_mask = last.mask;
    if (last.judge) begin
      if (!last.metered || i_meter_color == COLOR_GREEN) begin
        count_mask[CNT_PASSING] = 1'b1;
      end else if (i_meter_color == COLOR_YELLOW && !i_meter_drop_yellow) begin
        count_mask[CNT_PASSING] = 1'b1;
        out_evt.dei = 1'b1;
      end else begin
        count_mask[CNT_RED_DROP] = 1'b1;
        out_evt.drop = DROP_RED;
      end
    end
    count_valid = stage_valid_r[DEPTH-1] && ((last.mask != '0) || last.judge);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= stage_valid_r[DEPTH-1];
    end
    out_evt_r <= out_evt;
  end

  assign o_evt_valid = out_valid_r;
  assign o_evt       = out_evt_r;
  assign o_mid_valid = s1_valid_r;
  assign o_mid_evt   = s1_out.evt;

  rbt_psfp_count u_count (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req_valid (count_valid),
      .i_req_handle(last.evt.handle),
      .i_req_mask  (count_mask),
      .o_port_busy (count_busy),
      .i_ctl_read  (ctl_count_read),
      .i_ctl_handle(i_ctl_req.index),
      .o_ctl_data  (count_rd_data),
      .o_init_done (count_init_done)
  );

  // --------------------------------------------------------------------------
  // Register access and initialization sweep
  // --------------------------------------------------------------------------
  assign ctl_read = (ctl_state_r == CTL_IDLE) && i_ctl_req.valid && !dp_read
                 && (i_ctl_req.sel <= SEL_MAX_SDU);
  assign ctl_count_read = (ctl_state_r == CTL_IDLE) && i_ctl_req.valid && !count_busy
                       && !i_ctl_req.write && (i_ctl_req.sel >= SEL_MATCHING)
                       && (i_ctl_req.sel <= SEL_RED_DROP);

  always_comb begin
    cfg_merged = cfg_rd_data;
    if (i_ctl_req.sel == SEL_MAX_SDU) begin
      cfg_merged.max_sdu = i_ctl_req.wdata[LEN_W-1:0];
    end else begin
      cfg_merged.enable         = i_ctl_req.wdata[0];
      cfg_merged.gate_used      = i_ctl_req.wdata[1];
      cfg_merged.gate           = i_ctl_req.wdata[7:2];
      cfg_merged.meter_used     = i_ctl_req.wdata[8];
      cfg_merged.meter          = i_ctl_req.wdata[16:9];
      cfg_merged.block_oversize = i_ctl_req.wdata[17];
    end
  end

  always_comb begin
    ctl_state_nxt = ctl_state_r;
    rsp_nxt       = '0;
    cfg_wr_en     = 1'b0;
    cfg_wr_addr   = i_ctl_req.index;
    cfg_wr_data   = cfg_merged;

    case (ctl_state_r)
      CTL_SWEEP: begin
        cfg_wr_en   = 1'b1;
        cfg_wr_addr = sweep_index_r;
        cfg_wr_data = '0;
        if (sweep_index_r == HANDLE_W'(NUM_STREAMS - 1)) begin
          ctl_state_nxt = CTL_IDLE;
        end
      end

      CTL_IDLE: begin
        if (i_ctl_req.valid) begin
          if (i_ctl_req.sel > SEL_RED_DROP
              || (i_ctl_req.write && i_ctl_req.sel >= SEL_MATCHING)) begin
            rsp_nxt       = '{ready: 1'b1, err: 1'b1, rdata: '0};
            ctl_state_nxt = CTL_DONE;
          end else if (ctl_read) begin
            ctl_state_nxt = CTL_DATA;
          end else if (ctl_count_read) begin
            ctl_state_nxt = CTL_COUNT;
          end
        end
      end

      CTL_DATA: begin
        rsp_nxt.ready = 1'b1;
        ctl_state_nxt = CTL_DONE;
        if (!i_ctl_req.write) begin
          if (i_ctl_req.sel == SEL_MAX_SDU) begin
            rsp_nxt.rdata = 32'(cfg_rd_data.max_sdu);
          end else begin
            rsp_nxt.rdata = {
              13'h0,
              blocked_rd,
              cfg_rd_data.block_oversize,
              cfg_rd_data.meter,
              cfg_rd_data.meter_used,
              cfg_rd_data.gate,
              cfg_rd_data.gate_used,
              cfg_rd_data.enable
            };
          end
        end else begin
          cfg_wr_en = 1'b1;
          if (i_ctl_req.sel == SEL_FILTER_CFG && !i_ctl_req.wdata[18]) begin
            rsp_nxt.ready = 1'b0;
            ctl_state_nxt = CTL_CLEAR;
          end
        end
      end

      CTL_CLEAR: begin
        // the clear waits while an END sets a flag in this cycle
        if (!dp_block) begin
          rsp_nxt.ready = 1'b1;
          ctl_state_nxt = CTL_DONE;
        end
      end

      CTL_COUNT: begin
        rsp_nxt.ready = 1'b1;
        case (i_ctl_req.sel)
          SEL_MATCHING:     rsp_nxt.rdata = count_rd_data[CNT_MATCHING];
          SEL_MATCHING + 1: rsp_nxt.rdata = count_rd_data[CNT_PASSING];
          SEL_MATCHING + 2: rsp_nxt.rdata = count_rd_data[CNT_GATE_DROP];
          SEL_MATCHING + 3: rsp_nxt.rdata = count_rd_data[CNT_SDU_DROP];
          default:          rsp_nxt.rdata = count_rd_data[CNT_RED_DROP];
        endcase
        ctl_state_nxt = CTL_DONE;
      end

      default: begin
        ctl_state_nxt = CTL_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_state_r   <= CTL_SWEEP;
      sweep_index_r <= '0;
      sweep_done_r  <= 1'b0;
      rsp_r         <= '0;
    end else begin
      ctl_state_r   <= ctl_state_nxt;
      sweep_index_r <= sweep_index_r + HANDLE_W'(ctl_state_r == CTL_SWEEP);
      sweep_done_r  <= sweep_done_r || (ctl_state_r == CTL_SWEEP && ctl_state_nxt == CTL_IDLE);
      rsp_r         <= rsp_nxt;
    end
  end

  assign o_ctl_rsp   = rsp_r;
  assign o_init_done = sweep_done_r && count_init_done;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_meter_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r[DEPTH-1] && last.metered |-> i_meter_valid);
  a_meter_only_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_meter_valid |-> i_evt_valid && i_evt.kind == EVT_END);
  // The record of a START is written in stage 1 and read by its END in
  // stage 0, so the entry arbiter keeps the two a cycle apart.
  a_end_after_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_evt_valid && (i_evt.kind == EVT_END) && s1_valid_r && (s1_evt_r.kind == EVT_START)
      |-> s1_evt_r.port != i_evt.port);
  a_no_event_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctl_state_r == CTL_SWEEP |-> !i_evt_valid);
  a_drop_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && s1_evt_r.drop != DROP_NONE |-> s1_out.evt.drop == s1_evt_r.drop);
  a_no_hit_untouched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && !s1_evt_r.hit |-> s1_out.evt == s1_evt_r && s1_out.mask == '0);
  a_rsp_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ctl_rsp.ready |=> !o_ctl_rsp.ready);
`endif

endmodule
