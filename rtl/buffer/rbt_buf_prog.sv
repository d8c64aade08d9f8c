// ============================================================================
// rbt_buf_prog.sv : cut-through progress and writer decisions per port
// ============================================================================
module rbt_buf_prog
  import rbt_pkg::*;
  import rbt_buf_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // admitted event, START decision of each writer
    input  logic                      i_adm_valid,
    input  evt_kind_e                 i_adm_kind,
    input  logic      [   PORT_W-1:0] i_adm_port,
    input  drop_e                     i_adm_drop,
    output logic      [NUM_PORTS-1:0] o_dec_valid,
    output logic                      o_dec_admit,

    // cut-through start from admission
    input logic              i_cut_start,
    input logic [PORT_W-1:0] i_cut_port,
    input logic [CELL_W-1:0] i_cut_frame,

    // END verdict at the enqueue stage
    input logic                   i_enq_valid,
    input evt_kind_e              i_enq_kind,
    input logic                   i_enq_cut,
    input logic      [PORT_W-1:0] i_enq_port,
    input logic      [CELL_W-1:0] i_enq_frame,
    input drop_e                  i_enq_drop,

    // frame freed
    input logic              i_cut_clear,
    input logic [PORT_W-1:0] i_cut_clear_port,
    input logic [CELL_W-1:0] i_cut_clear_frame,

    // writer progress
    input logic [NUM_PORTS-1:0]             i_prog_line,
    input logic [NUM_PORTS-1:0][WBYTES_W:0] i_prog_bytes,
    input logic [NUM_PORTS-1:0]             i_prog_done,

    output progress_t [NUM_PORTS-1:0] o_prog,
    output logic      [NUM_PORTS-1:0] o_cut_busy,
    output logic      [NUM_PORTS-1:0] o_drop_nxt
);

  logic                      init_done_r;
  progress_t [NUM_PORTS-1:0] prog_r;
  logic                      cut_end;
  logic                      cut_end_drop;

  // --------------------------------------------------------------------------
  // Initialization
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
    end else begin
      init_done_r <= 1'b1;
    end
  end

  assign o_init_done = init_done_r;

  // --------------------------------------------------------------------------
  // Writer decisions
  // --------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_dec
    assign o_dec_valid[p] = i_adm_valid && (i_adm_kind == EVT_START) && (i_adm_port == PORT_W'(p));
  end

  assign o_dec_admit  = (i_adm_drop == DROP_NONE);

  // The readers take the END verdict of a cut-through frame at the enqueue
  // stage, because the meter color and the SDU check only join the event
  // there. No earlier stage carries every drop code.
  assign cut_end      = i_enq_valid && (i_enq_kind == EVT_END) && i_enq_cut;
  assign cut_end_drop = (i_enq_drop != DROP_NONE);

  // --------------------------------------------------------------------------
  // Cut-through progress per ingress port
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prog_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (i_cut_start && (i_cut_port == PORT_W'(p))) begin
          prog_r[p] <= '{
              active: 1'b1,
              frame: i_cut_frame,
              lines: '0,
              bytes: '0,
              done: 1'b0,
              ended: 1'b0,
              drop: 1'b0
          };
        end else begin
          if (i_prog_line[p]) begin
            prog_r[p].lines <= prog_r[p].lines + 1'b1;
            prog_r[p].bytes <= prog_r[p].bytes + LEN_W'(i_prog_bytes[p]);
          end
          if (i_prog_done[p]) begin
            prog_r[p].done <= 1'b1;
          end
          if (cut_end && (i_enq_port == PORT_W'(p)) && (i_enq_frame == prog_r[p].frame)) begin
            prog_r[p].ended <= 1'b1;
            prog_r[p].drop  <= cut_end_drop;
          end
          if (i_cut_clear && (i_cut_clear_port == PORT_W'(p))
              && (i_cut_clear_frame == prog_r[p].frame)) begin
            prog_r[p].active <= 1'b0;
          end
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_busy
    assign o_cut_busy[p] = prog_r[p].active;
  end

  assign o_prog = prog_r;

  // The drop verdict of the next cycle, for the readers to register
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_cut_start && (i_cut_port == PORT_W'(p))) begin
        o_drop_nxt[p] = 1'b0;
      end else if (cut_end && (i_enq_port == PORT_W'(p)) && (i_enq_frame == prog_r[p].frame)) begin
        o_drop_nxt[p] = cut_end_drop;
      end else begin
        o_drop_nxt[p] = prog_r[p].ended && prog_r[p].drop;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_check
    a_prog_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                    32'(prog_r[p].lines) <= MAX_FRAME_LINES);
  end
`endif

endmodule
