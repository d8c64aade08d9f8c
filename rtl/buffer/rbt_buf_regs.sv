// ============================================================================
// rbt_buf_regs.sv : buffer register window
// ============================================================================
module rbt_buf_regs
  import rbt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  cfg_req_t i_cfg_req,
    output cfg_rsp_t o_cfg_rsp,

    // settings
    output logic [NUM_CLASSES-1:0][ CELL_CNT_W-1:0] o_cell_reserved,
    output logic [NUM_CLASSES-1:0][ CELL_CNT_W-1:0] o_cell_shared_max,
    output logic [NUM_CLASSES-1:0][ NODE_CNT_W-1:0] o_node_reserved,
    output logic [NUM_CLASSES-1:0][ NODE_CNT_W-1:0] o_node_shared_max,
    output logic [  NUM_PORTS-1:0][    CLASS_W-1:0] o_be_class,
    output logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0] o_reserved_classes,
    output logic                                    o_cut_en,

    // status
    input logic [  NUM_PORTS-1:0]                 i_port_reserved,
    input logic [ CELL_CNT_W-1:0]                 i_free_cells,
    input logic [ NODE_CNT_W-1:0]                 i_free_nodes,
    input logic [NUM_CLASSES-1:0][  CELL_CNT_W:0] i_cells_used,
    input logic [NUM_CLASSES-1:0][  NODE_CNT_W:0] i_nodes_used,
    input logic [NUM_CLASSES-1:0][          31:0] i_drops,
    input logic [ NUM_QUEUES-1:0][NODE_CNT_W-1:0] i_depth,

    // read slot requests and grants of the readers
    input logic [NUM_CHANNELS-1:0] i_rd_req,
    input logic [NUM_CHANNELS-1:0] i_rd_grant,

    // copies lost to a refusal
    input logic [NUM_PORTS-1:0]              i_lost,
    input logic [NUM_PORTS-1:0][CLASS_W-1:0] i_lost_qclass
);

  localparam int unsigned SUM_W = 16;
  localparam int unsigned WAIT_W = 10;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  localparam logic [CFG_ADDR_W-1:0] A_CLASS_BASE = 16'h0000;
  localparam logic [CFG_ADDR_W-1:0] A_PORT_BASE = 16'h0100;
  localparam logic [CFG_ADDR_W-1:0] A_BUF_CTRL = 16'h0200;
  localparam logic [CFG_ADDR_W-1:0] A_FREE_CELLS = 16'h0204;
  localparam logic [CFG_ADDR_W-1:0] A_FREE_NODES = 16'h0208;
  localparam logic [CFG_ADDR_W-1:0] A_READ_WAIT_MAX = 16'h020C;
  localparam logic [CFG_ADDR_W-1:0] A_USAGE_BASE = 16'h0300;
  localparam logic [CFG_ADDR_W-1:0] A_DEPTH_BASE = 16'h0400;
  localparam logic [CFG_ADDR_W-1:0] A_QUEUE_DROPS_BASE = 16'h0500;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_EXEC,
    ST_REST,
    ST_CHECK,
    ST_COMMIT,
    ST_RESP,
    ST_GAP
  } state_e;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  logic [NUM_CLASSES-1:0][ CELL_CNT_W-1:0] cell_reserved_r;
  logic [NUM_CLASSES-1:0][ CELL_CNT_W-1:0] cell_shared_max_r;
  logic [NUM_CLASSES-1:0][ NODE_CNT_W-1:0] node_reserved_r;
  logic [NUM_CLASSES-1:0][ NODE_CNT_W-1:0] node_shared_max_r;
  logic [  NUM_PORTS-1:0][    CLASS_W-1:0] be_class_r;
  logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0] reserved_classes_r;
  logic                                    cut_en_r;
  logic [      SUM_W-1:0]                  cell_sum_r;
  logic [      SUM_W-1:0]                  node_sum_r;

  assign o_cell_reserved    = cell_reserved_r;
  assign o_cell_shared_max  = cell_shared_max_r;
  assign o_node_reserved    = node_reserved_r;
  assign o_node_shared_max  = node_shared_max_r;
  assign o_be_class         = be_class_r;
  assign o_reserved_classes = reserved_classes_r;
  assign o_cut_en           = cut_en_r;

  always_ff @(posedge i_clk) begin
    logic [SUM_W-1:0] cell_sum;
    logic [SUM_W-1:0] node_sum;
    cell_sum = '0;
    node_sum = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cell_sum = cell_sum + SUM_W'(cell_reserved_r[c]);
      node_sum = node_sum + SUM_W'(node_reserved_r[c]);
    end
    cell_sum_r <= cell_sum;
    node_sum_r <= node_sum;
  end

  // --------------------------------------------------------------------------
  // Queue drop counters
  // --------------------------------------------------------------------------
  logic [NUM_QUEUES-1:0]       queue_lost;
  logic [NUM_QUEUES-1:0][31:0] queue_drops_r;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        queue_lost[p*NUM_CLASSES+c] = i_lost[p] && (i_lost_qclass[p] == CLASS_W'(c));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_drops_r <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (queue_lost[q]) begin
          queue_drops_r[q] <= queue_drops_r[q] + 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Largest read slot wait
  // --------------------------------------------------------------------------
  // Each wait counter stays at or below the maximum, so the maximum only has
  // to step when a waiting reader stands level with it. Requests and grants
  // are registered first, which delays every count by one cycle alike.
  logic                                wait_clear;
  logic [NUM_CHANNELS-1:0]             rd_req_r;
  logic [NUM_CHANNELS-1:0]             rd_grant_r;
  logic [NUM_CHANNELS-1:0]             waiting;
  logic [NUM_CHANNELS-1:0][WAIT_W-1:0] wait_r;
  logic [      WAIT_W-1:0]             wait_max_r;
  logic                                wait_level;

  assign waiting = rd_req_r & ~rd_grant_r;

  always_comb begin
    wait_level = 1'b0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      wait_level = wait_level || (waiting[ch] && (wait_r[ch] == wait_max_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_req_r   <= '0;
      rd_grant_r <= '0;
      wait_r     <= '0;
      wait_max_r <= '0;
    end else begin
      rd_req_r   <= i_rd_req;
      rd_grant_r <= i_rd_grant;
      if (wait_clear) begin
        wait_r     <= '0;
        wait_max_r <= '0;
      end else begin
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          if (!waiting[ch]) begin
            wait_r[ch] <= '0;
          end else if (wait_r[ch] != '1) begin
            wait_r[ch] <= wait_r[ch] + 1'b1;
          end
        end
        if (wait_level && (wait_max_r != '1)) begin
          wait_max_r <= wait_max_r + 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Access
  // --------------------------------------------------------------------------
  state_e                    state_r;
  // verilator lint_off UNUSEDSIGNAL
  // The valid bit is held in state_r.
  cfg_req_t                  req_r;
  // verilator lint_on UNUSEDSIGNAL
  logic                      err_r;
  logic     [          31:0] rdata_r;
  logic                      write_ok_r;
  logic                      hit_r;
  logic                      read_only_r;
  logic                      sum_check_r;
  logic     [     SUM_W-1:0] rest_r;
  logic     [     SUM_W-1:0] sum_sel_r;
  logic     [     SUM_W-1:0] reserved_sel_r;

  logic     [CFG_ADDR_W-1:0] addr;
  logic     [           2:0] index;
  logic     [           5:0] queue;
  logic                      in_class;
  logic                      in_port;
  logic                      in_usage;
  logic                      in_depth;
  logic                      in_queue_drops;
  logic                      hit;
  logic                      read_only;
  logic                      port_locked;
  logic     [          31:0] rdata;
  logic                      over_reserve;

  assign addr = req_r.addr;
  assign index = addr[6:4];
  assign queue = addr[7:2];
  assign in_class = (addr[CFG_ADDR_W-1:7] == A_CLASS_BASE[CFG_ADDR_W-1:7]);
  assign in_port = (addr[CFG_ADDR_W-1:7] == A_PORT_BASE[CFG_ADDR_W-1:7]) && !addr[3];
  assign in_usage = (addr[CFG_ADDR_W-1:7] == A_USAGE_BASE[CFG_ADDR_W-1:7]) && (addr[3:2] != 2'd3);
  assign in_depth = (addr[CFG_ADDR_W-1:8] == A_DEPTH_BASE[CFG_ADDR_W-1:8]);
  assign in_queue_drops = (addr[CFG_ADDR_W-1:8] == A_QUEUE_DROPS_BASE[CFG_ADDR_W-1:8]);

  assign port_locked = in_port && i_port_reserved[index];
  assign over_reserve = sum_check_r
                      && (addr[3] ? (rest_r + SUM_W'(req_r.wdata[NODE_CNT_W-1:0]) > SUM_W'(NUM_NODES))
                                  : (rest_r + SUM_W'(req_r.wdata[CELL_CNT_W-1:0]) > SUM_W'(NUM_CELLS)));


  always_comb begin
    hit       = 1'b1;
    read_only = 1'b0;
    rdata     = '0;
    if (in_class) begin
      case (addr[3:2])
        2'd0:    rdata = 32'(cell_reserved_r[index]);
        2'd1:    rdata = 32'(cell_shared_max_r[index]);
        2'd2:    rdata = 32'(node_reserved_r[index]);
        default: rdata = 32'(node_shared_max_r[index]);
      endcase
    end else if (in_port) begin
      rdata = addr[2] ? 32'(reserved_classes_r[index]) : 32'(be_class_r[index]);
    end else if (addr == A_BUF_CTRL) begin
      rdata = 32'(cut_en_r);
    end else if (addr == A_FREE_CELLS) begin
      rdata     = 32'(i_free_cells);
      read_only = 1'b1;
    end else if (addr == A_FREE_NODES) begin
      rdata     = 32'(i_free_nodes);
      read_only = 1'b1;
    end else if (addr == A_READ_WAIT_MAX) begin
      rdata = 32'(wait_max_r);
    end else if (in_usage) begin
      read_only = 1'b1;
      case (addr[3:2])
        2'd0:    rdata = 32'(i_cells_used[index]);
        2'd1:    rdata = 32'(i_nodes_used[index]);
        default: rdata = i_drops[index];
      endcase
    end else if (in_depth) begin
      rdata     = 32'(i_depth[queue]);
      read_only = 1'b1;
    end else if (in_queue_drops) begin
      rdata     = queue_drops_r[queue];
      read_only = 1'b1;
    end else begin
      hit = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r            <= ST_IDLE;
      req_r              <= '0;
      err_r              <= 1'b0;
      rdata_r            <= '0;
      write_ok_r         <= 1'b0;
      hit_r              <= 1'b0;
      read_only_r        <= 1'b0;
      sum_check_r        <= 1'b0;
      rest_r             <= '0;
      sum_sel_r          <= '0;
      reserved_sel_r     <= '0;
      cell_reserved_r    <= '0;
      node_reserved_r    <= '0;
      be_class_r         <= '0;
      reserved_classes_r <= '0;
      cut_en_r           <= 1'b1;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        cell_shared_max_r[c] <= CELL_CNT_W'(NUM_CELLS);
        node_shared_max_r[c] <= NODE_CNT_W'(NUM_NODES);
      end
    end else begin
      case (state_r)
        ST_IDLE: begin
          if (i_cfg_req.valid) begin
            req_r   <= i_cfg_req;
            state_r <= ST_EXEC;
          end
        end

        // The reserved sum is checked over three cycles, the select, the
        // other classes and then the new count, one add in each.
        ST_EXEC: begin
          state_r <= ST_REST;
          rdata_r <= req_r.write ? '0 : rdata;
          hit_r <= hit;
          read_only_r <= read_only;
          sum_check_r <= in_class && !addr[2];
          sum_sel_r <= addr[3] ? node_sum_r : cell_sum_r;
          reserved_sel_r <= addr[3] ? SUM_W'(node_reserved_r[index]) : SUM_W'(cell_reserved_r[index]);
        end

        ST_REST: begin
          state_r <= ST_CHECK;
          rest_r  <= sum_sel_r - reserved_sel_r;
        end

        ST_CHECK: begin
          state_r    <= ST_COMMIT;
          err_r      <= !hit_r || (req_r.write && (read_only_r || over_reserve));
          write_ok_r <= req_r.write && hit_r && !read_only_r && !over_reserve;
        end

        // A port lock is checked in the cycle of the write, so that it cannot
        // race an admission commit.
        ST_COMMIT: begin
          state_r <= ST_RESP;
          if (write_ok_r && port_locked) begin
            err_r <= 1'b1;
          end else if (write_ok_r) begin
            if (in_class) begin
              case (addr[3:2])
                2'd0:    cell_reserved_r[index]   <= req_r.wdata[CELL_CNT_W-1:0];
                2'd1:    cell_shared_max_r[index] <= req_r.wdata[CELL_CNT_W-1:0];
                2'd2:    node_reserved_r[index]   <= req_r.wdata[NODE_CNT_W-1:0];
                default: node_shared_max_r[index] <= req_r.wdata[NODE_CNT_W-1:0];
              endcase
            end else if (in_port) begin
              if (addr[2]) begin
                reserved_classes_r[index] <= req_r.wdata[NUM_CLASSES-1:0];
              end else begin
                be_class_r[index] <= req_r.wdata[CLASS_W-1:0];
              end
            end else if (addr == A_BUF_CTRL) begin
              cut_en_r <= req_r.wdata[0];
            end
          end
        end

        // The requester drops valid in the cycle after ready.
        ST_RESP: state_r <= ST_GAP;
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  assign wait_clear = (state_r == ST_COMMIT) && write_ok_r && (addr == A_READ_WAIT_MAX);

  assign o_cfg_rsp  = '{ready: (state_r == ST_RESP) && i_rst_n, err: err_r, rdata: rdata_r};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_cell_reserve_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                         (state_r == ST_IDLE) |-> cell_sum_r <= SUM_W'(NUM_CELLS));
  a_node_reserve_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                         (state_r == ST_IDLE) |-> node_sum_r <= SUM_W'(NUM_NODES));
  int queue_lost_count;
  int lost_count;
  assign queue_lost_count = $countones(queue_lost);
  assign lost_count       = $countones(i_lost);
  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_wait_check
    a_wait_below_max :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r[ch] <= wait_max_r);
  end
  a_queue_lost_per_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_lost_count == lost_count);
`endif

endmodule
