// ============================================================================
// rbt_sched_regs.sv : scheduler register window and list change control
// ============================================================================
module rbt_sched_regs
  import rbt_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_init_done,
    input  cfg_req_t i_cfg_req,
    output cfg_rsp_t o_cfg_rsp,

    // time base
    input  logic [TIME_W-1:0] i_time_ns,
    input  logic [      31:0] i_step_count,
    output logic [      31:0] o_step_thresh,

    // port configuration
    output logic [NUM_PORTS-1:0]                               o_gate_enable,
    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]              o_admin_gates,
    output logic [NUM_PORTS-1:0][     TIME_W-1:0]              o_admin_base,
    output logic [NUM_PORTS-1:0][ INTERVAL_W-1:0]              o_admin_cycle,
    output logic [NUM_PORTS-1:0][ INTERVAL_W-1:0]              o_admin_ext,
    output logic [NUM_PORTS-1:0][   LIST_IDX_W:0]              o_admin_len,
    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]              o_express_map,
    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][  LEN_W-1:0] o_qmax_sdu,
    output logic [NUM_PORTS-1:0][            1:0]              o_cbs_enable,
    output logic [NUM_PORTS-1:0][            1:0][CLASS_W-1:0] o_cbs_class,
    output logic [NUM_PORTS-1:0][            1:0][       31:0] o_cbs_idle,
    output logic [NUM_PORTS-1:0][            1:0][       31:0] o_cbs_send,
    output logic [NUM_PORTS-1:0][            1:0][       31:0] o_cbs_hi,
    output logic [NUM_PORTS-1:0][            1:0][       31:0] o_cbs_lo,
    input  logic [NUM_PORTS-1:0]                               i_port_reserved,
    input  logic [NUM_PORTS-1:0][            1:0]              i_sdu_drop,

    // list access per port
    output logic  [ NUM_PORTS-1:0]                 o_mem_req,
    output logic                                   o_mem_write,
    output bank_e                                  o_mem_bank,
    output logic  [LIST_IDX_W-1:0]                 o_mem_idx,
    output logic  [           9:0]                 o_mem_wpayload,
    output logic  [INTERVAL_W-1:0]                 o_mem_winterval,
    input  logic  [ NUM_PORTS-1:0]                 i_mem_ready,
    input  logic  [ NUM_PORTS-1:0][           9:0] i_mem_rpayload,
    input  logic  [ NUM_PORTS-1:0][INTERVAL_W-1:0] i_mem_rinterval,

    // list state per port
    input logic [NUM_PORTS-1:0]                                                   i_running,
    input logic [NUM_PORTS-1:0]                                                   i_restarting,
    input logic [NUM_PORTS-1:0]                                                   i_copying,
    input logic [NUM_PORTS-1:0]                                                   i_change_valid,
    input logic [NUM_PORTS-1:0]                                                   i_swap,
    input logic [NUM_PORTS-1:0][     TIME_W-1:0]                                  i_change_time,
    input logic [NUM_PORTS-1:0][     TIME_W-1:0]                                  i_change_min,
    input logic [NUM_PORTS-1:0]                                                   i_refused,
    input logic [NUM_PORTS-1:0][     TIME_W-1:0]                                  i_oper_base,
    input logic [NUM_PORTS-1:0][ INTERVAL_W-1:0]                                  i_oper_cycle,
    input logic [NUM_PORTS-1:0][ INTERVAL_W-1:0]                                  i_oper_ext,
    input logic [NUM_PORTS-1:0][   LIST_IDX_W:0]                                  i_oper_len,
    input logic [NUM_PORTS-1:0][ LIST_IDX_W-1:0]                                  i_entry_idx,
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]                                  i_gate_state,
    input logic [NUM_PORTS-1:0][            1:0][NUM_CLASSES-1:0][INTERVAL_W-1:0] i_closed_max,
    input logic [NUM_PORTS-1:0][            1:0][NUM_CLASSES-1:0][INTERVAL_W-1:0] i_open_min,
    input logic [NUM_PORTS-1:0][            1:0][NUM_CLASSES-1:0][INTERVAL_W-1:0] i_lead_closed,
    input logic [NUM_PORTS-1:0][            1:0][NUM_CLASSES-1:0][INTERVAL_W-1:0] i_trail_closed,

    // list change
    output logic [NUM_PORTS-1:0] o_analyze,
    input  logic [NUM_PORTS-1:0] i_analyze_done,
    output logic [NUM_PORTS-1:0] o_commit,
    output logic [NUM_PORTS-1:0] o_admin_valid,
    output logic                 o_swap_req,
    output logic [   PORT_W-1:0] o_swap_port,
    input  logic                 i_swap_ack,
    input  logic [   PORT_W-1:0] i_swap_ack_port,
    input  logic                 i_swap_ok,
    output logic                 o_irq_swap
);

  localparam logic [LEN_W-1:0] QMAX_RESET = LEN_W'(MAX_STORED_LEN);
  localparam logic [LEN_W-1:0] QMAX_MIN = LEN_W'(MIN_TX_LEN);
  localparam logic [INTERVAL_W-1:0] MIN_INTERVAL_NS = INTERVAL_W'(16);
  // The gate lists run 48 ns ahead of the time, which covers a forward move
  // of up to 16 ns. A larger move must be a step.
  localparam logic [31:0] THRESH_MAX = 32'd16;

  typedef enum logic [2:0] {
    CHG_NONE,
    CHG_ANALYZE,
    CHG_REQUEST,
    CHG_WAIT,
    CHG_PENDING
  } chg_e;

  typedef enum logic [2:0] {
    ACC_IDLE,
    ACC_DECODE,
    ACC_ENTRY_READ,
    ACC_ENTRY_WRITE,
    ACC_CHANGE,
    ACC_DONE
  } acc_e;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  logic     [ NUM_PORTS-1:0]                               gate_enable_r;
  logic     [ NUM_PORTS-1:0][NUM_CLASSES-1:0]              admin_gates_r;
  logic     [ NUM_PORTS-1:0][     TIME_W-1:0]              admin_base_r;
  logic     [ NUM_PORTS-1:0][ INTERVAL_W-1:0]              admin_cycle_r;
  logic     [ NUM_PORTS-1:0][ INTERVAL_W-1:0]              admin_ext_r;
  logic     [ NUM_PORTS-1:0][            7:0]              admin_len_r;
  logic     [ NUM_PORTS-1:0][NUM_CLASSES-1:0]              express_map_r;
  logic     [ NUM_PORTS-1:0][NUM_CLASSES-1:0][  LEN_W-1:0] qmax_r;
  logic     [ NUM_PORTS-1:0][            1:0]              cbs_enable_r;
  logic     [ NUM_PORTS-1:0][            1:0][CLASS_W-1:0] cbs_class_r;
  logic     [ NUM_PORTS-1:0][            1:0][       31:0] cbs_idle_r;
  logic     [ NUM_PORTS-1:0][            1:0][       31:0] cbs_send_r;
  logic     [ NUM_PORTS-1:0][            1:0][       31:0] cbs_hi_r;
  logic     [ NUM_PORTS-1:0][            1:0][       31:0] cbs_lo_r;
  logic     [          31:0]                               thresh_r;
  logic     [          31:0]                               time_hi_r;
  chg_e     [ NUM_PORTS-1:0]                               chg_r;
  logic     [ NUM_PORTS-1:0]                               refused_r;
  logic     [ NUM_PORTS-1:0]                               analyze_r;
  logic     [ NUM_PORTS-1:0]                               commit_r;
  logic                                                    swap_req_r;
  logic     [    PORT_W-1:0]                               swap_port_r;
  logic                                                    irq_r;
  logic     [ NUM_PORTS-1:0][   LIST_LEN-1:0]              short_r;
  logic     [ NUM_PORTS-1:0][            1:0]              sdu_inc_r;
  logic     [ NUM_PORTS-1:0][           31:0]              sdu_drops_r;
  logic     [  LIST_LEN-1:0]                               short_in_list;
  logic                                                    short_found_r;

  acc_e                                                    acc_r;
  cfg_req_t                                                req_r;
  logic                                                    rsp_ready_r;
  logic                                                    rsp_err_r;
  logic     [          31:0]                               rsp_data_r;
  logic     [ NUM_PORTS-1:0]                               mem_req_r;
  logic                                                    mem_write_r;
  bank_e                                                   mem_bank_r;

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------
  logic                                                    is_global;
  logic     [    PORT_W-1:0]                               port;
  logic     [          11:0]                               offset;
  logic                                                    in_entries;
  bank_e                                                   entry_bank;
  logic     [LIST_IDX_W-1:0]                               entry_idx;
  logic                                                    entry_hi;
  logic                                                    frozen;
  logic                                                    change_known;
  logic     [   CLASS_W-1:0]                               sum_class;
  logic     [           1:0]                               sum_field;
  logic                                                    cbs_unit;
  logic     [           2:0]                               cbs_field;

  assign is_global    = req_r.addr[15];
  assign port         = req_r.addr[14:12];
  assign offset       = req_r.addr[11:0];
  assign in_entries   = offset[11];
  assign entry_bank   = offset[10] ? BANK_OPER : BANK_ADMIN;
  assign entry_idx    = offset[9:3];
  assign entry_hi     = offset[2];
  assign frozen       = (chg_r[port] != CHG_NONE);
  assign change_known = (chg_r[port] == CHG_PENDING) && i_change_valid[port];
  assign sum_class    = offset[6:4];
  assign sum_field    = offset[3:2];
  assign cbs_unit     = offset[5];
  assign cbs_field    = offset[4:2];

  function automatic logic [31:0] sum_value(
      input logic [PORT_W-1:0] p, input logic bank, input logic [CLASS_W-1:0] c,
      input logic [1:0] f, input logic [NUM_PORTS-1:0][1:0][NUM_CLASSES-1:0][INTERVAL_W-1:0] cm,
      input logic [NUM_PORTS-1:0][1:0][NUM_CLASSES-1:0][INTERVAL_W-1:0] om,
      input logic [NUM_PORTS-1:0][1:0][NUM_CLASSES-1:0][INTERVAL_W-1:0] lc,
      input logic [NUM_PORTS-1:0][1:0][NUM_CLASSES-1:0][INTERVAL_W-1:0] tc);
    case (f)
      2'd0:    return cm[p][bank][c];
      2'd1:    return om[p][bank][c];
      2'd2:    return lc[p][bank][c];
      default: return tc[p][bank][c];
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Register access
  // --------------------------------------------------------------------------
  // Entries are read, merged and written back, because one register holds
  // half of an entry. A CONFIG_CHANGE waits while the last change is copied
  // back into the admin bank.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r         <= ACC_IDLE;
      req_r         <= '0;
      rsp_ready_r   <= 1'b0;
      rsp_err_r     <= 1'b0;
      rsp_data_r    <= '0;
      mem_req_r     <= '0;
      mem_write_r   <= 1'b0;
      mem_bank_r    <= BANK_ADMIN;
      gate_enable_r <= '0;
      admin_gates_r <= '1;
      admin_base_r  <= '0;
      admin_cycle_r <= '0;
      admin_ext_r   <= '0;
      admin_len_r   <= '0;
      express_map_r <= '1;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          qmax_r[p][c] <= QMAX_RESET;
        end
      end
      cbs_enable_r <= '0;
      cbs_class_r  <= '0;
      cbs_idle_r   <= '0;
      cbs_send_r   <= '0;
      cbs_hi_r     <= '0;
      cbs_lo_r     <= '0;
      thresh_r     <= THRESH_MAX;
      time_hi_r    <= '0;
      chg_r        <= {NUM_PORTS{CHG_NONE}};
      refused_r    <= '0;
      analyze_r    <= '0;
      commit_r     <= '0;
      swap_req_r   <= 1'b0;
      swap_port_r  <= '0;
      irq_r        <= 1'b0;
    end else begin
      rsp_ready_r <= 1'b0;
      analyze_r   <= '0;
      commit_r    <= '0;
      swap_req_r  <= 1'b0;
      irq_r       <= 1'b0;

      // ---- list change progress -------------------------------------------
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (chg_r[p] == CHG_ANALYZE && i_analyze_done[p]) begin
          chg_r[p] <= CHG_REQUEST;
        end
        if (chg_r[p] == CHG_PENDING && i_swap[p]) begin
          chg_r[p] <= CHG_NONE;
          irq_r    <= 1'b1;
        end
        if (chg_r[p] == CHG_PENDING && i_refused[p]) begin
          chg_r[p]     <= CHG_NONE;
          refused_r[p] <= 1'b1;
          irq_r        <= 1'b1;
        end
      end
      begin : swap_request
        logic found;
        found = 1'b0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (!found && chg_r[p] == CHG_REQUEST) begin
            found = 1'b1;
            chg_r[p] <= CHG_WAIT;
            swap_req_r <= 1'b1;
            swap_port_r <= PORT_W'(p);
          end
        end
      end
      if (i_swap_ack && chg_r[i_swap_ack_port] == CHG_WAIT) begin
        if (i_swap_ok) begin
          chg_r[i_swap_ack_port]    <= CHG_PENDING;
          commit_r[i_swap_ack_port] <= 1'b1;
        end else begin
          chg_r[i_swap_ack_port]     <= CHG_NONE;
          refused_r[i_swap_ack_port] <= 1'b1;
          irq_r                      <= 1'b1;
        end
      end

      // ---- access ---------------------------------------------------------
      case (acc_r)
        ACC_IDLE: begin
          if (i_cfg_req.valid && !rsp_ready_r && i_init_done) begin
            req_r <= i_cfg_req;
            acc_r <= ACC_DECODE;
          end
        end

        ACC_DECODE: begin
          rsp_err_r  <= 1'b0;
          rsp_data_r <= '0;
          acc_r      <= ACC_DONE;
          if (is_global) begin
            case ({
              port, offset
            })
              15'h0000: begin
                if (req_r.write && req_r.wdata <= THRESH_MAX) thresh_r <= req_r.wdata;
                rsp_err_r  <= req_r.write && req_r.wdata > THRESH_MAX;
                rsp_data_r <= thresh_r;
              end
              15'h0004: begin
                rsp_err_r  <= req_r.write;
                rsp_data_r <= i_time_ns[31:0];
                if (!req_r.write) time_hi_r <= i_time_ns[63:32];
              end
              15'h0008: begin
                rsp_err_r  <= req_r.write;
                rsp_data_r <= time_hi_r;
              end
              15'h000C: begin
                rsp_err_r  <= req_r.write;
                rsp_data_r <= i_step_count;
              end
              default: rsp_err_r <= 1'b1;
            endcase
          end else if (in_entries) begin
            if (req_r.write && (entry_bank == BANK_OPER || frozen)) begin
              rsp_err_r <= 1'b1;
            end else if (!i_copying[port]) begin
              mem_req_r[port] <= 1'b1;
              mem_write_r     <= 1'b0;
              mem_bank_r      <= entry_bank;
              acc_r           <= ACC_ENTRY_READ;
            end else begin
              acc_r <= ACC_DECODE;
            end
          end else begin
            casez (offset)
              12'h000: begin
                rsp_data_r <= {16'd0, admin_gates_r[port], 7'd0, gate_enable_r[port]};
                // GATE_ENABLE moves every admitted bound of the port
                if (req_r.write) begin
                  if (i_port_reserved[port] && (req_r.wdata[0] != gate_enable_r[port])) begin
                    rsp_err_r <= 1'b1;
                  end else if (frozen && (req_r.wdata[1] || req_r.wdata[15:8] != admin_gates_r[port])) begin
                    rsp_err_r <= 1'b1;
                  end else if (req_r.wdata[1]) begin
                    acc_r <= ACC_CHANGE;
                  end else begin
                    gate_enable_r[port] <= req_r.wdata[0];
                    admin_gates_r[port] <= req_r.wdata[15:8];
                  end
                end
              end
              12'h004: begin
                rsp_data_r <= admin_base_r[port][31:0];
                if (req_r.write) begin
                  if (frozen) rsp_err_r <= 1'b1;
                  else admin_base_r[port][31:0] <= req_r.wdata;
                end
              end
              12'h008: begin
                rsp_data_r <= admin_base_r[port][63:32];
                if (req_r.write) begin
                  if (frozen) rsp_err_r <= 1'b1;
                  else admin_base_r[port][63:32] <= req_r.wdata;
                end
              end
              12'h00C: begin
                rsp_data_r <= admin_cycle_r[port];
                if (req_r.write) begin
                  if (frozen) rsp_err_r <= 1'b1;
                  else admin_cycle_r[port] <= req_r.wdata;
                end
              end
              12'h010: begin
                rsp_data_r <= admin_ext_r[port];
                if (req_r.write) begin
                  if (frozen) rsp_err_r <= 1'b1;
                  else admin_ext_r[port] <= req_r.wdata;
                end
              end
              12'h014: begin
                rsp_data_r <= {24'd0, admin_len_r[port]};
                if (req_r.write) begin
                  if (frozen) rsp_err_r <= 1'b1;
                  else admin_len_r[port] <= req_r.wdata[7:0];
                end
              end
              12'h018: begin
                rsp_err_r <= req_r.write;
                rsp_data_r <= {
                  7'd0,
                  i_running[port],
                  1'b0,
                  i_entry_idx[port],
                  i_gate_state[port],
                  4'd0,
                  change_known,
                  refused_r[port],
                  i_restarting[port],
                  frozen
                };
              end
              12'h01C: begin
                rsp_err_r  <= req_r.write;
                rsp_data_r <= i_oper_cycle[port];
              end
              12'h020: begin
                rsp_err_r  <= req_r.write;
                rsp_data_r <= i_oper_ext[port];
              end
              12'h024: begin
                rsp_err_r  <= req_r.write;
                rsp_data_r <= i_oper_base[port][31:0];
              end
              12'h028: begin
                rsp_err_r  <= req_r.write;
                rsp_data_r <= i_oper_base[port][63:32];
              end
              12'h02C: begin
                rsp_err_r  <= req_r.write;
                rsp_data_r <= 32'(i_oper_len[port]);
              end
              12'h030: begin
                rsp_err_r  <= req_r.write;
                rsp_data_r <= change_known ? i_change_time[port][31:0] : '0;
              end
              12'h034: begin
                rsp_err_r  <= req_r.write;
                rsp_data_r <= change_known ? i_change_time[port][63:32] : '0;
              end
              12'h038: begin
                rsp_err_r  <= req_r.write;
                rsp_data_r <= i_change_min[port][31:0];
              end
              12'h03C: begin
                rsp_err_r  <= req_r.write;
                rsp_data_r <= i_change_min[port][63:32];
              end
              // class maps and SDU limits feed the admitted bounds
              12'h040: begin
                rsp_data_r <= {24'd0, express_map_r[port]};
                if (req_r.write && i_port_reserved[port]) begin
                  rsp_err_r <= 1'b1;
                end else if (req_r.write) begin
                  express_map_r[port] <= req_r.wdata[7:0];
                end
              end
              12'h044: begin
                rsp_err_r  <= req_r.write;
                rsp_data_r <= sdu_drops_r[port];
              end
              12'b0000_011?_??00: begin
                rsp_data_r <= 32'(qmax_r[port][offset[4:2]]);
                if (req_r.write && (i_port_reserved[port] || (req_r.wdata[LEN_W-1:0] < QMAX_MIN))) begin
                  rsp_err_r <= 1'b1;
                end else if (req_r.write) begin
                  qmax_r[port][offset[4:2]] <= req_r.wdata[LEN_W-1:0];
                end
              end
              12'b0000_10??_??00: begin
                case (cbs_field)
                  3'd0:
                  rsp_data_r <= {
                    23'd0, cbs_enable_r[port][cbs_unit], 5'd0, cbs_class_r[port][cbs_unit]
                  };
                  3'd1: rsp_data_r <= cbs_idle_r[port][cbs_unit];
                  3'd2: rsp_data_r <= cbs_send_r[port][cbs_unit];
                  3'd3: rsp_data_r <= cbs_hi_r[port][cbs_unit];
                  3'd4: rsp_data_r <= cbs_lo_r[port][cbs_unit];
                  default: rsp_err_r <= 1'b1;
                endcase
                if (req_r.write && cbs_field <= 3'd4) begin
                  if (i_port_reserved[port]) begin
                    rsp_err_r <= 1'b1;
                  end else begin
                    case (cbs_field)
                      3'd0: begin
                        cbs_enable_r[port][cbs_unit] <= req_r.wdata[8];
                        cbs_class_r[port][cbs_unit]  <= req_r.wdata[2:0];
                      end
                      3'd1: cbs_idle_r[port][cbs_unit] <= req_r.wdata;
                      3'd2: cbs_send_r[port][cbs_unit] <= req_r.wdata;
                      3'd3: cbs_hi_r[port][cbs_unit] <= req_r.wdata;
                      default: cbs_lo_r[port][cbs_unit] <= req_r.wdata;
                    endcase
                  end
                end
              end
              12'b0001_0???_??00: begin
                rsp_err_r <= req_r.write;
                rsp_data_r <= sum_value(
                    port,
                    BANK_OPER,
                    sum_class,
                    sum_field,
                    i_closed_max,
                    i_open_min,
                    i_lead_closed,
                    i_trail_closed
                );
              end
              12'b0010_0???_??00: begin
                rsp_err_r <= req_r.write;
                rsp_data_r <= o_admin_valid[port] ? sum_value(
                    port,
                    BANK_ADMIN,
                    sum_class,
                    sum_field,
                    i_closed_max,
                    i_open_min,
                    i_lead_closed,
                    i_trail_closed
                ) : '0;
              end
              default: rsp_err_r <= 1'b1;
            endcase
          end
        end

        ACC_ENTRY_READ: begin
          if (i_mem_ready[port]) begin
            mem_req_r <= '0;
            if (!req_r.write) begin
              rsp_data_r <= entry_hi ? i_mem_rinterval[port] : 32'(i_mem_rpayload[port]);
              acc_r      <= ACC_DONE;
            end else begin
              acc_r <= ACC_ENTRY_WRITE;
            end
          end
        end

        ACC_ENTRY_WRITE: begin
          // the read data holds until the next read of the port
          if (!mem_req_r[port]) begin
            mem_req_r[port] <= 1'b1;
            mem_write_r     <= 1'b1;
          end else if (i_mem_ready[port]) begin
            mem_req_r   <= '0;
            mem_write_r <= 1'b0;
            acc_r       <= ACC_DONE;
          end
        end

        ACC_CHANGE: begin
          if (admin_len_r[port] == '0 || 32'(admin_len_r[port]) > LIST_LEN
              || admin_cycle_r[port] < MIN_INTERVAL_NS || short_found_r) begin
            rsp_err_r <= 1'b1;
            acc_r     <= ACC_DONE;
          end else if (!i_copying[port]) begin
            gate_enable_r[port] <= req_r.wdata[0];
            admin_gates_r[port] <= req_r.wdata[15:8];
            refused_r[port]     <= 1'b0;
            chg_r[port]         <= CHG_ANALYZE;
            analyze_r[port]     <= 1'b1;
            acc_r               <= ACC_DONE;
          end
        end

        default: begin
          rsp_ready_r <= 1'b1;
          acc_r       <= ACC_IDLE;
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Copies discarded above QMAX_SDU
  // --------------------------------------------------------------------------
  // Both channels of a port can discard in one cycle. The increment is
  // registered, so the count trails the dequeue by two cycles.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sdu_inc_r   <= '0;
      sdu_drops_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        sdu_inc_r[p] <= {i_sdu_drop[p][0] && i_sdu_drop[p][1], i_sdu_drop[p][0] ^ i_sdu_drop[p][1]};
        sdu_drops_r[p] <= sdu_drops_r[p] + 32'(sdu_inc_r[p]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  // The entry write carries the half that was not addressed from the read.
  logic [           9:0] merged_payload;
  logic [INTERVAL_W-1:0] merged_interval;
  logic [           9:0] read_payload_r;
  logic [INTERVAL_W-1:0] read_interval_r;

  always_ff @(posedge i_clk) begin
    if (acc_r == ACC_ENTRY_READ && i_mem_ready[port]) begin
      read_payload_r  <= i_mem_rpayload[port];
      read_interval_r <= i_mem_rinterval[port];
    end
  end

  assign merged_payload  = entry_hi ? read_payload_r : req_r.wdata[9:0];
  assign merged_interval = entry_hi ? req_r.wdata : read_interval_r;

  // --------------------------------------------------------------------------
  // Entries below the minimum interval
  // --------------------------------------------------------------------------
  // One bit per admin entry, kept as the entries are written. The banks read
  // 0 after initialization, so every entry starts short. The copy after a
  // change rewrites the admin bank with the same list, which leaves the bits
  // true. The test is registered in the decode cycle of a CONFIG_CHANGE.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      short_r <= '1;
    end else if (acc_r == ACC_ENTRY_WRITE && mem_req_r[port] && i_mem_ready[port]) begin
      short_r[port][entry_idx] <= (merged_interval < MIN_INTERVAL_NS);
    end
  end

  always_comb begin
    for (int i = 0; i < LIST_LEN; i++) begin
      short_in_list[i] = short_r[port][i] && (i < 32'(admin_len_r[port]));
    end
  end

  always_ff @(posedge i_clk) begin
    short_found_r <= |short_in_list;
  end

  assign o_cfg_rsp.ready = rsp_ready_r;
  assign o_cfg_rsp.err   = rsp_err_r;
  assign o_cfg_rsp.rdata = rsp_data_r;
  assign o_step_thresh   = thresh_r;
  assign o_gate_enable   = gate_enable_r;
  assign o_admin_gates   = admin_gates_r;
  assign o_admin_base    = admin_base_r;
  assign o_admin_cycle   = admin_cycle_r;
  assign o_admin_ext     = admin_ext_r;
  assign o_express_map   = express_map_r;
  assign o_qmax_sdu      = qmax_r;
  assign o_cbs_enable    = cbs_enable_r;
  assign o_cbs_class     = cbs_class_r;
  assign o_cbs_idle      = cbs_idle_r;
  assign o_cbs_send      = cbs_send_r;
  assign o_cbs_hi        = cbs_hi_r;
  assign o_cbs_lo        = cbs_lo_r;
  assign o_mem_req       = mem_req_r;
  assign o_mem_write     = mem_write_r;
  assign o_mem_bank      = mem_bank_r;
  assign o_mem_idx       = entry_idx;
  assign o_mem_wpayload  = merged_payload;
  assign o_mem_winterval = merged_interval;
  assign o_analyze       = analyze_r;
  assign o_commit        = commit_r;
  assign o_swap_req      = swap_req_r;
  assign o_swap_port     = swap_port_r;
  assign o_irq_swap      = irq_r;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_admin_len[p]   = admin_len_r[p][LIST_IDX_W:0];
      o_admin_valid[p] = (chg_r[p] != CHG_NONE) && (chg_r[p] != CHG_ANALYZE);
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_rsp_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_ready_r |=> !rsp_ready_r);
  a_rsp_has_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_ready_r |-> i_cfg_req.valid);
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                   i_cfg_req.valid && !rsp_ready_r |=> i_cfg_req.valid);
  a_one_mem_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(mem_req_r));
  a_ack_waited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                   i_swap_ack |-> chg_r[i_swap_ack_port] == CHG_WAIT);
  a_decode_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                    acc_r == ACC_DECODE |-> req_r.valid && i_cfg_req.valid);
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_change_assert
    a_change_in_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                        i_change_valid[p] |-> chg_r[p] == CHG_PENDING);
    a_refused_in_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                          i_refused[p] |-> chg_r[p] == CHG_PENDING);
  end
`endif

endmodule
