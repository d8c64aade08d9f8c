// ============================================================================
// rbt_psfp_gates.sv : stream gate registers and gate states
// ============================================================================
module rbt_psfp_gates
  import rbt_pkg::*;
  import rbt_psfp_pkg::*;
  import rbt_psfp_sgate_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic        [    TIME_W-1:0] i_time_raw,
    input  logic        [    TIME_W-1:0] i_time_ns,
    input  logic                         i_time_step,
    output gate_state_t [NUM_SGATES-1:0] o_gate_state,
    output logic                         o_irq_gate,
    output logic                         o_init_done,
    input  ctl_req_t                     i_ctl_req,
    output cfg_rsp_t                     o_ctl_rsp
);

  localparam logic [31:0] MIN_INTERVAL = 32'd500;

  typedef enum logic [3:0] {
    CTL_SWEEP,
    CTL_IDLE,
    CTL_PARAM,
    CTL_CHECK,
    CTL_WALK,
    CTL_SUM,
    CTL_COMMIT,
    CTL_JOB,
    CTL_DONE
  } ctl_state_e;

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------
  ctl_state_e                                           ctl_state_r;
  ctl_state_e                                           ctl_state_nxt;
  logic        [       SGATE_W-1:0]                     sweep_index_r;
  logic                                                 sweep_done_r;
  cfg_rsp_t                                             rsp_r;
  cfg_rsp_t                                             rsp_nxt;
  logic        [    NUM_SGATES-1:0]                     enable_r;
  gate_state_t [    NUM_SGATES-1:0]                     idle_r;

  logic                                                 admin_en;
  logic                                                 admin_we;
  logic        [       SGATE_W-1:0]                     admin_addr;
  sg_admin_t                                            admin_wdata;
  sg_admin_t                                            admin_rdata;
  sg_admin_t                                            admin_merged;

  logic        [       SGATE_W-1:0]                     gate;
  logic                                                 frozen;
  logic                                                 bad_list;
  logic                                                 bad_list_r;
  logic                                                 ctrl_accept;
  logic        [    NUM_SGATES-1:0][SGATE_LIST_LEN-1:0] short_r;
  logic        [SGATE_LIST_LEN-1:0]                     used;
  logic                                                 job_valid;
  sg_job_e                                              job_kind;
  sg_slot_t                                             job_slot;
  sg_entry_t                                            job_entry;
  logic                                                 job_done;
  sg_entry_t                                            job_rentry;
  logic        [    INTERVAL_W-1:0]                     job_cycle;
  logic        [        TIME_W-1:0]                     job_change;

  sg_slot_t                                             walk_slot_r;
  logic        [    INTERVAL_W-1:0]                     walk_cycle_r;
  logic        [    INTERVAL_W-1:0]                     walk_start_r;
  logic        [    INTERVAL_W-1:0]                     walk_reach_r;
  logic        [      SG_GAP_W-1:0]                     walk_gap_r;
  logic                                                 walk_more;
  logic                                                 walk_cut;
  logic                                                 walk_cut_r;
  logic        [       SQ_HALF_W:0]                     walk_below_end;
  logic        [       SQ_HALF_W:0]                     walk_below_reach;

  gate_state_t [    NUM_SGATES-1:0]                     list_state;
  logic        [    NUM_SGATES-1:0]                     list_restarting;
  logic        [    NUM_SGATES-1:0]                     list_pending;
  sg_slot_t    [    NUM_SGATES-1:0]                     list_entry;
  logic                                                 list_swap;
  logic                                                 list_init_done;

  // --------------------------------------------------------------------------
  // Lists
  // --------------------------------------------------------------------------
  rbt_psfp_sgate u_lists (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_time_raw  (i_time_raw),
      .i_time_ns   (i_time_ns),
      .i_time_step (i_time_step),
      .i_enable    (enable_r),
      .i_idle_state(idle_r),
      .o_state     (list_state),
      .o_restarting(list_restarting),
      .o_pending   (list_pending),
      .o_entry     (list_entry),
      .o_swap      (list_swap),
      .o_init_done (list_init_done),
      .i_job_valid (job_valid),
      .i_job_kind  (job_kind),
      .i_job_gate  (gate),
      .i_job_slot  (job_slot),
      .i_job_entry (job_entry),
      .i_job_admin (admin_rdata),
      .o_job_done  (job_done),
      .o_job_entry (job_rentry),
      .o_job_cycle (job_cycle),
      .o_job_change(job_change)
  );

  // --------------------------------------------------------------------------
  // Gate states and swap interrupt
  // --------------------------------------------------------------------------
  // The lists register the gate states, with the enable already applied.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_irq_gate <= 1'b0;
    end else begin
      o_irq_gate <= list_swap;
    end
  end

  assign o_gate_state = list_state;

  // --------------------------------------------------------------------------
  // Admin parameters
  // --------------------------------------------------------------------------
  rbt_ram_1p #(
      .DEPTH(NUM_SGATES),
      .WIDTH($bits(sg_admin_t))
  ) u_admin_ram (
      .i_clk  (i_clk),
      .i_en   (admin_en),
      .i_we   (admin_we),
      .i_addr (admin_addr),
      .i_wdata(admin_wdata),
      .o_rdata(admin_rdata)
  );

  always_comb begin
    admin_merged = admin_rdata;
    case (i_ctl_req.sel)
      SEL_SG_BASE_LO:   admin_merged.base[31:0] = i_ctl_req.wdata;
      SEL_SG_BASE_HI:   admin_merged.base[63:32] = i_ctl_req.wdata;
      SEL_SG_CYCLE:     admin_merged.cycle = i_ctl_req.wdata;
      SEL_SG_CYCLE_EXT: admin_merged.ext = i_ctl_req.wdata;
      default:          admin_merged.len = i_ctl_req.wdata[SG_LEN_W-1:0];
    endcase
  end

  // --------------------------------------------------------------------------
  // Register access and initialization sweep
  // --------------------------------------------------------------------------
  assign gate   = i_ctl_req.index[SGATE_W-1:0];
  assign frozen = list_pending[gate];
  // A list is refused when its cycle or one of its entries is shorter than
  // the stream gate limit. Short entries are flagged as they are written.
  always_comb begin
    for (int i = 0; i < SGATE_LIST_LEN; i++) begin
      used[i] = (SG_LEN_W'(i) < admin_rdata.len);
    end
  end

  assign bad_list  = (admin_rdata.cycle < MIN_INTERVAL) || (admin_rdata.len == '0)
                  || (32'(admin_rdata.len) > SGATE_LIST_LEN) || ((short_r[gate] & used) != '0);
  assign job_entry = '{
          state: '{
              open: i_ctl_req.wdata[0],
              ipv_valid: i_ctl_req.wdata[4],
              ipv: i_ctl_req.wdata[3:1]
          },
          gap: i_ctl_req.wdata[31:8]
      };

  always_comb begin
    ctl_state_nxt = ctl_state_r;
    rsp_nxt       = '0;
    admin_en      = 1'b0;
    admin_we      = 1'b0;
    admin_addr    = gate;
    admin_wdata   = admin_merged;
    job_valid     = 1'b0;
    job_kind      = SG_JOB_READ_CTX;
    job_slot      = i_ctl_req.sel[SG_SLOT_W-1:0];
    if (i_ctl_req.sel >= SEL_SG_OPER) begin
      job_kind = SG_JOB_READ_OPER;
    end else if (i_ctl_req.sel >= SEL_SG_ADMIN) begin
      job_kind = i_ctl_req.write ? SG_JOB_WRITE_ADMIN : SG_JOB_READ_ADMIN;
    end

    case (ctl_state_r)
      CTL_SWEEP: begin
        admin_en    = 1'b1;
        admin_we    = 1'b1;
        admin_addr  = sweep_index_r;
        admin_wdata = '0;
        if (sweep_index_r == SGATE_W'(NUM_SGATES - 1)) begin
          ctl_state_nxt = CTL_IDLE;
        end
      end

      CTL_IDLE: begin
        if (i_ctl_req.valid) begin
          rsp_nxt.ready = 1'b1;
          ctl_state_nxt = CTL_DONE;
          case (i_ctl_req.sel)
            SEL_SG_CTRL: begin
              if (!i_ctl_req.write) begin
                rsp_nxt.rdata = {
                  25'h0,
                  idle_r[gate].ipv_valid,
                  idle_r[gate].ipv,
                  idle_r[gate].open,
                  1'b0,
                  enable_r[gate]
                };
              end else if (i_ctl_req.wdata[1]) begin
                if (frozen) begin
                  rsp_nxt.err = 1'b1;
                end else begin
                  admin_en = 1'b1;
                  rsp_nxt.ready = 1'b0;
                  ctl_state_nxt = CTL_CHECK;
                end
              end
            end
            SEL_SG_BASE_LO, SEL_SG_BASE_HI, SEL_SG_CYCLE, SEL_SG_CYCLE_EXT, SEL_SG_LEN: begin
              if (i_ctl_req.write && frozen) begin
                rsp_nxt.err = 1'b1;
              end else begin
                admin_en      = 1'b1;
                rsp_nxt.ready = 1'b0;
                ctl_state_nxt = CTL_PARAM;
              end
            end
            SEL_SG_STATUS: begin
              if (i_ctl_req.write) begin
                rsp_nxt.err = 1'b1;
              end else begin
                rsp_nxt.rdata = {
                  20'h0,
                  4'(list_entry[gate]),
                  1'b0,
                  list_state[gate].ipv_valid,
                  list_state[gate].ipv,
                  list_state[gate].open,
                  list_restarting[gate],
                  list_pending[gate]
                };
              end
            end
            SEL_SG_OPER_CYC, SEL_SG_CHANGE_LO, SEL_SG_CHANGE_HI: begin
              if (i_ctl_req.write) begin
                rsp_nxt.err = 1'b1;
              end else begin
                rsp_nxt.ready = 1'b0;
                ctl_state_nxt = CTL_JOB;
              end
            end
            default: begin
              if (i_ctl_req.sel >= SEL_SG_ADMIN && i_ctl_req.sel < SEL_SG_OPER + 6'd16
                  && !(i_ctl_req.write && (i_ctl_req.sel >= SEL_SG_OPER || frozen))) begin
                rsp_nxt.ready = 1'b0;
                ctl_state_nxt = CTL_JOB;
              end else begin
                rsp_nxt.err = 1'b1;
              end
            end
          endcase
        end
      end

      CTL_PARAM: begin
        rsp_nxt.ready = 1'b1;
        ctl_state_nxt = CTL_DONE;
        if (i_ctl_req.write) begin
          admin_en = 1'b1;
          admin_we = 1'b1;
        end else begin
          case (i_ctl_req.sel)
            SEL_SG_BASE_LO:   rsp_nxt.rdata = admin_rdata.base[31:0];
            SEL_SG_BASE_HI:   rsp_nxt.rdata = admin_rdata.base[63:32];
            SEL_SG_CYCLE:     rsp_nxt.rdata = admin_rdata.cycle;
            SEL_SG_CYCLE_EXT: rsp_nxt.rdata = admin_rdata.ext;
            default:          rsp_nxt.rdata = 32'(admin_rdata.len);
          endcase
        end
      end

      CTL_CHECK: begin
        ctl_state_nxt = CTL_WALK;
      end

      // entry starts, one admin entry read at a time
      CTL_WALK: begin
        if (bad_list_r || !walk_more) begin
          ctl_state_nxt = CTL_COMMIT;
        end else begin
          job_valid = 1'b1;
          job_kind  = SG_JOB_READ_ADMIN;
          job_slot  = walk_slot_r;
          if (job_done) begin
            ctl_state_nxt = CTL_SUM;
          end
        end
      end

      CTL_SUM: begin
        ctl_state_nxt = CTL_WALK;
      end

      // the write answers once the change time is known
      CTL_COMMIT: begin
        if (bad_list_r || walk_cut_r) begin
          rsp_nxt       = '{ready: 1'b1, err: 1'b1, rdata: '0};
          ctl_state_nxt = CTL_DONE;
        end else begin
          job_valid = 1'b1;
          job_kind  = SG_JOB_COMMIT;
          if (job_done) begin
            rsp_nxt.ready = 1'b1;
            ctl_state_nxt = CTL_DONE;
          end
        end
      end

      CTL_JOB: begin
        job_valid = 1'b1;
        if (job_done) begin
          rsp_nxt.ready = 1'b1;
          ctl_state_nxt = CTL_DONE;
          case (i_ctl_req.sel)
            SEL_SG_OPER_CYC:  rsp_nxt.rdata = job_cycle;
            SEL_SG_CHANGE_LO: rsp_nxt.rdata = job_change[31:0];
            SEL_SG_CHANGE_HI: rsp_nxt.rdata = job_change[63:32];
            default: begin
              if (!i_ctl_req.write) begin
                rsp_nxt.rdata = {
                  job_rentry.gap,
                  3'h0,
                  job_rentry.state.ipv_valid,
                  job_rentry.state.ipv,
                  job_rentry.state.open
                };
              end
            end
          endcase
        end
      end

      default: begin
        ctl_state_nxt = CTL_IDLE;
      end
    endcase
  end

  // The list check is registered to keep the admin RAM out of the job pick.
  always_ff @(posedge i_clk) begin
    bad_list_r <= bad_list;
  end

  // --------------------------------------------------------------------------
  // Entry start walk
  // --------------------------------------------------------------------------
  // A used entry that starts in (SG_CYCLE - 500, SG_CYCLE) would run for less
  // than 500 ns in every cycle, and the edge load of such lists has no bound.
  // Entries that start at or after SG_CYCLE are allowed, as they run only in
  // an extended cycle and there for their full interval.
  assign walk_more        = (SG_LEN_W'(walk_slot_r) + SG_LEN_W'(1)) < admin_rdata.len;
  assign walk_below_end   = sub_cs(walk_start_r, walk_cycle_r, 1'b0);
  assign walk_below_reach = sub_cs(walk_cycle_r, walk_reach_r, 1'b0);
  assign walk_cut         = walk_below_end[SQ_HALF_W] && walk_below_reach[SQ_HALF_W];

  always_ff @(posedge i_clk) begin
    if (ctl_state_r == CTL_CHECK) begin
      walk_slot_r  <= '0;
      walk_cycle_r <= admin_rdata.cycle;
      walk_start_r <= '0;
      walk_reach_r <= MIN_INTERVAL;
      walk_cut_r   <= 1'b0;
    end else if (ctl_state_r == CTL_WALK) begin
      walk_cut_r <= walk_cut_r || walk_cut;
      if (job_done) begin
        walk_gap_r <= job_rentry.gap;
      end
    end else if (ctl_state_r == CTL_SUM) begin
      walk_slot_r  <= walk_slot_r + 1'b1;
      walk_start_r <= INTERVAL_W'(add_cs(walk_start_r, INTERVAL_W'(walk_gap_r), 1'b0));
      walk_reach_r <= INTERVAL_W'(add_cs(walk_reach_r, INTERVAL_W'(walk_gap_r), 1'b0));
    end
  end

  // Entries read 0 after reset, so every entry starts short.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      short_r <= '1;
    end else if (ctl_state_r == CTL_JOB && i_ctl_req.write
                 && i_ctl_req.sel >= SEL_SG_ADMIN && i_ctl_req.sel < SEL_SG_OPER) begin
      short_r[gate][i_ctl_req.sel[SG_SLOT_W-1:0]] <= (32'(job_entry.gap) < MIN_INTERVAL);
    end
  end

  // SG_CTRL fields change on every accepted write to it: at once without
  // CONFIG_CHANGE, with the answer of an approved change otherwise. The
  // condition is written out apart from the answer to keep it short.
  assign ctrl_accept = i_ctl_req.write && i_ctl_req.sel == SEL_SG_CTRL
                    && ((ctl_state_r == CTL_IDLE && i_ctl_req.valid && !i_ctl_req.wdata[1])
                        || (ctl_state_r == CTL_COMMIT && !bad_list_r && !walk_cut_r && job_done));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_state_r   <= CTL_SWEEP;
      sweep_index_r <= '0;
      sweep_done_r  <= 1'b0;
      rsp_r         <= '0;
      enable_r      <= '0;
      for (int g = 0; g < NUM_SGATES; g++) begin
        idle_r[g] <= '{open: 1'b1, ipv_valid: 1'b0, ipv: '0};
      end
    end else begin
      ctl_state_r   <= ctl_state_nxt;
      sweep_index_r <= sweep_index_r + SGATE_W'(ctl_state_r == CTL_SWEEP);
      sweep_done_r  <= sweep_done_r || (ctl_state_r == CTL_SWEEP && ctl_state_nxt == CTL_IDLE);
      rsp_r         <= rsp_nxt;
      if (ctrl_accept) begin
        enable_r[gate] <= i_ctl_req.wdata[0];
        idle_r[gate] <= '{
            open: i_ctl_req.wdata[2],
            ipv_valid: i_ctl_req.wdata[6],
            ipv: i_ctl_req.wdata[5:3]
        };
      end
    end
  end

  assign o_ctl_rsp   = rsp_r;
  assign o_init_done = sweep_done_r && list_init_done;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_ctrl_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctrl_accept == (rsp_nxt.ready && !rsp_nxt.err && i_ctl_req.write
                      && i_ctl_req.sel == SEL_SG_CTRL));
  a_job_only_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_done |-> ctl_state_r inside {CTL_JOB, CTL_COMMIT, CTL_WALK});
  a_commit_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_valid && job_kind == SG_JOB_COMMIT |-> !bad_list_r && !walk_cut_r);
  a_walk_in_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctl_state_r == CTL_WALK && !bad_list_r |-> SG_LEN_W'(walk_slot_r) < admin_rdata.len);
  a_rsp_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ctl_rsp.ready |=> !o_ctl_rsp.ready);
`endif

endmodule
