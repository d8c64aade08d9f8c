// ============================================================================
// rbt_psfp_gates.sv : stream gates with admin and oper lists
// ============================================================================
module rbt_psfp_gates
  import rbt_pkg::*;
  import rbt_psfp_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic        [    TIME_W-1:0] i_time_ns,
    input  logic                         i_time_step,
    output gate_state_t [NUM_SGATES-1:0] o_gate_state,
    output logic                         o_irq_gate,
    output logic                         o_init_done,
    input  ctl_req_t                     i_ctl_req,
    output cfg_rsp_t                     o_ctl_rsp
);

  localparam int unsigned PAYLOAD_W = $bits(gate_state_t);
  localparam int unsigned SLOT_W = $clog2(SGATE_LIST_LEN);
  localparam int unsigned NUM_W = $clog2(SGATE_LIST_LEN + 1);
  localparam int unsigned GAP_W = 24;  // entry interval field

  typedef enum logic [2:0] {
    CTL_SWEEP,
    CTL_IDLE,
    CTL_PARAM,
    CTL_COMMIT,
    CTL_ENTRY,
    CTL_DONE
  } ctl_state_e;

  // admin parameters of one gate, latched by the list at CONFIG_CHANGE
  typedef struct packed {
    logic [TIME_W-1:0]     base;
    logic [INTERVAL_W-1:0] cycle;
    logic [INTERVAL_W-1:0] ext;
    logic [NUM_W-1:0]      len;
  } admin_t;

  typedef struct packed {
    logic               enable;
    logic               open;
    logic               ipv_valid;
    logic [CLASS_W-1:0] ipv;
  } ctrl_t;

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------
  ctl_state_e                   ctl_state_r;
  ctl_state_e                   ctl_state_nxt;
  logic        [   SGATE_W-1:0] sweep_index_r;
  logic                         sweep_done_r;
  cfg_rsp_t                     rsp_r;
  cfg_rsp_t                     rsp_nxt;
  ctrl_t       [NUM_SGATES-1:0] ctrl_r;
  gate_state_t [NUM_SGATES-1:0] state_r;

  logic                         admin_en;
  logic                         admin_we;
  logic        [   SGATE_W-1:0] admin_addr;
  admin_t                       admin_wdata;
  admin_t                       admin_rdata;
  admin_t                       admin_merged;

  logic        [   SGATE_W-1:0] gate;
  logic        [NUM_SGATES-1:0] commit;
  logic        [NUM_SGATES-1:0] mem_req;
  logic                         mem_write;
  bank_e                        mem_bank;
  logic        [    SLOT_W-1:0] mem_slot;
  logic        [NUM_SGATES-1:0] mem_ready;
  logic        [ PAYLOAD_W-1:0] mem_rpayload     [NUM_SGATES];
  logic        [INTERVAL_W-1:0] mem_rinterval    [NUM_SGATES];

  logic        [NUM_SGATES-1:0] list_init_done;
  logic        [ PAYLOAD_W-1:0] list_payload     [NUM_SGATES];
  logic        [    SLOT_W-1:0] list_entry       [NUM_SGATES];
  logic        [NUM_SGATES-1:0] list_restarting;
  logic        [NUM_SGATES-1:0] list_computing;
  logic        [NUM_SGATES-1:0] list_pending;
  logic        [    TIME_W-1:0] list_change      [NUM_SGATES];
  logic        [NUM_SGATES-1:0] list_swap;
  logic        [INTERVAL_W-1:0] list_cycle       [NUM_SGATES];

  // The lists report edges and parameters that only the port scheduler uses.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ PAYLOAD_W-1:0] scan_payload     [NUM_SGATES];
  logic        [INTERVAL_W-1:0] scan_interval    [NUM_SGATES];
  logic        [NUM_SGATES-1:0] list_entry_start;
  logic        [NUM_SGATES-1:0] list_running;
  logic        [NUM_SGATES-1:0] list_copying;
  logic        [    TIME_W-1:0] list_oper_base   [NUM_SGATES];
  logic        [INTERVAL_W-1:0] list_oper_ext    [NUM_SGATES];
  logic        [     NUM_W-1:0] list_oper_len    [NUM_SGATES];
  logic        [NUM_SGATES-1:0] entry_end_valid;
  logic        [    TIME_W-1:0] entry_end        [NUM_SGATES];
  logic        [NUM_SGATES-1:0] cycle_end_valid;
  logic        [    TIME_W-1:0] cycle_end        [NUM_SGATES];
  logic        [NUM_SGATES-1:0] cycle_end_swap;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                         frozen;
  logic                         bad_list;

  // --------------------------------------------------------------------------
  // One list engine per gate
  // --------------------------------------------------------------------------
  for (genvar g = 0; g < NUM_SGATES; g++) begin : g_list
    rbt_gcl_engine #(
        .LEN      (SGATE_LIST_LEN),
        .PAYLOAD_W(PAYLOAD_W)
    ) u_list (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_time_ns        (i_time_ns),
        .i_time_step      (i_time_step),
        .i_admin_base     (admin_rdata.base),
        .i_admin_cycle    (admin_rdata.cycle),
        .i_admin_ext      (admin_rdata.ext),
        .i_admin_len      (admin_rdata.len),
        .i_idle_payload   ({ctrl_r[g].open, ctrl_r[g].ipv_valid, ctrl_r[g].ipv}),
        .i_commit         (commit[g]),
        .i_mem_req        (mem_req[g]),
        .i_mem_write      (mem_write),
        .i_mem_bank       (mem_bank),
        .i_mem_idx        (mem_slot),
        .i_mem_wpayload   ({i_ctl_req.wdata[0], i_ctl_req.wdata[4:1]}),
        .i_mem_winterval  (INTERVAL_W'(i_ctl_req.wdata[31:8])),
        .o_mem_ready      (mem_ready[g]),
        .o_mem_rpayload   (mem_rpayload[g]),
        .o_mem_rinterval  (mem_rinterval[g]),
        .i_scan_rd        (1'b0),
        .i_scan_idx       ('0),
        .o_scan_payload   (scan_payload[g]),
        .o_scan_interval  (scan_interval[g]),
        .o_init_done      (list_init_done[g]),
        .o_payload        (list_payload[g]),
        .o_entry_idx      (list_entry[g]),
        .o_entry_start    (list_entry_start[g]),
        .o_running        (list_running[g]),
        .o_restarting     (list_restarting[g]),
        .o_computing      (list_computing[g]),
        .o_pending        (list_pending[g]),
        .o_change_time    (list_change[g]),
        .o_swap           (list_swap[g]),
        .o_copying        (list_copying[g]),
        .o_oper_base      (list_oper_base[g]),
        .o_oper_cycle     (list_cycle[g]),
        .o_oper_ext       (list_oper_ext[g]),
        .o_oper_len       (list_oper_len[g]),
        .o_entry_end_valid(entry_end_valid[g]),
        .o_entry_end      (entry_end[g]),
        .o_cycle_end_valid(cycle_end_valid[g]),
        .o_cycle_end      (cycle_end[g]),
        .o_cycle_end_swap (cycle_end_swap[g])
    );
  end

  // --------------------------------------------------------------------------
  // Gate states seen by the filters
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int g = 0; g < NUM_SGATES; g++) begin
        state_r[g] <= '{open: 1'b1, ipv_valid: 1'b0, ipv: '0};
      end
      o_irq_gate <= 1'b0;
    end else begin
      for (int g = 0; g < NUM_SGATES; g++) begin
        if (ctrl_r[g].enable) begin
          state_r[g] <= list_payload[g];
        end else begin
          state_r[g] <= '{open: 1'b1, ipv_valid: 1'b0, ipv: '0};
        end
      end
      o_irq_gate <= |list_swap;
    end
  end

  assign o_gate_state = state_r;

  // --------------------------------------------------------------------------
  // Admin parameters
  // --------------------------------------------------------------------------
  rbt_ram_1p #(
      .DEPTH(NUM_SGATES),
      .WIDTH($bits(admin_t))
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
      default:          admin_merged.len = i_ctl_req.wdata[NUM_W-1:0];
    endcase
  end

  // --------------------------------------------------------------------------
  // Register access and initialization sweep
  // --------------------------------------------------------------------------
  assign gate = i_ctl_req.index[SGATE_W-1:0];
  assign mem_write = i_ctl_req.write;
  assign mem_bank = (i_ctl_req.sel >= SEL_SG_OPER) ? BANK_OPER : BANK_ADMIN;
  assign mem_slot = i_ctl_req.sel[SLOT_W-1:0];
  assign frozen = list_pending[gate] || list_computing[gate];
  assign bad_list  = (admin_rdata.cycle == '0) || (admin_rdata.len == '0)
                  || (32'(admin_rdata.len) > SGATE_LIST_LEN);

  always_comb begin
    ctl_state_nxt = ctl_state_r;
    rsp_nxt       = '0;
    admin_en      = 1'b0;
    admin_we      = 1'b0;
    admin_addr    = gate;
    admin_wdata   = admin_merged;
    commit        = '0;
    mem_req       = '0;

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
                  ctrl_r[gate].ipv_valid,
                  ctrl_r[gate].ipv,
                  ctrl_r[gate].open,
                  1'b0,
                  ctrl_r[gate].enable
                };
              end else if (i_ctl_req.wdata[1]) begin
                if (frozen) begin
                  rsp_nxt.err = 1'b1;
                end else begin
                  admin_en      = 1'b1;
                  rsp_nxt.ready = 1'b0;
                  ctl_state_nxt = CTL_COMMIT;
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
            SEL_SG_STATUS, SEL_SG_OPER_CYC, SEL_SG_CHANGE_LO, SEL_SG_CHANGE_HI: begin
              if (i_ctl_req.write) begin
                rsp_nxt.err = 1'b1;
              end else begin
                case (i_ctl_req.sel)
                  SEL_SG_STATUS: begin
                    rsp_nxt.rdata = {
                      20'h0,
                      4'(list_entry[gate]),
                      1'b0,
                      state_r[gate].ipv_valid,
                      state_r[gate].ipv,
                      state_r[gate].open,
                      list_restarting[gate],
                      list_pending[gate]
                    };
                  end
                  SEL_SG_OPER_CYC:  rsp_nxt.rdata = list_cycle[gate];
                  SEL_SG_CHANGE_LO: rsp_nxt.rdata = list_change[gate][31:0];
                  default:          rsp_nxt.rdata = list_change[gate][63:32];
                endcase
              end
            end
            default: begin
              if (i_ctl_req.sel >= SEL_SG_ADMIN && i_ctl_req.sel < SEL_SG_OPER + 6'd16
                  && !(i_ctl_req.write && (i_ctl_req.sel >= SEL_SG_OPER || frozen))) begin
                rsp_nxt.ready = 1'b0;
                ctl_state_nxt = CTL_ENTRY;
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

      CTL_COMMIT: begin
        rsp_nxt.ready = 1'b1;
        ctl_state_nxt = CTL_DONE;
        if (bad_list) begin
          rsp_nxt.err = 1'b1;
        end else begin
          commit[gate] = 1'b1;
        end
      end

      CTL_ENTRY: begin
        mem_req[gate] = 1'b1;
        if (mem_ready[gate]) begin
          mem_req[gate] = 1'b0;
          rsp_nxt.ready = 1'b1;
          if (!i_ctl_req.write) begin
            rsp_nxt.rdata = {
              mem_rinterval[gate][GAP_W-1:0], 3'h0, mem_rpayload[gate][3:0], mem_rpayload[gate][4]
            };
          end
          ctl_state_nxt = CTL_DONE;
        end
      end

      default: begin
        ctl_state_nxt = CTL_IDLE;
      end
    endcase
  end

  // SG_CTRL fields change on every accepted write to it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_state_r   <= CTL_SWEEP;
      sweep_index_r <= '0;
      sweep_done_r  <= 1'b0;
      rsp_r         <= '0;
      for (int g = 0; g < NUM_SGATES; g++) begin
        ctrl_r[g] <= '{enable: 1'b0, open: 1'b1, ipv_valid: 1'b0, ipv: '0};
      end
    end else begin
      ctl_state_r   <= ctl_state_nxt;
      sweep_index_r <= sweep_index_r + SGATE_W'(ctl_state_r == CTL_SWEEP);
      sweep_done_r  <= sweep_done_r || (ctl_state_r == CTL_SWEEP && ctl_state_nxt == CTL_IDLE);
      rsp_r         <= rsp_nxt;
      if (rsp_nxt.ready && !rsp_nxt.err && i_ctl_req.write && i_ctl_req.sel == SEL_SG_CTRL) begin
        ctrl_r[gate] <= '{
            enable: i_ctl_req.wdata[0],
            open: i_ctl_req.wdata[2],
            ipv_valid: i_ctl_req.wdata[6],
            ipv: i_ctl_req.wdata[5:3]
        };
      end
    end
  end

  assign o_ctl_rsp   = rsp_r;
  assign o_init_done = sweep_done_r && (&list_init_done);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_commit_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(commit));
  a_commit_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit != '0 |-> !frozen);
  a_mem_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(mem_req));
  a_rsp_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ctl_rsp.ready |=> !o_ctl_rsp.ready);
`endif

endmodule
