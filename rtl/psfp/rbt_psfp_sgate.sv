// ============================================================================
// rbt_psfp_sgate.sv : stream gate lists on one shared sequencer
// ============================================================================
module rbt_psfp_sgate
  import rbt_pkg::*;
  import rbt_psfp_pkg::*;
  import rbt_psfp_sgate_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [TIME_W-1:0] i_time_raw,
    input logic [TIME_W-1:0] i_time_ns,
    input logic              i_time_step,

    input  logic        [NUM_SGATES-1:0] i_enable,
    input  gate_state_t [NUM_SGATES-1:0] i_idle_state,
    output gate_state_t [NUM_SGATES-1:0] o_state,
    output logic        [NUM_SGATES-1:0] o_restarting,
    output logic        [NUM_SGATES-1:0] o_pending,
    output sg_slot_t    [NUM_SGATES-1:0] o_entry,
    output logic                         o_swap,
    output logic                         o_init_done,

    // register jobs, held until done
    input  logic                       i_job_valid,
    input  sg_job_e                    i_job_kind,
    input  logic      [   SGATE_W-1:0] i_job_gate,
    input  sg_slot_t                   i_job_slot,
    input  sg_entry_t                  i_job_entry,
    input  sg_admin_t                  i_job_admin,
    output logic                       o_job_done,
    output sg_entry_t                  o_job_entry,
    output logic      [INTERVAL_W-1:0] o_job_cycle,
    output logic      [    TIME_W-1:0] o_job_change
);

  localparam int unsigned ENTRY_ADDR_W = SGATE_W + SG_SLOT_W;

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------
  // per gate
  sg_mode_e    [  NUM_SGATES-1:0] gate_mode;
  logic        [  NUM_SGATES-1:0] gate_bank;
  logic        [  NUM_SGATES-1:0] gate_pending;
  gate_state_t [  NUM_SGATES-1:0] gate_seen;
  sg_slot_t    [  NUM_SGATES-1:0] gate_slot;
  sg_edge_e    [  NUM_SGATES-1:0] gate_applied;
  logic        [  NUM_SGATES-1:0] gate_need;
  logic        [  NUM_SGATES-1:0] gate_restart;
  logic        [  NUM_SGATES-1:0] gate_copy;
  logic        [  NUM_SGATES-1:0] gate_promote;
  logic        [  NUM_SGATES-1:0] gate_hold;

  logic        [      TIME_W-1:0] time_r;
  logic                           job_valid_r;
  logic                           result_valid_r;
  logic        [     SGATE_W-1:0] result_gate_r;
  logic        [      TIME_W-1:0] result_edge_r;
  sg_edge_e                       result_kind_r;
  sg_slot_t                       result_slot_r;
  gate_state_t                    result_state_r;
  sg_job_e                        job_kind_r;
  logic        [     SGATE_W-1:0] job_gate_r;
  sg_slot_t                       job_slot_r;
  sg_entry_t                      job_entry_r;

  // control sequencer
  seq_e                           seq_r;
  seq_e                           seq_nxt;
  job_e                           job_r;
  job_e                           job_nxt;
  logic        [     SGATE_W-1:0] gate_r;
  logic        [     SGATE_W-1:0] gate_nxt;
  sg_edge_e                       kind_r;
  sg_edge_e                       kind_nxt;
  logic        [   SG_SLOT_W-1:0] slot_r;
  logic        [   SG_SLOT_W-1:0] slot_nxt;
  logic        [     SGATE_W-1:0] sweep_r;
  logic                           init_done_r;
  logic                           gate_swap;
  logic                           holding;
  logic                           stall;

  // edge times
  logic                           entry_first;
  logic                           cycle_swap;
  logic        [      TIME_W-1:0] edge_at;
  gate_state_t                    walk_state;
  logic                           walk_stop;
  logic                           change_now;
  logic                           div_done;
  logic                           pos_zero;

  // job results
  logic                           done;
  logic                           set_nxt;
  sg_edge_e                       set_kind;
  sg_slot_t                       set_slot;
  logic                           set_cur;
  logic                           set_pending;
  logic                           clear_restart;
  logic                           clear_copy;
  logic                           clear_promote;

  // picks
  logic                           pick_found;
  logic        [     SGATE_W-1:0] pick_gate;
  job_e                           pick_job;

  // edge pipeline
  logic                           next_issue;
  logic        [     SGATE_W-1:0] next_issue_gate;
  logic        [  NUM_SGATES-1:0] next_busy;
  logic                           next_ctx_rd;
  logic        [     SGATE_W-1:0] next_ctx_rd_addr;
  logic                           next_ctx_wr;
  logic        [     SGATE_W-1:0] next_ctx_wr_addr;
  sg_ctx_t                        next_ctx_wdata;
  logic        [             1:0] next_ent_rd;
  logic        [ENTRY_ADDR_W-1:0] next_ent_rd_addr;
  logic                           next_set;
  logic        [     SGATE_W-1:0] next_set_gate;
  logic        [      TIME_W-1:0] next_edge;
  sg_edge_e                       next_kind;
  sg_slot_t                       next_slot;
  gate_state_t                    next_state;

  // tables
  logic                           ctx_rd;
  logic        [     SGATE_W-1:0] ctx_rd_addr;
  logic                           ctx_wr;
  logic        [     SGATE_W-1:0] ctx_wr_addr;
  sg_ctx_t                        ctx_wdata;
  sg_ctx_t                        ctx_rdata;
  logic        [             1:0] ent_rd;
  logic        [ENTRY_ADDR_W-1:0] ent_rd_addr      [2];
  logic        [             1:0] ent_wr;
  logic        [ENTRY_ADDR_W-1:0] ent_wr_addr;
  sg_entry_t                      ent_wdata;
  sg_entry_t                      ent_rdata        [2];
  logic        [             1:0] ram_ent_rd;
  logic        [ENTRY_ADDR_W-1:0] ram_ent_rd_addr  [2];
  logic                           ram_ctx_rd;
  logic        [     SGATE_W-1:0] ram_ctx_rd_addr;
  logic                           ram_ctx_wr;
  logic        [     SGATE_W-1:0] ram_ctx_wr_addr;
  sg_ctx_t                        ram_ctx_wdata;
  logic                           rd_bank_r;
  logic                           rd_bank_nxt;
  logic                           ent_fresh_r;
  sg_entry_t                      ent_hold_r;
  sg_entry_t                      entry;
  logic                           ctx_free;
  logic                           ctx_wr_free;

  // --------------------------------------------------------------------------
  // Register job
  // --------------------------------------------------------------------------
  // The register job is taken from a register, a cycle after it is asked,
  // to keep the register decode out of the job pick. It is held until done,
  // so the copy drops it in the cycle after done.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= 1'b0;
    end else begin
      job_valid_r <= i_job_valid && !done;
    end
  end

  always_ff @(posedge i_clk) begin
    job_kind_r  <= i_job_kind;
    job_gate_r  <= i_job_gate;
    job_slot_r  <= i_job_slot;
    job_entry_r <= i_job_entry;
  end

  // --------------------------------------------------------------------------
  // Sampled time
  // --------------------------------------------------------------------------
  // The sequencer takes its snapshots of the time a cycle late, which only
  // moves a restart or a change time calculation. The gate compares take the
  // time as it comes.
  always_ff @(posedge i_clk) begin
    time_r <= i_time_ns;
  end

  // --------------------------------------------------------------------------
  // Gate edges and states
  // --------------------------------------------------------------------------
  // Pipeline and control sequencer results never meet: the control sequencer
  // sets an edge only with its context write, in a cycle that the pipeline
  // leaves free. The result is registered before it reaches the 64 gates,
  // which spreads its write enables over a cycle of its own.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
    end else begin
      result_valid_r <= (next_set || set_nxt) && !i_time_step;
    end
  end

  always_ff @(posedge i_clk) begin
    result_gate_r  <= next_set ? next_set_gate : gate_r;
    result_edge_r  <= next_set ? next_edge : edge_at;
    result_kind_r  <= next_set ? next_kind : set_kind;
    result_slot_r  <= next_set ? next_slot : set_slot;
    result_state_r <= next_set ? next_state : entry.state;
  end

  rbt_psfp_sgate_edge u_edge (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_time_raw     (i_time_raw),
      .i_time_step    (i_time_step),
      .i_enable       (i_enable),
      .i_idle_state   (i_idle_state),
      .i_issue        (next_issue),
      .i_issue_gate   (next_issue_gate),
      .i_gate         (result_gate_r),
      .i_ctl_gate     (gate_r),
      .i_set_next     (result_valid_r),
      .i_next_edge    (result_edge_r),
      .i_next_kind    (result_kind_r),
      .i_next_slot    (result_slot_r),
      .i_next_state   (result_state_r),
      .i_set_current  (set_cur),
      .i_current_state(walk_state),
      .i_current_slot (slot_r),
      .i_set_pending  (set_pending),
      .i_clear_restart(clear_restart),
      .i_clear_copy   (clear_copy),
      .i_clear_promote(clear_promote),
      .o_mode         (gate_mode),
      .o_bank         (gate_bank),
      .o_pending      (gate_pending),
      .o_seen         (gate_seen),
      .o_slot         (gate_slot),
      .o_applied      (gate_applied),
      .o_need         (gate_need),
      .o_restart      (gate_restart),
      .o_copy         (gate_copy),
      .o_promote      (gate_promote),
      .o_swap         (gate_swap)
  );

  // --------------------------------------------------------------------------
  // Next-edge pipeline
  // --------------------------------------------------------------------------
  rbt_psfp_sgate_next u_next (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_time_step  (i_time_step),
      .i_need       (gate_need),
      .i_restart    (gate_restart),
      .i_hold       (gate_hold),
      .i_applied    (gate_applied),
      .i_slot       (gate_slot),
      .i_pending    (gate_pending),
      .i_promote    (gate_promote),
      .i_bank       (gate_bank),
      .o_issue      (next_issue),
      .o_issue_gate (next_issue_gate),
      .o_busy       (next_busy),
      .o_ctx_rd     (next_ctx_rd),
      .o_ctx_rd_addr(next_ctx_rd_addr),
      .i_ctx_rdata  (ctx_rdata),
      .o_ctx_wr     (next_ctx_wr),
      .o_ctx_wr_addr(next_ctx_wr_addr),
      .o_ctx_wdata  (next_ctx_wdata),
      .o_ent_rd     (next_ent_rd),
      .o_ent_rd_addr(next_ent_rd_addr),
      .i_ent_rdata  (ent_rdata),
      .o_set        (next_set),
      .o_set_gate   (next_set_gate),
      .o_edge       (next_edge),
      .o_kind       (next_kind),
      .o_slot       (next_slot),
      .o_state      (next_state)
  );

  // --------------------------------------------------------------------------
  // Job pick
  // --------------------------------------------------------------------------
  rbt_psfp_sgate_pick u_pick (
      .i_job_kind (job_kind_r),
      .i_need     (gate_need),
      .i_busy     (next_busy),
      .i_restart  (gate_restart),
      .i_copy     (gate_copy),
      .i_job_valid(job_valid_r),
      .i_job_gate (job_gate_r),
      .o_found    (pick_found),
      .o_gate     (pick_gate),
      .o_job      (pick_job)
  );

  // --------------------------------------------------------------------------
  // Tables
  // --------------------------------------------------------------------------
  // The pipeline owns its ports in the cycles it uses them. The control
  // sequencer takes a port only when it is free and otherwise waits in its
  // state.
  assign ctx_free    = !next_ctx_rd;
  assign ctx_wr_free = !next_ctx_wr;

  always_comb begin
    ram_ctx_rd      = next_ctx_rd || (ctx_rd && ctx_free);
    ram_ctx_rd_addr = next_ctx_rd ? next_ctx_rd_addr : ctx_rd_addr;
    ram_ctx_wr      = next_ctx_wr || (ctx_wr && ctx_wr_free);
    ram_ctx_wr_addr = next_ctx_wr ? next_ctx_wr_addr : ctx_wr_addr;
    ram_ctx_wdata   = next_ctx_wr ? next_ctx_wdata : ctx_wdata;
    for (int b = 0; b < 2; b++) begin
      ram_ent_rd[b]      = next_ent_rd[b] || ent_rd[b];
      ram_ent_rd_addr[b] = next_ent_rd[b] ? next_ent_rd_addr : ent_rd_addr[b];
    end
  end

  rbt_ram_1r1w #(
      .DEPTH(NUM_SGATES),
      .WIDTH($bits(sg_ctx_t))
  ) u_ctx_ram (
      .i_clk    (i_clk),
      .i_wr_en  (ram_ctx_wr),
      .i_wr_addr(ram_ctx_wr_addr),
      .i_wr_data(ram_ctx_wdata),
      .i_rd_en  (ram_ctx_rd),
      .i_rd_addr(ram_ctx_rd_addr),
      .o_rd_data(ctx_rdata)
  );

  for (genvar b = 0; b < 2; b++) begin : g_bank
    rbt_ram_1r1w #(
        .DEPTH(NUM_SGATES * SGATE_LIST_LEN),
        .WIDTH($bits(sg_entry_t))
    ) u_entry_ram (
        .i_clk    (i_clk),
        .i_wr_en  (ent_wr[b]),
        .i_wr_addr(ent_wr_addr),
        .i_wr_data(ent_wdata),
        .i_rd_en  (ram_ent_rd[b]),
        .i_rd_addr(ram_ent_rd_addr[b]),
        .o_rd_data(ent_rdata[b])
    );
  end

  // A read of the control sequencer is held, because a pipeline read can
  // replace the RAM output while the sequencer waits for a write port.
  always_ff @(posedge i_clk) begin
    ent_fresh_r <= (ent_rd != '0);
    ent_hold_r  <= entry;
  end

  assign entry = ent_fresh_r ? ent_rdata[rd_bank_r] : ent_hold_r;

  // --------------------------------------------------------------------------
  // Edge times
  // --------------------------------------------------------------------------
  rbt_psfp_sgate_time u_time (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_time_ns    (time_r),
      .i_seq        (seq_r),
      .i_seq_nxt    (seq_nxt),
      .i_job        (job_r),
      .i_kind       (kind_r),
      .i_slot       (slot_r),
      .i_pending    (gate_pending[gate_r]),
      .i_promote    (gate_promote[gate_r]),
      .i_need       (gate_need[gate_r]),
      .i_mode       (gate_mode[gate_r]),
      .i_job_admin  (i_job_admin),
      .i_ctx        (ctx_rdata),
      .o_ctx        (ctx_wdata),
      .i_entry      (entry),
      .o_entry_first(entry_first),
      .o_cycle_swap (cycle_swap),
      .o_edge       (edge_at),
      .o_walk_state (walk_state),
      .o_walk_stop  (walk_stop),
      .o_change_now (change_now),
      .o_div_done   (div_done),
      .o_pos_zero   (pos_zero)
  );

  // --------------------------------------------------------------------------
  // Control sequencer
  // --------------------------------------------------------------------------
  // Restarts, list changes, list copies and register accesses. Entry reads
  // address a physical bank: the oper bank is gate_bank, the admin bank its
  // complement.
  function automatic logic [ENTRY_ADDR_W-1:0] slot_addr(input logic [SGATE_W-1:0] gate,
                                                        input logic [SG_SLOT_W-1:0] slot);
    return {gate, slot};
  endfunction

  always_comb begin
    logic oper_bank;

    seq_nxt        = seq_r;
    job_nxt        = job_r;
    gate_nxt       = gate_r;
    kind_nxt       = kind_r;
    slot_nxt       = slot_r;
    rd_bank_nxt    = rd_bank_r;

    ctx_rd         = 1'b0;
    ctx_rd_addr    = gate_r;
    ctx_wr         = 1'b0;
    ctx_wr_addr    = gate_r;
    ent_rd         = '0;
    ent_rd_addr[0] = slot_addr(gate_r, slot_r);
    ent_rd_addr[1] = slot_addr(gate_r, slot_r);
    ent_wr         = '0;
    ent_wr_addr    = slot_addr(gate_r, slot_r);
    ent_wdata      = job_entry_r;

    done           = 1'b0;
    set_nxt        = 1'b0;
    set_kind       = SG_EDGE_CYCLE;
    set_slot       = '0;
    set_cur        = 1'b0;
    set_pending    = 1'b0;
    clear_restart  = 1'b0;
    clear_copy     = 1'b0;
    clear_promote  = 1'b0;

    oper_bank      = gate_bank[gate_r];

    case (seq_r)
      SQ_SWEEP: begin
        ctx_wr      = 1'b1;
        ctx_wr_addr = sweep_r;
        ent_wr      = '1;
        ent_wr_addr = {sweep_r, slot_r};
        ent_wdata   = '0;
        slot_nxt    = slot_r + 1'b1;
        if (slot_r == '1 && sweep_r == '1) begin
          seq_nxt = SQ_IDLE;
        end
      end

      SQ_IDLE: begin
        if (pick_found) begin
          job_nxt  = pick_job;
          gate_nxt = pick_gate;
          seq_nxt  = SQ_START;
          slot_nxt = '0;
          if (pick_job == JOB_REG && job_kind_r == SG_JOB_COMMIT) begin
            seq_nxt = SQ_CM_LO;
          end
        end
      end

      SQ_START: begin
        seq_nxt = SQ_CTX;
        case (job_r)
          JOB_REG: begin
            slot_nxt = job_slot_r;
            case (job_kind_r)
              SG_JOB_READ_OPER: begin
                ent_rd[oper_bank] = 1'b1;
                ent_rd_addr[oper_bank] = slot_addr(gate_r, job_slot_r);
                rd_bank_nxt = oper_bank;
                seq_nxt = SQ_REG_DATA;
              end
              SG_JOB_READ_ADMIN: begin
                ent_rd[!oper_bank] = 1'b1;
                ent_rd_addr[!oper_bank] = slot_addr(gate_r, job_slot_r);
                rd_bank_nxt = !oper_bank;
                seq_nxt = SQ_REG_DATA;
              end
              SG_JOB_WRITE_ADMIN: begin
                ent_wr[!oper_bank] = 1'b1;
                ent_wr_addr = slot_addr(gate_r, job_slot_r);
                done = 1'b1;
                seq_nxt = SQ_IDLE;
              end
              default: ctx_rd = 1'b1;
            endcase
          end
          JOB_COPY: seq_nxt = SQ_COPY_RD;
          default:  ctx_rd = 1'b1;
        endcase
      end

      // ---- context loaded ---------------------------------------------------
      SQ_CTX: begin
        if (job_r == JOB_RESTART) begin
          seq_nxt = SQ_RS_LO;
        end else begin
          done    = 1'b1;
          seq_nxt = SQ_IDLE;
        end
      end

      // cycle end from the cycle start, and the change against it
      SQ_CE_LO: begin
        seq_nxt = SQ_CE_HI;
      end
      SQ_CE_HI: begin
        seq_nxt = gate_pending[gate_r] ? SQ_CH_DECIDE : SQ_EE_LO;
      end
      SQ_CH_DECIDE: begin
        seq_nxt = SQ_EE_LO;
      end
      SQ_EE_LO: begin
        seq_nxt = SQ_EE_HI;
      end
      SQ_EE_HI: begin
        seq_nxt = SQ_PICK;
      end

      // the earlier of the entry end and the cycle end
      SQ_PICK: begin
        if (entry_first) begin
          kind_nxt = SG_EDGE_ENTRY;
          ent_rd[oper_bank] = 1'b1;
          ent_rd_addr[oper_bank] = slot_addr(gate_r, slot_r + 1'b1);
          rd_bank_nxt = oper_bank;
        end else begin
          kind_nxt = cycle_swap ? SG_EDGE_SWAP : SG_EDGE_CYCLE;
          ent_rd[oper_bank^cycle_swap] = 1'b1;
          ent_rd_addr[oper_bank^cycle_swap] = slot_addr(gate_r, '0);
          rd_bank_nxt = oper_bank ^ cycle_swap;
        end
        seq_nxt = SQ_PAY;
      end
      SQ_PAY: begin
        set_nxt       = 1'b1;
        set_kind      = kind_r;
        set_slot      = (kind_r == SG_EDGE_ENTRY) ? slot_r + 1'b1 : '0;
        ctx_wr        = 1'b1;
        clear_restart = (job_r == JOB_RESTART);
        seq_nxt       = SQ_IDLE;
      end

      // ---- restart: position in the cycle from the time --------------------
      SQ_RS_LO: begin
        seq_nxt = SQ_RS_HI;
      end
      SQ_RS_HI: begin
        seq_nxt = SQ_RS_DIV;
      end
      SQ_RS_DIV: begin
        if (div_done) begin
          seq_nxt = SQ_RS_POS;
        end
      end
      SQ_RS_POS: begin
        seq_nxt = SQ_RS_CS_LO;
      end
      SQ_RS_CS_LO: begin
        seq_nxt = SQ_RS_CS_HI;
      end
      SQ_RS_CS_HI: begin
        slot_nxt = '0;
        seq_nxt  = SQ_RS_EX_LO;
      end
      SQ_RS_EX_LO: begin
        seq_nxt = SQ_RS_EX_HI;
      end
      SQ_RS_EX_HI: begin
        seq_nxt = SQ_RS_EX_SET;
      end
      SQ_RS_EX_SET: begin
        seq_nxt = SQ_WALK_RD;
      end
      SQ_WALK_RD: begin
        ent_rd[oper_bank] = 1'b1;
        ent_rd_addr[oper_bank] = slot_addr(gate_r, slot_r);
        rd_bank_nxt = oper_bank;
        seq_nxt = SQ_WALK_ADD;
      end
      SQ_WALK_ADD: begin
        seq_nxt = SQ_WALK_CMP;
      end
      SQ_WALK_CMP: begin
        if (walk_stop) begin
          set_cur = 1'b1;
          seq_nxt = SQ_CE_LO;
        end else begin
          slot_nxt = slot_r + 1'b1;
          seq_nxt  = SQ_WALK_RD;
        end
      end

      // ---- change time: base if ahead, else the next cycle boundary --------
      SQ_CM_LO: begin
        seq_nxt = SQ_CM_HI;
      end
      SQ_CM_HI: begin
        seq_nxt = SQ_CM_DIV;
      end
      SQ_CM_DIV: begin
        if (change_now) begin
          seq_nxt = SQ_CM_READ;
        end else if (div_done) begin
          seq_nxt = SQ_CM_BACK_LO;
        end
      end
      SQ_CM_BACK_LO: begin
        seq_nxt = SQ_CM_BACK_HI;
      end
      SQ_CM_BACK_HI: begin
        seq_nxt = pos_zero ? SQ_CM_READ : SQ_CM_FWD;
      end
      SQ_CM_FWD: begin
        seq_nxt = SQ_CM_READ;
      end

      // The context is read once the gate has no job in the pipeline, and
      // the gate is held from here to the end.
      SQ_CM_READ: begin
        if (!next_busy[gate_r]) begin
          ctx_rd  = 1'b1;
          seq_nxt = SQ_CM_LOAD;
        end
      end
      SQ_CM_LOAD: begin
        seq_nxt = SQ_CM_PLACE;
      end
      SQ_CM_PLACE: begin
        // The register write completes here. A running list then places the
        // change against its current cycle, unless an edge of the gate was
        // applied meanwhile and its own next-edge job will.
        done          = 1'b1;
        set_pending   = 1'b1;
        clear_promote = 1'b1;
        ctx_wr        = 1'b1;
        seq_nxt       = SQ_IDLE;
        if (gate_mode[gate_r] == SG_IDLE) begin
          job_nxt = JOB_PLACE;
          seq_nxt = SQ_PICK;
        end else if ((gate_mode[gate_r] == SG_RUN || gate_mode[gate_r] == SG_ALIGN)
                     && !gate_need[gate_r]) begin
          job_nxt  = JOB_PLACE;
          slot_nxt = gate_slot[gate_r];
          seq_nxt  = SQ_CE_LO;
        end
      end

      // ---- copy of the new oper list into the admin bank -------------------
      SQ_COPY_RD: begin
        ent_rd[oper_bank] = 1'b1;
        ent_rd_addr[oper_bank] = slot_addr(gate_r, slot_r);
        rd_bank_nxt = oper_bank;
        seq_nxt = SQ_COPY_WR;
      end
      // The next entry is read along with the write whenever the pipeline
      // leaves the bank free.
      SQ_COPY_WR: begin
        ent_wr[!oper_bank] = 1'b1;
        ent_wdata = entry;
        slot_nxt = slot_r + 1'b1;
        seq_nxt = SQ_COPY_RD;
        if (slot_r == '1) begin
          clear_copy = 1'b1;
          seq_nxt    = SQ_IDLE;
        end else if (!next_ent_rd[oper_bank]) begin
          ent_rd[oper_bank] = 1'b1;
          ent_rd_addr[oper_bank] = slot_addr(gate_r, slot_r + 1'b1);
          rd_bank_nxt = oper_bank;
          seq_nxt = SQ_COPY_WR;
        end
      end

      SQ_REG_DATA: begin
        done    = 1'b1;
        seq_nxt = SQ_IDLE;
      end

      default: seq_nxt = SQ_IDLE;
    endcase

    // A port that the pipeline takes in this cycle stalls the sequencer in
    // its state, with no effect.
    stall = (ctx_rd && !ctx_free) || (ctx_wr && !ctx_wr_free) || ((ent_rd & next_ent_rd) != '0);

    // The change of a running list gives way to an edge that its gate
    // applies meanwhile. That edge's own job then places the change.
    if (job_r == JOB_PLACE && gate_need[gate_r]
        && (seq_r inside {SQ_CE_LO, SQ_CE_HI, SQ_CH_DECIDE, SQ_EE_LO, SQ_EE_HI, SQ_PICK, SQ_PAY})) begin
      stall = 1'b0;
      seq_nxt = SQ_IDLE;
      set_nxt = 1'b0;
      ctx_wr = 1'b0;
      ent_rd = '0;
      clear_promote = 1'b0;
    end

    // A time step abandons the job under way. Register jobs are still held
    // and start again, list work is redone by the restarts.
    if ((stall || i_time_step) && seq_r != SQ_SWEEP) begin
      if (i_time_step && seq_r != SQ_IDLE) begin
        seq_nxt = SQ_IDLE;
      end else begin
        seq_nxt = seq_r;
        job_nxt = job_r;
        gate_nxt = gate_r;
        kind_nxt = kind_r;
        slot_nxt = slot_r;
        rd_bank_nxt = rd_bank_r;
      end
      done          = 1'b0;
      set_nxt       = 1'b0;
      set_cur       = 1'b0;
      set_pending   = 1'b0;
      clear_restart = 1'b0;
      clear_copy    = 1'b0;
      clear_promote = 1'b0;
      ctx_rd        = 1'b0;
      ctx_wr        = 1'b0;
      ent_rd        = '0;
      ent_wr        = '0;
    end
  end

  // The pipeline leaves a gate alone while the control sequencer works on
  // its context.
  assign holding = (seq_r inside {SQ_CM_READ, SQ_CM_LOAD, SQ_CM_PLACE})
                 || ((job_r == JOB_PLACE || job_r == JOB_RESTART)
                     && (seq_r inside {SQ_START, SQ_CTX, SQ_CE_LO, SQ_CE_HI, SQ_CH_DECIDE,
                                       SQ_EE_LO, SQ_EE_HI, SQ_PICK, SQ_PAY}));

  always_comb begin
    gate_hold = '0;
    gate_hold[gate_r] = holding;
  end

  // --------------------------------------------------------------------------
  // Sequencer registers
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r       <= SQ_SWEEP;
      job_r       <= JOB_NONE;
      sweep_r     <= '0;
      slot_r      <= '0;
      init_done_r <= 1'b0;
    end else begin
      seq_r       <= seq_nxt;
      job_r       <= job_nxt;
      slot_r      <= slot_nxt;
      init_done_r <= init_done_r || (seq_r == SQ_SWEEP && seq_nxt == SQ_IDLE);
      if (seq_r == SQ_SWEEP && slot_r == '1) begin
        sweep_r <= sweep_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    gate_r    <= gate_nxt;
    kind_r    <= kind_nxt;
    rd_bank_r <= rd_bank_nxt;
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  always_comb begin
    for (int g = 0; g < NUM_SGATES; g++) begin
      o_restarting[g] = (gate_mode[g] == SG_RESTART) || (gate_mode[g] == SG_ALIGN);
    end
  end

  assign o_state      = gate_seen;
  assign o_pending    = gate_pending;
  assign o_entry      = gate_slot;
  assign o_swap       = gate_swap;
  assign o_init_done  = init_done_r;
  assign o_job_done   = done;
  assign o_job_entry  = entry;
  assign o_job_cycle  = ctx_rdata.oper.cycle;
  assign o_job_change = ctx_rdata.change;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_commit_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seq_r == SQ_CM_PLACE |-> !gate_pending[gate_r]);
  a_job_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_r == JOB_REG && seq_r != SQ_IDLE && seq_r != SQ_SWEEP && !i_time_step
      |-> job_valid_r);
  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(set_nxt && next_set));
  a_result_job_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      result_valid_r |-> !next_busy[result_gate_r]);
  a_hold_not_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      next_issue |-> !gate_hold[next_issue_gate]);
  a_place_gate_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seq_r == SQ_CM_LOAD |-> !next_busy[gate_r]);
`endif

endmodule
