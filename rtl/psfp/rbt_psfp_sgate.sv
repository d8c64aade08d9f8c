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

  logic        [      TIME_W-1:0] time_r;

  // sequencer
  seq_e                           seq_r;
  seq_e                           seq_nxt;
  job_e                           job_r;
  job_e                           job_nxt;
  logic        [     SGATE_W-1:0] gate_r;
  logic        [     SGATE_W-1:0] gate_nxt;
  sg_edge_e                       kind_r;
  sg_edge_e                       kind_nxt;
  logic                           locked;
  logic        [   SG_SLOT_W-1:0] slot_r;
  logic        [   SG_SLOT_W-1:0] slot_nxt;
  logic        [     SGATE_W-1:0] sweep_r;
  logic                           init_done_r;
  logic                           gate_swap;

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
  logic                           clear_need;
  logic                           clear_restart;
  logic                           clear_copy;
  logic                           clear_promote;

  // picks
  logic                           pick_found;
  logic        [     SGATE_W-1:0] pick_gate;
  job_e                           pick_job;
  logic        [     SGATE_W-1:0] list_gate;

  // tables
  logic                           ctx_en;
  logic                           ctx_we;
  logic        [     SGATE_W-1:0] ctx_addr;
  sg_ctx_t                        ctx_wdata;
  sg_ctx_t                        ctx_rdata;
  logic        [             1:0] ent_en;
  logic        [             1:0] ent_we;
  logic        [ENTRY_ADDR_W-1:0] ent_addr      [2];
  sg_entry_t                      ent_wdata     [2];
  sg_entry_t                      ent_rdata     [2];
  logic                           rd_bank_r;
  logic                           rd_bank_nxt;
  sg_entry_t                      entry;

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
  rbt_psfp_sgate_edge u_edge (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_time_raw     (i_time_raw),
      .i_time_step    (i_time_step),
      .i_enable       (i_enable),
      .i_idle_state   (i_idle_state),
      .i_locked       (locked),
      .i_gate         (gate_r),
      .i_set_next     (set_nxt),
      .i_next_edge    (edge_at),
      .i_next_kind    (set_kind),
      .i_next_slot    (set_slot),
      .i_next_state   (entry.state),
      .i_set_current  (set_cur),
      .i_current_state(walk_state),
      .i_current_slot (slot_r),
      .i_set_pending  (set_pending),
      .i_clear_need   (clear_need),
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
  // Job pick
  // --------------------------------------------------------------------------
  rbt_psfp_sgate_pick u_pick (
      .i_need     (gate_need),
      .i_restart  (gate_restart),
      .i_copy     (gate_copy),
      .i_job_valid(i_job_valid),
      .i_job_gate (i_job_gate),
      .o_found    (pick_found),
      .o_gate     (pick_gate),
      .o_job      (pick_job),
      .o_list_gate(list_gate)
  );

  // --------------------------------------------------------------------------
  // Tables
  // --------------------------------------------------------------------------
  rbt_ram_1p #(
      .DEPTH(NUM_SGATES),
      .WIDTH($bits(sg_ctx_t))
  ) u_ctx_ram (
      .i_clk  (i_clk),
      .i_en   (ctx_en),
      .i_we   (ctx_we),
      .i_addr (ctx_addr),
      .i_wdata(ctx_wdata),
      .o_rdata(ctx_rdata)
  );

  for (genvar b = 0; b < 2; b++) begin : g_bank
    rbt_ram_1p #(
        .DEPTH(NUM_SGATES * SGATE_LIST_LEN),
        .WIDTH($bits(sg_entry_t))
    ) u_entry_ram (
        .i_clk  (i_clk),
        .i_en   (ent_en[b]),
        .i_we   (ent_we[b]),
        .i_addr (ent_addr[b]),
        .i_wdata(ent_wdata[b]),
        .o_rdata(ent_rdata[b])
    );
  end

  assign entry = ent_rdata[rd_bank_r];

  // --------------------------------------------------------------------------
  // Edge times
  // --------------------------------------------------------------------------
  rbt_psfp_sgate_time u_time (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_time_ns    (time_r),
      .i_seq        (seq_r),
      .i_job        (job_r),
      .i_kind       (kind_r),
      .i_slot       (slot_r),
      .i_pending    (gate_pending[gate_r]),
      .i_promote    (gate_promote[gate_r]),
      .i_need       (gate_need[gate_r]),
      .i_mode       (gate_mode[gate_r]),
      .i_job_kind   (i_job_kind),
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
  // Sequencer
  // --------------------------------------------------------------------------
  // Entry reads address a physical bank: the oper bank is gate_bank, the admin
  // bank its complement.
  function automatic logic [ENTRY_ADDR_W-1:0] slot_addr(input logic [SGATE_W-1:0] gate,
                                                        input logic [SG_SLOT_W-1:0] slot);
    return {gate, slot};
  endfunction

  always_comb begin
    logic oper_bank;

    seq_nxt       = seq_r;
    job_nxt       = job_r;
    gate_nxt      = gate_r;
    kind_nxt      = kind_r;
    slot_nxt      = slot_r;
    rd_bank_nxt   = rd_bank_r;

    ctx_en        = 1'b0;
    ctx_we        = 1'b0;
    ctx_addr      = gate_r;
    ent_en        = '0;
    ent_we        = '0;
    ent_addr[0]   = slot_addr(gate_r, slot_r);
    ent_addr[1]   = slot_addr(gate_r, slot_r);
    ent_wdata[0]  = i_job_entry;
    ent_wdata[1]  = i_job_entry;

    done          = 1'b0;
    set_nxt       = 1'b0;
    set_kind      = SG_EDGE_CYCLE;
    set_slot      = '0;
    set_cur       = 1'b0;
    set_pending   = 1'b0;
    clear_need    = 1'b0;
    clear_restart = 1'b0;
    clear_copy    = 1'b0;
    clear_promote = 1'b0;
    locked        = 1'b0;

    oper_bank     = gate_bank[gate_r];

    case (seq_r)
      SQ_SWEEP: begin
        ctx_en       = 1'b1;
        ctx_we       = 1'b1;
        ctx_addr     = sweep_r;
        ent_en       = '1;
        ent_we       = '1;
        ent_addr[0]  = {sweep_r, slot_r};
        ent_addr[1]  = {sweep_r, slot_r};
        ent_wdata[0] = '0;
        ent_wdata[1] = '0;
        slot_nxt     = slot_r + 1'b1;
        if (slot_r == '1 && sweep_r == '1) begin
          seq_nxt = SQ_IDLE;
        end
      end

      SQ_IDLE: begin
        if (pick_found) begin
          job_nxt  = pick_job;
          gate_nxt = pick_gate;
          kind_nxt = gate_applied[list_gate];
          seq_nxt  = SQ_START;
        end
      end

      SQ_START: begin
        ctx_en   = 1'b1;
        seq_nxt  = SQ_CTX;
        slot_nxt = '0;
        if (job_r == JOB_REG) begin
          slot_nxt = i_job_slot;
          case (i_job_kind)
            SG_JOB_READ_OPER: begin
              ent_en[oper_bank] = 1'b1;
              ent_addr[oper_bank] = slot_addr(gate_r, i_job_slot);
              rd_bank_nxt = oper_bank;
              seq_nxt = SQ_REG_DATA;
            end
            SG_JOB_READ_ADMIN: begin
              ent_en[!oper_bank] = 1'b1;
              ent_addr[!oper_bank] = slot_addr(gate_r, i_job_slot);
              rd_bank_nxt = !oper_bank;
              seq_nxt = SQ_REG_DATA;
            end
            SG_JOB_WRITE_ADMIN: begin
              ent_en[!oper_bank] = 1'b1;
              ent_we[!oper_bank] = 1'b1;
              ent_addr[!oper_bank] = slot_addr(gate_r, i_job_slot);
              done = 1'b1;
              seq_nxt = SQ_IDLE;
            end
            default: ;
          endcase
        end
        if (job_r == JOB_COPY) begin
          seq_nxt = SQ_COPY;
          ent_en[oper_bank] = 1'b1;
          ent_addr[oper_bank] = slot_addr(gate_r, '0);
        end
      end

      // ---- context loaded ---------------------------------------------------
      SQ_CTX: begin
        case (job_r)
          JOB_NEXT: begin
            locked = 1'b1;
            slot_nxt = gate_slot[gate_r];
            ent_en[oper_bank] = 1'b1;
            ent_addr[oper_bank] = slot_addr(gate_r, gate_slot[gate_r]);
            rd_bank_nxt = oper_bank;
            seq_nxt = SQ_GAP;
          end
          JOB_RESTART: begin
            locked  = 1'b1;
            seq_nxt = SQ_RS_LO;
          end
          default: begin
            if (i_job_kind == SG_JOB_COMMIT) begin
              seq_nxt = SQ_CM_LO;
            end else begin
              done    = 1'b1;
              seq_nxt = SQ_IDLE;
            end
          end
        endcase
      end

      // ---- next edge after an applied one ----------------------------------
      SQ_GAP: begin
        locked  = 1'b1;
        seq_nxt = SQ_END;
      end
      SQ_END: begin
        locked = 1'b1;
        if (kind_r == SG_EDGE_ENTRY && !gate_pending[gate_r]) begin
          seq_nxt = SQ_EE_LO;
        end else begin
          seq_nxt = SQ_CE_LO;
        end
      end
      SQ_CE_LO: begin
        locked  = 1'b1;
        seq_nxt = SQ_CE_HI;
      end
      SQ_CE_HI: begin
        locked  = 1'b1;
        seq_nxt = gate_pending[gate_r] ? SQ_CH_DECIDE : SQ_EE_LO;
      end
      SQ_CH_DECIDE: begin
        locked  = 1'b1;
        seq_nxt = SQ_EE_LO;
      end
      SQ_EE_LO: begin
        locked  = 1'b1;
        seq_nxt = SQ_EE_HI;
      end
      SQ_EE_HI: begin
        locked  = 1'b1;
        seq_nxt = SQ_PICK;
      end

      // the earlier of the entry end and the cycle end
      SQ_PICK: begin
        locked = 1'b1;
        if (entry_first) begin
          kind_nxt = SG_EDGE_ENTRY;
          ent_en[oper_bank] = 1'b1;
          ent_addr[oper_bank] = slot_addr(gate_r, slot_r + 1'b1);
          rd_bank_nxt = oper_bank;
        end else begin
          kind_nxt = cycle_swap ? SG_EDGE_SWAP : SG_EDGE_CYCLE;
          ent_en[oper_bank^cycle_swap] = 1'b1;
          ent_addr[oper_bank^cycle_swap] = slot_addr(gate_r, '0);
          rd_bank_nxt = oper_bank ^ cycle_swap;
        end
        seq_nxt = SQ_PAY;
      end
      SQ_PAY: begin
        locked        = 1'b1;
        set_nxt       = 1'b1;
        set_kind      = kind_r;
        set_slot      = (kind_r == SG_EDGE_ENTRY) ? slot_r + 1'b1 : '0;
        ctx_en        = 1'b1;
        ctx_we        = 1'b1;
        clear_need    = (job_r == JOB_NEXT);
        clear_restart = (job_r == JOB_RESTART);
        clear_promote = 1'b1;
        seq_nxt       = SQ_IDLE;
      end

      // ---- restart: position in the cycle from the time --------------------
      SQ_RS_LO: begin
        locked  = 1'b1;
        seq_nxt = SQ_RS_HI;
      end
      SQ_RS_HI: begin
        locked  = 1'b1;
        seq_nxt = SQ_RS_DIV;
      end
      SQ_RS_DIV: begin
        locked = 1'b1;
        if (div_done) begin
          seq_nxt = SQ_RS_POS;
        end
      end
      SQ_RS_POS: begin
        locked  = 1'b1;
        seq_nxt = SQ_RS_CS_LO;
      end
      SQ_RS_CS_LO: begin
        locked  = 1'b1;
        seq_nxt = SQ_RS_CS_HI;
      end
      SQ_RS_CS_HI: begin
        locked   = 1'b1;
        slot_nxt = '0;
        seq_nxt  = SQ_RS_EX_LO;
      end
      SQ_RS_EX_LO: begin
        locked  = 1'b1;
        seq_nxt = SQ_RS_EX_HI;
      end
      SQ_RS_EX_HI: begin
        locked  = 1'b1;
        seq_nxt = SQ_RS_EX_SET;
      end
      SQ_RS_EX_SET: begin
        locked  = 1'b1;
        seq_nxt = SQ_WALK_RD;
      end
      SQ_WALK_RD: begin
        locked = 1'b1;
        ent_en[oper_bank] = 1'b1;
        ent_addr[oper_bank] = slot_addr(gate_r, slot_r);
        rd_bank_nxt = oper_bank;
        seq_nxt = SQ_WALK_ADD;
      end
      SQ_WALK_ADD: begin
        locked  = 1'b1;
        seq_nxt = SQ_WALK_CMP;
      end
      SQ_WALK_CMP: begin
        locked = 1'b1;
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
          seq_nxt = SQ_CM_PLACE;
        end else if (div_done) begin
          seq_nxt = SQ_CM_BACK_LO;
        end
      end
      SQ_CM_BACK_LO: begin
        seq_nxt = SQ_CM_BACK_HI;
      end
      SQ_CM_BACK_HI: begin
        seq_nxt = pos_zero ? SQ_CM_PLACE : SQ_CM_FWD;
      end
      SQ_CM_FWD: begin
        seq_nxt = SQ_CM_PLACE;
      end
      SQ_CM_PLACE: begin
        // The register write completes here. A running list then places the
        // change against its current cycle, unless an edge of the gate was
        // applied meanwhile and its own next-edge job will.
        done        = 1'b1;
        set_pending = 1'b1;
        ctx_en      = 1'b1;
        ctx_we      = 1'b1;
        if (gate_mode[gate_r] == SG_IDLE) begin
          locked  = 1'b1;
          job_nxt = JOB_NEXT;
          seq_nxt = SQ_PICK;
        end else if ((gate_mode[gate_r] == SG_RUN || gate_mode[gate_r] == SG_ALIGN)
                     && !gate_need[gate_r]) begin
          locked   = 1'b1;
          slot_nxt = gate_slot[gate_r];
          job_nxt  = JOB_NEXT;
          seq_nxt  = SQ_CE_LO;
        end else begin
          seq_nxt = SQ_IDLE;
        end
      end

      // ---- copy of the new oper list into the admin bank -------------------
      SQ_COPY: begin
        ent_en[!oper_bank] = 1'b1;
        ent_we[!oper_bank] = 1'b1;
        ent_addr[!oper_bank] = slot_addr(gate_r, slot_r);
        ent_wdata[!oper_bank] = ent_rdata[oper_bank];
        if (slot_r == '1) begin
          clear_copy = 1'b1;
          seq_nxt    = SQ_IDLE;
        end else begin
          ent_en[oper_bank] = 1'b1;
          ent_addr[oper_bank] = slot_addr(gate_r, slot_r + 1'b1);
          slot_nxt = slot_r + 1'b1;
        end
      end

      SQ_REG_DATA: begin
        done    = 1'b1;
        seq_nxt = SQ_IDLE;
      end

      default: seq_nxt = SQ_IDLE;
    endcase

    // A time step abandons the job under way. Register jobs are still held
    // and start again, list work is redone by the restarts.
    if (i_time_step && seq_r != SQ_SWEEP && seq_r != SQ_IDLE) begin
      seq_nxt       = SQ_IDLE;
      done          = 1'b0;
      set_nxt       = 1'b0;
      set_cur       = 1'b0;
      set_pending   = 1'b0;
      clear_need    = 1'b0;
      clear_restart = 1'b0;
      clear_copy    = 1'b0;
      clear_promote = 1'b0;
      ctx_we        = 1'b0;
      ent_we        = '0;
    end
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
      |-> i_job_valid);
  a_one_job_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {set_nxt, clear_copy, seq_r == SQ_REG_DATA}
  ));
`endif

endmodule
