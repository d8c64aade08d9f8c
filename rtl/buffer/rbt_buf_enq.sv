// ============================================================================
// rbt_buf_enq.sv : enqueue stage after replication and elimination
// ============================================================================
module rbt_buf_enq
  import rbt_pkg::*;
  import rbt_buf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_evt_valid,
    input evt_t i_evt,

    // admission result of the frame
    output logic               o_meta_re,
    output logic  [CELL_W-1:0] o_meta_raddr,
    input  meta_t              i_meta,

    // descriptor RAM, read by a release one cycle ahead
    input  desc_word_t              i_desc,
    output logic                    o_desc_we,
    output logic       [CELL_W-1:0] o_desc_waddr,
    output desc_word_t              o_desc_wdata,

    // queue jobs, reference counts and releases
    output logic                                       o_job_valid,
    output job_t                                       o_job,
    output logic                                       o_ref_set,
    output logic  [     CELL_W-1:0]                    o_ref_frame,
    output ref_t                                       o_ref,
    output logic                                       o_free_valid,
    output free_t                                      o_free,
    output logic  [NUM_CLASSES-1:0][FRAME_CELLS_W-1:0] o_rel_cells,
    output logic  [NUM_CLASSES-1:0][     COPIES_W-1:0] o_rel_nodes
);

  // --------------------------------------------------------------------------
  // Stage 0: read the admission result
  // --------------------------------------------------------------------------
  // The address comes straight from the register at the end of the event
  // pipeline. Admission writes the result at least one cycle before its event
  // leaves, so the read never meets the write of its own frame. A frame
  // refused at START has no cell, and its events read nothing. The
  // descriptor of a release was asked for one cycle earlier.
  assign o_meta_re    = i_evt_valid && (i_evt.kind != EVT_RELEASE)
                      && (i_evt.drop != DROP_FILTER) && (i_evt.drop != DROP_NOROOM);
  assign o_meta_raddr = i_evt.frame;

  // --------------------------------------------------------------------------
  // Stage 1: act
  // --------------------------------------------------------------------------
  // The identification fields of the event are not used past stage 0.
  logic v1_r;
  // verilator lint_off UNUSEDSIGNAL
  evt_t e1_r;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v1_r <= 1'b0;
    end else begin
      v1_r <= i_evt_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    e1_r <= i_evt;
  end

  logic                           is_start;
  logic                           is_end;
  logic                           is_release;
  logic                           admitted;
  logic                           cut_start;
  logic                           cut_end;
  logic                           end_drop;
  logic                           end_good;
  logic       [FRAME_CELLS_W-1:0] actual;
  desc_t                          desc_new;
  desc_word_t                     word_new;
  logic       [    NUM_PORTS-1:0] copy_mask;
  qclass_t                        copy_qclass;

  assign is_start   = v1_r && (e1_r.kind == EVT_START);
  assign is_end     = v1_r && (e1_r.kind == EVT_END);
  assign is_release = v1_r && (e1_r.kind == EVT_RELEASE);

  // Only drops decided at START leave a frame without cells.
  assign admitted   = (e1_r.drop != DROP_FILTER) && (e1_r.drop != DROP_NOROOM);
  assign cut_start  = is_start && e1_r.cut && (e1_r.drop == DROP_NONE);
  assign cut_end    = is_end && admitted && e1_r.cut;
  assign end_drop   = is_end && admitted && !e1_r.cut && (e1_r.drop != DROP_NONE);
  assign end_good   = is_end && !e1_r.cut && (e1_r.drop == DROP_NONE);
  assign actual     = cells_of(e1_r.length);

  always_comb begin
    desc_new           = '0;
    desc_new.length    = cut_start ? '0 : e1_r.length;
    desc_new.mask      = e1_r.mask;
    desc_new.demote    = i_meta.demote;
    desc_new.tclass    = e1_r.tclass;
    desc_new.vid       = e1_r.vid;
    desc_new.pcp       = e1_r.pcp;
    desc_new.dei       = e1_r.dei;
    desc_new.seq_valid = e1_r.seq_valid;
    desc_new.seq       = e1_r.seq;
    desc_new.cut       = e1_r.cut;
    desc_new.abort     = cut_end && (e1_r.drop != DROP_NONE);
    desc_new.port      = e1_r.port;
    desc_new.hit       = e1_r.hit;
    desc_new.handle    = e1_r.handle;
    word_new           = '{desc: desc_new, qclass: i_meta.qclass, charge: i_meta.charge};
  end

  assign o_desc_we    = cut_start || cut_end || end_good;
  assign o_desc_waddr = e1_r.frame;
  assign o_desc_wdata = word_new;

  // copies to queue
  assign copy_mask   = is_release ? i_desc.desc.mask : e1_r.mask;
  assign copy_qclass = is_release ? i_desc.qclass : i_meta.qclass;

  assign o_job_valid = cut_start || (end_good && !e1_r.held) || is_release;
  always_comb begin
    o_job.frame     = e1_r.frame;
    o_job.mask      = copy_mask;
    o_job.qclass    = copy_qclass;
    o_job.length    = is_release ? i_desc.desc.length : (cut_start ? '0 : e1_r.length);
    o_job.vid       = is_release ? i_desc.desc.vid : e1_r.vid;
    o_job.seq_valid = is_release ? i_desc.desc.seq_valid : e1_r.seq_valid;
    o_job.cut       = cut_start;
    o_job.port      = is_release ? i_desc.desc.port : e1_r.port;
  end

  // reference count, one per copy
  assign o_ref_set   = o_job_valid;
  assign o_ref_frame = e1_r.frame;
  always_comb begin
    o_ref.count = count_ports(copy_mask);
    o_ref.info.charge = is_release ? i_desc.charge : i_meta.charge;
    o_ref.info.cells = cut_start ?
        FRAME_CELLS_W'(MAX_FRAME_CELLS) : (is_release ? cells_of(i_desc.desc.length) : actual);
    o_ref.info.cut = cut_start;
    o_ref.info.port = is_release ? i_desc.desc.port : e1_r.port;
  end

  // frame dropped at its END keeps the full hold until its cells are back
  assign o_free_valid = end_drop;
  assign o_free = '{
          frame: e1_r.frame,
          info: '{
              charge: i_meta.charge,
              cells: FRAME_CELLS_W'(MAX_FRAME_CELLS),
              cut: 1'b0,
              port: e1_r.port
          }
      };

  // hold falls back to the cells used; nodes of a dropped frame come back
  always_comb begin
    o_rel_cells = '0;
    o_rel_nodes = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (end_good && i_meta.charge[c]) begin
        o_rel_cells[c] = FRAME_CELLS_W'(MAX_FRAME_CELLS) - actual;
      end
      if (end_drop) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          o_rel_nodes[c] = o_rel_nodes[c]
                         + COPIES_W'(e1_r.mask[p] && (i_meta.qclass[p] == CLASS_W'(c)));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_length_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                    end_good |-> (actual != '0) && (32'(actual) <= MAX_FRAME_CELLS));
  a_release_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_release |-> !i_desc.desc.cut);
  a_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_valid |-> (copy_mask != '0));
`endif

endmodule
