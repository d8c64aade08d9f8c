// ============================================================================
// rbt_ingress_regs.sv : ingress register window and receive counters
// ============================================================================
module rbt_ingress_regs
  import rbt_pkg::*;
  import rbt_ingress_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    input  cfg_req_t i_cfg_req,
    output cfg_rsp_t o_cfg_rsp,
    output logic     o_irq_table,

    // port settings
    output logic [NUM_PORTS-1:0][      VID_W-1:0]              o_default_vid,
    output logic [NUM_PORTS-1:0][      PCP_W-1:0]              o_default_pcp,
    output logic [NUM_PORTS-1:0][  NUM_PORTS-1:0]              o_default_mask,
    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][CLASS_W-1:0] o_pcp_map,

    // frame ends for the receive counters
    input logic    [NUM_PORTS-1:0] i_end_valid,
    input rx_end_t [NUM_PORTS-1:0] i_end,

    // stream table commands
    output logic                            o_cmd_valid,
    input  logic                            i_cmd_ready,
    output table_cmd_e                      o_cmd,
    output stream_key_t                     o_cmd_key,
    output stream_info_t                    o_cmd_info,
    input  logic                            i_cmd_done,
    input  logic                            i_cmd_err,
    input  table_result_e                   i_cmd_result,
    input  stream_info_t                    i_cmd_info,
    input  logic                            i_copying,
    input  logic          [KEY_COUNT_W-1:0] i_count_active,
    input  logic          [KEY_COUNT_W-1:0] i_count_shadow
);

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  localparam logic [CFG_ADDR_W-1:0] TABLE_BASE = 16'h1000;
  localparam int unsigned PORT_SPAN_W = 6;  // 0x40 bytes per port
  localparam int unsigned COUNT_W = 32;

  typedef enum logic [3:0] {
    REG_PORT_CFG     = 4'h0,
    REG_PCP_MAP      = 4'h1,
    REG_RX_FRAMES_LO = 4'h2,
    REG_RX_FRAMES_HI = 4'h3,
    REG_RX_OCTETS_LO = 4'h4,
    REG_RX_OCTETS_HI = 4'h5,
    REG_RX_ERR_FCS   = 4'h6,
    REG_RX_ERR_RUNT  = 4'h7,
    REG_RX_ERR_OVER  = 4'h8,
    REG_RX_ERR_KEEP  = 4'h9
  } port_reg_e;

  typedef enum logic [2:0] {
    REG_KEY_LO     = 3'h0,
    REG_KEY_HI     = 3'h1,
    REG_ENTRY      = 3'h2,
    REG_CMD        = 3'h3,
    REG_CMD_STATUS = 3'h4,
    REG_COUNT      = 3'h5
  } table_reg_e;

  localparam logic [31:0] PORT_CFG_RESET = 32'h00FF_0001;
  localparam logic [31:0] PCP_MAP_RESET = 32'h00FA_C688;

  typedef enum logic [1:0] {
    CFG_IDLE,
    CFG_CMD,
    CFG_WAIT
  } cfg_state_e;

  // --------------------------------------------------------------------------
  // Receive counters
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][COUNT_W-1:0] frames_lo_r;
  logic [NUM_PORTS-1:0][COUNT_W-1:0] frames_hi_r;
  logic [NUM_PORTS-1:0]              frames_carry_r;
  logic [NUM_PORTS-1:0][COUNT_W-1:0] octets_lo_r;
  logic [NUM_PORTS-1:0][COUNT_W-1:0] octets_hi_r;
  logic [NUM_PORTS-1:0]              octets_carry_r;
  logic [NUM_PORTS-1:0][COUNT_W-1:0] err_fcs_r;
  logic [NUM_PORTS-1:0][COUNT_W-1:0] err_runt_r;
  logic [NUM_PORTS-1:0][COUNT_W-1:0] err_over_r;
  logic [NUM_PORTS-1:0][COUNT_W-1:0] err_keep_r;

  // The high halves take the carry one cycle later to keep each add to 32 bits.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frames_lo_r    <= '0;
      frames_hi_r    <= '0;
      frames_carry_r <= '0;
      octets_lo_r    <= '0;
      octets_hi_r    <= '0;
      octets_carry_r <= '0;
      err_fcs_r      <= '0;
      err_runt_r     <= '0;
      err_over_r     <= '0;
      err_keep_r     <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        frames_carry_r[p] <= 1'b0;
        octets_carry_r[p] <= 1'b0;
        if (frames_carry_r[p]) begin
          frames_hi_r[p] <= frames_hi_r[p] + 1'b1;
        end
        if (octets_carry_r[p]) begin
          octets_hi_r[p] <= octets_hi_r[p] + 1'b1;
        end
        if (i_end_valid[p]) begin
          unique case (i_end[p].err)
            RX_OK: begin
              {frames_carry_r[p], frames_lo_r[p]} <= {1'b0, frames_lo_r[p]} + 33'd1;
              {octets_carry_r[p], octets_lo_r[p]} <= {1'b0, octets_lo_r[p]} +
                                                     (COUNT_W + 1)'(i_end[p].rx_length);
            end
            RX_FCS:  err_fcs_r[p] <= err_fcs_r[p] + 1'b1;
            RX_RUNT: err_runt_r[p] <= err_runt_r[p] + 1'b1;
            RX_OVER: err_over_r[p] <= err_over_r[p] + 1'b1;
            RX_KEEP: err_keep_r[p] <= err_keep_r[p] + 1'b1;
            default: begin
            end
          endcase
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------
  cfg_state_e                          state_r;
  cfg_rsp_t                            rsp_r;
  logic                                serve;
  logic                                in_ports;
  logic                                in_table;
  logic          [   PORT_W-1:0]       port;
  port_reg_e                           port_reg;
  table_reg_e                          table_reg;
  logic                                carry_wait;
  logic                                mapped;
  logic                                read_only;
  logic          [         31:0]       rdata;
  logic                                cmd_ok;

  logic          [NUM_PORTS-1:0][31:0] port_cfg_r;
  logic          [NUM_PORTS-1:0][31:0] pcp_map_r;
  logic          [         31:0]       key_lo_r;
  logic          [         31:0]       key_hi_r;
  logic          [         31:0]       entry_r;
  table_result_e                       last_result_r;
  logic          [         31:0]       latch_r;
  logic          [     PORT_W:0]       latch_tag_r;  // port and octets flag
  logic                                latch_valid_r;
  logic                                cmd_valid_r;

  assign serve      = i_cfg_req.valid && i_init_done && !rsp_r.ready && (state_r == CFG_IDLE);
  assign in_ports   = (i_cfg_req.addr[CFG_ADDR_W-1:PORT_W+PORT_SPAN_W] == '0);
  assign in_table   = (i_cfg_req.addr[CFG_ADDR_W-1:5] == TABLE_BASE[CFG_ADDR_W-1:5]);
  assign port       = i_cfg_req.addr[PORT_W+PORT_SPAN_W-1:PORT_SPAN_W];
  assign port_reg   = port_reg_e'(i_cfg_req.addr[PORT_SPAN_W-1:2]);
  assign table_reg  = table_reg_e'(i_cfg_req.addr[4:2]);
  assign cmd_ok     = (i_cfg_req.wdata >= 32'(CMD_INSERT)) && (i_cfg_req.wdata <= 32'(CMD_FLIP));

  // A counter read waits out a carry in flight so both halves agree.
  assign carry_wait = in_ports && (frames_carry_r[port] || octets_carry_r[port]);

  always_comb begin
    mapped    = 1'b0;
    read_only = 1'b1;
    rdata     = '0;
    if (in_ports) begin
      mapped = 1'b1;
      unique case (port_reg)
        REG_PORT_CFG: begin
          rdata     = port_cfg_r[port];
          read_only = 1'b0;
        end
        REG_PCP_MAP: begin
          rdata     = pcp_map_r[port];
          read_only = 1'b0;
        end
        REG_RX_FRAMES_LO: rdata = frames_lo_r[port];
        REG_RX_FRAMES_HI: begin
          rdata = (latch_valid_r && (latch_tag_r == {1'b0, port})) ? latch_r : frames_hi_r[port];
        end
        REG_RX_OCTETS_LO: rdata = octets_lo_r[port];
        REG_RX_OCTETS_HI: begin
          rdata = (latch_valid_r && (latch_tag_r == {1'b1, port})) ? latch_r : octets_hi_r[port];
        end
        REG_RX_ERR_FCS: rdata = err_fcs_r[port];
        REG_RX_ERR_RUNT: rdata = err_runt_r[port];
        REG_RX_ERR_OVER: rdata = err_over_r[port];
        REG_RX_ERR_KEEP: rdata = err_keep_r[port];
        default: mapped = 1'b0;
      endcase
    end else if (in_table) begin
      mapped = 1'b1;
      unique case (table_reg)
        REG_KEY_LO: begin
          rdata     = key_lo_r;
          read_only = 1'b0;
        end
        REG_KEY_HI: begin
          rdata     = key_hi_r;
          read_only = 1'b0;
        end
        REG_ENTRY: begin
          rdata     = entry_r;
          read_only = 1'b0;
        end
        REG_CMD: read_only = 1'b0;
        REG_CMD_STATUS: rdata = {24'h0, last_result_r, 3'h0, i_copying};
        REG_COUNT: rdata = {5'h0, i_count_shadow, 5'h0, i_count_active};
        default: mapped = 1'b0;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Access sequence
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= CFG_IDLE;
      rsp_r         <= '0;
      cmd_valid_r   <= 1'b0;
      port_cfg_r    <= {NUM_PORTS{PORT_CFG_RESET}};
      pcp_map_r     <= {NUM_PORTS{PCP_MAP_RESET}};
      key_lo_r      <= '0;
      key_hi_r      <= '0;
      entry_r       <= '0;
      last_result_r <= RESULT_OK;
      latch_r       <= '0;
      latch_tag_r   <= '0;
      latch_valid_r <= 1'b0;
    end else begin
      rsp_r <= '0;
      unique case (state_r)
        CFG_IDLE: begin
          if (serve && !carry_wait) begin
            rsp_r.ready <= 1'b1;
            rsp_r.rdata <= i_cfg_req.write ? '0 : rdata;
            if (!mapped || (i_cfg_req.write && read_only)) begin
              rsp_r.err <= 1'b1;
            end else if (i_cfg_req.write) begin
              if (in_ports) begin
                if (port_reg == REG_PORT_CFG) begin
                  port_cfg_r[port] <= i_cfg_req.wdata & 32'h00FF_7FFF;
                end else begin
                  pcp_map_r[port] <= i_cfg_req.wdata & 32'h00FF_FFFF;
                end
              end else begin
                unique case (table_reg)
                  REG_KEY_LO: key_lo_r <= i_cfg_req.wdata;
                  REG_KEY_HI: key_hi_r <= i_cfg_req.wdata & 32'h8FFF_FFFF;
                  REG_ENTRY:  entry_r <= i_cfg_req.wdata & 32'h00FF_03FF;
                  default: begin
                    // CMD answers when the table finishes
                    if (cmd_ok) begin
                      rsp_r.ready <= 1'b0;
                      cmd_valid_r <= 1'b1;
                      state_r     <= CFG_CMD;
                    end else begin
                      rsp_r.err <= 1'b1;
                    end
                  end
                endcase
              end
            end else if (in_ports && (port_reg == REG_RX_FRAMES_LO)) begin
              latch_r       <= frames_hi_r[port];
              latch_tag_r   <= {1'b0, port};
              latch_valid_r <= 1'b1;
            end else if (in_ports && (port_reg == REG_RX_OCTETS_LO)) begin
              latch_r       <= octets_hi_r[port];
              latch_tag_r   <= {1'b1, port};
              latch_valid_r <= 1'b1;
            end
          end
        end

        CFG_CMD: begin
          if (i_cmd_ready) begin
            cmd_valid_r <= 1'b0;
            state_r     <= CFG_WAIT;
          end
        end

        CFG_WAIT: begin
          if (i_cmd_done) begin
            state_r       <= CFG_IDLE;
            rsp_r.ready   <= 1'b1;
            rsp_r.err     <= i_cmd_err;
            last_result_r <= i_cmd_result;
            if ((o_cmd == CMD_READ_SHADOW || o_cmd == CMD_READ_ACTIVE) &&
                (i_cmd_result == RESULT_OK)) begin
              entry_r <= {8'h0, i_cmd_info.mask, 6'h0, i_cmd_info.handle};
            end
          end
        end

        default: state_r <= CFG_IDLE;
      endcase
    end
  end

  // Command operands come from the registers, held while the command runs
  table_cmd_e cmd_code_r;

  always_ff @(posedge i_clk) begin
    if (serve && i_cfg_req.write && in_table && (table_reg == REG_CMD)) begin
      cmd_code_r <= table_cmd_e'(i_cfg_req.wdata[2:0]);
    end
  end

  assign o_cmd_valid       = cmd_valid_r;
  assign o_cmd             = cmd_code_r;
  assign o_cmd_key.kind    = key_kind_e'(key_hi_r[31]);
  assign o_cmd_key.mac     = {key_hi_r[15:0], key_lo_r};
  assign o_cmd_key.vid     = key_hi_r[27:16];
  assign o_cmd_info.handle = entry_r[HANDLE_W-1:0];
  assign o_cmd_info.mask   = entry_r[23:16];

  assign o_cfg_rsp         = rsp_r;
  assign o_irq_table       = i_cmd_done;

  // --------------------------------------------------------------------------
  // Port settings
  // --------------------------------------------------------------------------
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_default_vid[p]  = port_cfg_r[p][VID_W-1:0];
      o_default_pcp[p]  = port_cfg_r[p][14:12];
      o_default_mask[p] = port_cfg_r[p][23:16];
      for (int n = 0; n < NUM_CLASSES; n++) begin
        o_pcp_map[p][n] = pcp_map_r[p][CLASS_W*n+:CLASS_W];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_ready_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg_rsp.ready |=> !o_cfg_rsp.ready);
  a_ready_has_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg_rsp.ready |-> i_cfg_req.valid);
  a_cmd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_valid && !i_cmd_ready |=> o_cmd_valid && $stable(
      o_cmd
  ));
  a_done_awaited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_done |-> state_r == CFG_WAIT);
  a_no_answer_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |-> !o_cfg_rsp.ready);
`endif

endmodule
