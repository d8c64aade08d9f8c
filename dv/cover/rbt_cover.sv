// ============================================================================
// rbt_cover.sv : cover points of the test plan
// ============================================================================
module rbt_cover
  import rbt_pkg::*;
#(
    parameter int unsigned CELL_USED_W = CELL_CNT_W + 1,
    parameter int unsigned HASH_W      = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // top-level ports
    input logic [NUM_PORTS-1:0] i_rx_tvalid,
    input logic [NUM_PORTS-1:0] i_rx_tready,
    input logic [NUM_PORTS-1:0] i_rx_tlast,
    input logic [NUM_PORTS-1:0] i_txe_tvalid,
    input logic [NUM_PORTS-1:0] i_txe_tready,
    input logic [NUM_PORTS-1:0] i_txe_tlast,
    input logic [NUM_PORTS-1:0] i_txp_tvalid,
    input logic [NUM_PORTS-1:0] i_txp_tready,
    input logic [NUM_PORTS-1:0] i_txp_tlast,
    input logic [NUM_PORTS-1:0] i_mm_hold,
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] i_gate_state,
    input logic i_axil_awvalid,
    input logic i_axil_arvalid,

    // unit ports in rbt_top
    input logic     [      TIME_W-1:0] i_time_ns,
    input logic                        i_time_step,
    input cfg_req_t [   NUM_UNITS-1:0] i_cfg_req,
    input cfg_rsp_t [   NUM_UNITS-1:0] i_cfg_rsp,
    input logic                        i_evt_valid,
    input evt_t                        i_evt,
    input logic     [NUM_CHANNELS-1:0] i_rd_valid,
    input logic     [NUM_CHANNELS-1:0] i_rd_ready,
    input rd_word_t [NUM_CHANNELS-1:0] i_rd_word,
    input head_t    [  NUM_QUEUES-1:0] i_head,
    input logic                        i_flip,

    // unit internals, named in the bind below
    input logic [  NUM_PORTS-1:0]                  i_list_running,
    input logic [  NUM_PORTS-1:0]                  i_list_swap,
    input logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0] i_guard_ok,
    input logic [NUM_CLASSES-1:0][CELL_USED_W-1:0] i_cells_used,
    input logic [NUM_CLASSES-1:0][CELL_USED_W-1:0] i_cells_over,
    input logic [NUM_CLASSES-1:0][ CELL_CNT_W-1:0] i_cell_reserved,
    input logic [NUM_CLASSES-1:0][ CELL_CNT_W-1:0] i_cell_shared_max,
    input logic [            3:0]                  i_admit_state,
    input logic [     PORT_W-1:0]                  i_admit_port,
    input logic                                    i_lookup_valid,
    input logic                                    i_lookup_command,
    input logic [            1:0][     HASH_W-1:0] i_lookup_hash
);

  // --------------------------------------------------------------------------
  // Register accesses
  // --------------------------------------------------------------------------
  localparam logic [15:0] SCH_CTRL = 16'h0000;
  localparam logic [15:0] SCH_BASE_LO = 16'h0004;
  localparam logic [15:0] SCH_BASE_HI = 16'h0008;
  localparam logic [7:0] SG_CTRL = 8'h00;
  localparam logic [7:0] SG_BASE_LO = 8'h04;
  localparam logic [7:0] SG_BASE_HI = 8'h08;
  localparam logic [15:0] ADM_REQ_CTRL = 16'h0004;
  localparam logic [15:0] ADM_REQ_PUSH = 16'h0018;
  localparam logic [15:0] ADM_RES_STATUS = 16'h0020;
  localparam logic [3:0] ADMIT_INIT = 4'd0;
  localparam logic [3:0] ADMIT_IDLE = 4'd1;
  localparam int unsigned NUM_REASONS = 9;
  localparam int unsigned RACE_CYCLES = 8;

  logic [NUM_UNITS-1:0] cfg_write;
  logic [NUM_UNITS-1:0] cfg_read;

  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) begin
      cfg_write[u] = i_cfg_req[u].valid && i_cfg_rsp[u].ready && !i_cfg_rsp[u].err && i_cfg_req[u].write;
      cfg_read[u]  = i_cfg_req[u].valid && i_cfg_rsp[u].ready && !i_cfg_rsp[u].err && !i_cfg_req[u].write;
    end
  end

  cfg_req_t sched_req;
  cfg_req_t psfp_req;
  cfg_req_t admit_req;
  logic [PORT_W-1:0] sched_port;
  logic [5:0] sgate;

  assign sched_req  = i_cfg_req[UNIT_SCHED];
  assign psfp_req   = i_cfg_req[UNIT_PSFP];
  assign admit_req  = i_cfg_req[UNIT_ADMIT];
  assign sched_port = sched_req.addr[12+:PORT_W];
  assign sgate      = psfp_req.addr[13:8];

  // admin base times as written
  logic [NUM_PORTS-1:0][TIME_W-1:0] port_base_r;
  logic [NUM_SGATES-1:0][TIME_W-1:0] sgate_base_r;
  logic [NUM_SGATES-1:0] sgate_listed_r;
  logic [PORT_W-1:0] req_port_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_base_r    <= '0;
      sgate_base_r   <= '0;
      sgate_listed_r <= '0;
      req_port_r     <= '0;
    end else begin
      if (cfg_write[UNIT_SCHED] && !sched_req.addr[15]) begin
        if ({4'h0, sched_req.addr[11:0]} == SCH_BASE_LO)
          port_base_r[sched_port][31:0] <= sched_req.wdata;
        if ({4'h0, sched_req.addr[11:0]} == SCH_BASE_HI)
          port_base_r[sched_port][63:32] <= sched_req.wdata;
      end
      if (cfg_write[UNIT_PSFP] && psfp_req.addr[15:14] == 2'b11) begin
        if (psfp_req.addr[7:0] == SG_BASE_LO) sgate_base_r[sgate][31:0] <= psfp_req.wdata;
        if (psfp_req.addr[7:0] == SG_BASE_HI) sgate_base_r[sgate][63:32] <= psfp_req.wdata;
        if (psfp_req.addr[7:0] == SG_CTRL && psfp_req.wdata[1]) sgate_listed_r[sgate] <= 1'b1;
      end
      if (cfg_write[UNIT_ADMIT] && admit_req.addr == ADM_REQ_CTRL)
        req_port_r <= admit_req.wdata[PORT_W-1:0];
    end
  end

  logic port_change_past;
  logic sgate_change_past;

  assign port_change_past = cfg_write[UNIT_SCHED] && !sched_req.addr[15]
                         && {4'h0, sched_req.addr[11:0]} == SCH_CTRL && sched_req.wdata[1]
                         && port_base_r[sched_port] < i_time_ns;
  assign sgate_change_past = cfg_write[UNIT_PSFP] && psfp_req.addr[15:14] == 2'b11
                          && psfp_req.addr[7:0] == SG_CTRL && psfp_req.wdata[1]
                          && sgate_base_r[sgate] < i_time_ns;

  // --------------------------------------------------------------------------
  // Time steps
  // --------------------------------------------------------------------------
  logic [TIME_W-1:0] time_before_r;
  logic step_forward;
  logic step_backward;
  logic move_forward;

  always_ff @(posedge i_clk) begin
    time_before_r <= i_time_ns;
  end

  assign step_forward  = i_time_step && (i_time_ns > time_before_r) && (i_list_running != '0);
  assign step_backward = i_time_step && (i_time_ns < time_before_r) && (i_list_running != '0);
  assign move_forward  = !i_time_step && (i_time_ns > time_before_r + TIME_W'(3)) && (i_list_running != '0);

  // --------------------------------------------------------------------------
  // Frames in progress on the client buses
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0] rx_beat;
  logic [NUM_PORTS-1:0] txe_beat;
  logic [NUM_PORTS-1:0] txp_beat;
  logic [NUM_PORTS-1:0] rx_open_r;
  logic [NUM_PORTS-1:0] txe_open_r;
  logic [NUM_PORTS-1:0] txp_open_r;
  logic [NUM_PORTS-1:0] txp_held_r;
  logic [NUM_PORTS-1:0] txp_preempted_r;

  assign rx_beat  = i_rx_tvalid & i_rx_tready;
  assign txe_beat = i_txe_tvalid & i_txe_tready;
  assign txp_beat = i_txp_tvalid & i_txp_tready;

  // The reset points read these flags in the first cycle of a reset, before
  // the reset clears them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_open_r  <= '0;
      txe_open_r <= '0;
      txp_open_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rx_beat[p]) rx_open_r[p] <= !i_rx_tlast[p];
        if (txe_beat[p]) txe_open_r[p] <= !i_txe_tlast[p];
        if (txp_beat[p]) txp_open_r[p] <= !i_txp_tlast[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      txp_held_r      <= '0;
      txp_preempted_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (txp_beat[p] && i_txp_tlast[p]) begin
          txp_held_r[p]      <= 1'b0;
          txp_preempted_r[p] <= 1'b0;
        end else if (txp_open_r[p]) begin
          if (i_mm_hold[p]) txp_held_r[p] <= 1'b1;
          if (txe_beat[p]) txp_preempted_r[p] <= 1'b1;
        end
      end
    end
  end

  logic hold_resume;
  logic express_resume;

  assign hold_resume    = (txp_held_r & ~i_mm_hold & txp_beat) != '0;
  assign express_resume = (txp_preempted_r & txp_beat) != '0;

  // --------------------------------------------------------------------------
  // Reset in mid-traffic
  // --------------------------------------------------------------------------
  // Only a reset after the first one counts. The first reset meets the
  // random initial state, so these flags start from known values, which
  // only this checking module relies on.
  logic rst_n_r = 1'b0;
  logic running_r = 1'b0;
  logic reset_busy_r = 1'b0;
  logic traffic;
  logic reset_start;
  logic reset_first;

  assign traffic     = (rx_open_r | txe_open_r | txp_open_r | i_rx_tvalid) != '0;
  assign reset_start = !i_rst_n && rst_n_r && running_r;
  assign reset_first = i_rst_n && !rst_n_r && reset_busy_r;

  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
    if (i_rst_n && rst_n_r) begin
      running_r <= 1'b1;
    end
    if (reset_start) begin
      reset_busy_r <= traffic;
    end else if (i_rst_n && rst_n_r) begin
      reset_busy_r <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Frame events
  // --------------------------------------------------------------------------
  logic [7:0] drop_seen;
  logic cut_abort;
  logic gen_top_r;
  logic rcv_top_r;
  logic gen_wrap;
  logic rcv_wrap;

  always_comb begin
    drop_seen = '0;
    if (i_evt_valid) drop_seen[i_evt.drop] = 1'b1;
  end

  always_comb begin
    cut_abort = 1'b0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (i_rd_valid[ch] && i_rd_ready[ch] && i_rd_word[ch].last && i_rd_word[ch].abort)
        cut_abort = 1'b1;
    end
  end

  // Sequence numbers wrap once a copy with 65535 has been generated, or a
  // frame with 65535 has passed recovery, and 0 follows.
  assign gen_wrap = i_evt_valid && i_evt.seq_valid && i_evt.seq == '0 && gen_top_r;
  assign rcv_wrap = i_evt_valid && i_evt.kind == EVT_END && i_evt.rtag && i_evt.drop == DROP_NONE
                 && i_evt.seq_in == '0 && rcv_top_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_top_r <= 1'b0;
      rcv_top_r <= 1'b0;
    end else if (i_evt_valid) begin
      if (i_evt.seq_valid && i_evt.seq == '1) gen_top_r <= 1'b1;
      if (i_evt.kind == EVT_END && i_evt.rtag && i_evt.drop == DROP_NONE && i_evt.seq_in == '1) begin
        rcv_top_r <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Admission
  // --------------------------------------------------------------------------
  logic [NUM_REASONS-1:0] reason_seen;
  logic push;
  logic push_commit;

  always_comb begin
    reason_seen = '0;
    if (cfg_read[UNIT_ADMIT] && admit_req.addr == ADM_RES_STATUS && i_cfg_rsp[UNIT_ADMIT].rdata[0]
        && 32'(i_cfg_rsp[UNIT_ADMIT].rdata[7:4]) < NUM_REASONS) begin
      reason_seen[i_cfg_rsp[UNIT_ADMIT].rdata[7:4]] = 1'b1;
    end
  end

  assign push = cfg_write[UNIT_ADMIT] && admit_req.addr == ADM_REQ_PUSH;
  assign push_commit = push && i_admit_state != ADMIT_INIT && i_admit_state != ADMIT_IDLE
                    && i_admit_port == req_port_r;

  // --------------------------------------------------------------------------
  // Gate lists and guard band
  // --------------------------------------------------------------------------
  logic swap_in_guard;

  always_comb begin
    swap_in_guard = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (i_list_swap[p] && i_gate_state[p][c] && i_head[p*NUM_CLASSES+c].valid && !i_guard_ok[p][c]) begin
          swap_in_guard = 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Buffer limits
  // --------------------------------------------------------------------------
  logic at_reserved;
  logic at_shared;

  // A class is at a limit once that pool can no longer take a frame of the
  // largest size, which is what buffer admission charges at the header.
  always_comb begin
    at_reserved = 1'b0;
    at_shared   = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (i_cell_reserved[c] != '0 && i_cells_used[c] != '0
          && 32'(i_cells_used[c]) + MAX_FRAME_CELLS > 32'(i_cell_reserved[c]))
        at_reserved = 1'b1;
      if (i_cells_used[c] != '0
          && 32'(i_cells_over[c]) + MAX_FRAME_CELLS > 32'(i_cell_shared_max[c]))
        at_shared = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Table writes against lookups
  // --------------------------------------------------------------------------
  // A command and a frame lookup that reach the match stage within a few
  // cycles of each other with the same bucket of either sub-table race.
  logic [1:0][HASH_W-1:0] command_hash_r;
  logic [1:0][HASH_W-1:0] frame_hash_r;
  logic [3:0] command_age_r;
  logic [3:0] frame_age_r;
  logic bucket_race;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      command_hash_r <= '0;
      frame_hash_r   <= '0;
      command_age_r  <= '1;
      frame_age_r    <= '1;
    end else begin
      if (command_age_r != '1) command_age_r <= command_age_r + 1'b1;
      if (frame_age_r != '1) frame_age_r <= frame_age_r + 1'b1;
      if (i_lookup_valid && i_lookup_command) begin
        command_hash_r <= i_lookup_hash;
        command_age_r  <= '0;
      end
      if (i_lookup_valid && !i_lookup_command) begin
        frame_hash_r <= i_lookup_hash;
        frame_age_r  <= '0;
      end
    end
  end

  always_comb begin
    bucket_race = 1'b0;
    for (int sub = 0; sub < 2; sub++) begin
      if (i_lookup_valid && !i_lookup_command && 32'(command_age_r) < RACE_CYCLES
          && i_lookup_hash[sub] == command_hash_r[sub]) begin
        bucket_race = 1'b1;
      end
      if (i_lookup_valid && i_lookup_command && 32'(frame_age_r) < RACE_CYCLES
          && i_lookup_hash[sub] == frame_hash_r[sub]) begin
        bucket_race = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  // corner cases of the requirements
  c_base_past_port :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) port_change_past);
  c_base_past_sgate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sgate_change_past);
  c_step_forward :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) step_forward);
  c_step_backward :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) step_backward);
  c_move_forward :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) move_forward);
  c_step_sgate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_time_step && sgate_listed_r != '0);
  c_swap_guard :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) swap_in_guard);
  c_bucket_race :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) bucket_race);
  c_push_commit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) push_commit);

  // replication and preemption
  c_seq_wrap_generate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) gen_wrap);
  c_seq_wrap_recover :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rcv_wrap);
  c_hold_resume :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hold_resume);
  c_preempt_resume :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) express_resume);

  // drop reasons
  c_drop_rx_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop_seen[DROP_RX_ERR]);
  c_drop_filter :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop_seen[DROP_FILTER]);
  c_drop_sdu :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop_seen[DROP_SDU]);
  c_drop_red :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop_seen[DROP_RED]);
  c_drop_noroom :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop_seen[DROP_NOROOM]);
  c_drop_frer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop_seen[DROP_FRER]);

  // admission results
  c_admit_ok :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reason_seen[0]);
  c_refuse_budget :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reason_seen[1]);
  c_refuse_breaks :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reason_seen[2]);
  c_refuse_shaped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reason_seen[3]);
  c_refuse_duplicate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reason_seen[4]);
  c_refuse_unknown :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reason_seen[5]);
  c_refuse_cycle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reason_seen[6]);
  c_refuse_infinite :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reason_seen[7]);
  c_refuse_bad_request :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reason_seen[8]);

  // transmission, tables and buffer
  c_cut_abort :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cut_abort);
  c_flip_traffic :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flip && rx_open_r != '0);
  c_class_reserved :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) at_reserved);
  c_class_shared :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) at_shared);

  // reset in mid-traffic, then an access and a frame in its first cycle
  c_reset_traffic :
  cover property (@(posedge i_clk) reset_start && traffic);
  c_reset_first_access :
  cover property (@(posedge i_clk) reset_first && (i_axil_awvalid || i_axil_arvalid));
  c_reset_first_frame :
  cover property (@(posedge i_clk) reset_first && i_rx_tvalid != '0);

endmodule

// ----------------------------------------------------------------------------
// Bind
// ----------------------------------------------------------------------------
// Internal signals are taken only where no unit port carries the event.
bind rbt_top rbt_cover u_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_rx_tvalid(i_rx_tvalid),
    .i_rx_tready(o_rx_tready),
    .i_rx_tlast(i_rx_tlast),
    .i_txe_tvalid(o_txe_tvalid),
    .i_txe_tready(i_txe_tready),
    .i_txe_tlast(o_txe_tlast),
    .i_txp_tvalid(o_txp_tvalid),
    .i_txp_tready(i_txp_tready),
    .i_txp_tlast(o_txp_tlast),
    .i_mm_hold(o_mm_hold),
    .i_gate_state(o_gate_state),
    .i_axil_awvalid(i_axil_awvalid),
    .i_axil_arvalid(i_axil_arvalid),
    .i_time_ns(time_ns),
    .i_time_step(time_step),
    .i_cfg_req(cfg_req),
    .i_cfg_rsp(cfg_rsp),
    .i_evt_valid(enq_evt_valid),
    .i_evt(enq_evt),
    .i_rd_valid(rd_valid),
    .i_rd_ready(rd_ready),
    .i_rd_word(rd_word),
    .i_head(head),
    .i_flip(flip),
    .i_list_running({
      u_sched.g_port[7].u_port.o_running,
      u_sched.g_port[6].u_port.o_running,
      u_sched.g_port[5].u_port.o_running,
      u_sched.g_port[4].u_port.o_running,
      u_sched.g_port[3].u_port.o_running,
      u_sched.g_port[2].u_port.o_running,
      u_sched.g_port[1].u_port.o_running,
      u_sched.g_port[0].u_port.o_running
    }),
    .i_list_swap({
      u_sched.g_port[7].u_port.o_swap,
      u_sched.g_port[6].u_port.o_swap,
      u_sched.g_port[5].u_port.o_swap,
      u_sched.g_port[4].u_port.o_swap,
      u_sched.g_port[3].u_port.o_swap,
      u_sched.g_port[2].u_port.o_swap,
      u_sched.g_port[1].u_port.o_swap,
      u_sched.g_port[0].u_port.o_swap
    }),
    .i_guard_ok({
      u_sched.g_port[7].u_port.guard_ok,
      u_sched.g_port[6].u_port.guard_ok,
      u_sched.g_port[5].u_port.guard_ok,
      u_sched.g_port[4].u_port.guard_ok,
      u_sched.g_port[3].u_port.guard_ok,
      u_sched.g_port[2].u_port.guard_ok,
      u_sched.g_port[1].u_port.guard_ok,
      u_sched.g_port[0].u_port.guard_ok
    }),
    .i_cells_used(u_buffer.u_admit.cells_used_r),
    .i_cells_over(u_buffer.u_admit.cell_over_r),
    .i_cell_reserved(u_buffer.u_admit.i_cell_reserved),
    .i_cell_shared_max(u_buffer.u_admit.i_cell_shared_max),
    .i_admit_state(u_admit.ctrl_r),
    .i_admit_port(u_admit.cur_r.port),
    .i_lookup_valid(u_ingress.u_table.s4_valid),
    .i_lookup_command(u_ingress.u_table.s4_ctl),
    .i_lookup_hash({u_ingress.u_table.s4_hash[1], u_ingress.u_table.s4_hash[0]})
);
