// ============================================================================
// rbt_sched_sum.sv : list summaries and shared port maps
// ============================================================================
module rbt_sched_sum
  import rbt_pkg::*;
#(
    parameter bit PREEMPT_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // port settings
    input  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]              i_express_map,
    input  logic [NUM_PORTS-1:0][            1:0]              i_cbs_enable,
    input  logic [NUM_PORTS-1:0][            1:0][CLASS_W-1:0] i_cbs_class,
    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]              o_express_map,
    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]              o_shaped_map,

    // initialization
    input  logic [NUM_PORTS-1:0] i_port_init_done,
    output logic                 o_init_done,

    // list state per port
    input logic [NUM_PORTS-1:0]                                                  i_running,
    input logic [NUM_PORTS-1:0]                                                  i_admin_valid,
    input logic [NUM_PORTS-1:0]                                                  i_gate_enable,
    input logic [NUM_PORTS-1:0][INTERVAL_W-1:0]                                  i_oper_cycle,
    input logic [NUM_PORTS-1:0][INTERVAL_W-1:0]                                  i_oper_ext,
    input logic [NUM_PORTS-1:0][INTERVAL_W-1:0]                                  i_admin_cycle,
    input logic [NUM_PORTS-1:0][INTERVAL_W-1:0]                                  i_admin_ext,
    input logic [NUM_PORTS-1:0][           1:0][NUM_CLASSES-1:0][INTERVAL_W-1:0] i_closed_max,
    input logic [NUM_PORTS-1:0][           1:0][NUM_CLASSES-1:0][INTERVAL_W-1:0] i_open_min,
    input logic [NUM_PORTS-1:0][           1:0][NUM_CLASSES-1:0][INTERVAL_W-1:0] i_lead_closed,
    input logic [NUM_PORTS-1:0][           1:0][NUM_CLASSES-1:0][INTERVAL_W-1:0] i_trail_closed,

    // summary read for admission
    input  logic                        i_sum_req,
    input  logic      [     PORT_W-1:0] i_sum_port,
    input  bank_e                       i_sum_bank,
    output list_sum_t [NUM_CLASSES-1:0] o_sum
);

  list_sum_t [NUM_CLASSES-1:0] sum_r;

  // --------------------------------------------------------------------------
  // Shared port settings
  // --------------------------------------------------------------------------
  // Without preemption every class is express.
  if (PREEMPT_EN) begin : g_express
    assign o_express_map = i_express_map;
  end else begin : g_no_express
    assign o_express_map = '1;

    // verilator lint_off UNUSEDSIGNAL
    logic unused_express;
    assign unused_express = ^i_express_map;
    // verilator lint_on UNUSEDSIGNAL
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_shaped_map[p] = '0;
      for (int s = 0; s < 2; s++) begin
        if (i_cbs_enable[p][s]) begin
          o_shaped_map[p][i_cbs_class[p][s]] = 1'b1;
        end
      end
    end
  end

  assign o_init_done = &i_port_init_done;

  // --------------------------------------------------------------------------
  // List summaries for admission
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r <= '0;
    end else if (i_sum_req) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (i_sum_bank == BANK_OPER) begin
          sum_r[c].valid      <= i_running[i_sum_port];
          sum_r[c].cycle_time <= i_oper_cycle[i_sum_port];
          sum_r[c].cycle_ext  <= i_oper_ext[i_sum_port];
        end else begin
          sum_r[c].valid      <= i_admin_valid[i_sum_port];
          sum_r[c].cycle_time <= i_admin_cycle[i_sum_port];
          sum_r[c].cycle_ext  <= i_admin_ext[i_sum_port];
        end
        sum_r[c].gated        <= i_gate_enable[i_sum_port];
        sum_r[c].closed_max   <= i_closed_max[i_sum_port][i_sum_bank][c];
        sum_r[c].open_min     <= i_open_min[i_sum_port][i_sum_bank][c];
        sum_r[c].lead_closed  <= i_lead_closed[i_sum_port][i_sum_bank][c];
        sum_r[c].trail_closed <= i_trail_closed[i_sum_port][i_sum_bank][c];
      end
    end
  end

  assign o_sum = sum_r;

endmodule
