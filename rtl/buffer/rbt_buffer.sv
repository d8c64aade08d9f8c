// ============================================================================
// rbt_buffer.sv : shared cell buffer, queues and egress readers
// ============================================================================
module rbt_buffer
  import rbt_pkg::*;
  import rbt_buf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // receive words per port
    input  logic     [NUM_PORTS-1:0] i_wr_valid,
    output logic     [NUM_PORTS-1:0] o_wr_ready,
    input  wr_word_t [NUM_PORTS-1:0] i_wr_word,

    // admission stage, filtered event after stage 1 to admitted event
    // after stage 3
    input  logic i_adm_evt_valid,
    input  evt_t i_adm_evt,
    output logic o_adm_evt_valid,
    output evt_t o_adm_evt,

    // per-handle lookups of a START, in the cycle of its filtered event
    input logic                 i_sel_recovery,
    input logic [NUM_PORTS-1:0] i_sel_admitted,

    // enqueue stage
    input logic i_enq_evt_valid,
    input evt_t i_enq_evt,

    // descriptor read of a release, one cycle before its event
    input logic              i_rel_rd_valid,
    input logic [CELL_W-1:0] i_rel_rd_frame,

    // scheduler
    input  logic  [   NUM_PORTS-1:0][NUM_CLASSES-1:0]            i_express_map,
    input  logic  [NUM_CHANNELS-1:0]                             i_chan_idle,
    input  logic  [   NUM_PORTS-1:0][NUM_CLASSES-1:0][LEN_W-1:0] i_qmax_sdu,
    output head_t [  NUM_QUEUES-1:0]                             o_head,
    input  logic  [NUM_CHANNELS-1:0]                             i_deq_valid,
    input  logic  [NUM_CHANNELS-1:0]                             i_deq_discard,
    input  logic  [NUM_CHANNELS-1:0][    CLASS_W-1:0]            i_deq_class,
    output logic  [NUM_CHANNELS-1:0]                             o_rd_busy,
    output logic  [NUM_CHANNELS-1:0]                             o_cut_len_valid,
    output logic  [NUM_CHANNELS-1:0][      LEN_W-1:0]            o_cut_len,
    output logic  [NUM_CHANNELS-1:0]                             o_cut_started,
    output logic  [NUM_CHANNELS-1:0]                             o_cut_drop,

    // readers to the editor
    output logic     [NUM_CHANNELS-1:0] o_rd_valid,
    input  logic     [NUM_CHANNELS-1:0] i_rd_ready,
    output rd_word_t [NUM_CHANNELS-1:0] o_rd_word,

    // demotion settings for admission, locked while a port holds reservations
    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] o_reserved_classes,
    output logic [NUM_PORTS-1:0][    CLASS_W-1:0] o_be_class,
    input  logic [NUM_PORTS-1:0]                  i_port_reserved,

    output logic     o_init_done,
    input  cfg_req_t i_cfg_req,
    output cfg_rsp_t o_cfg_rsp
);

  // --------------------------------------------------------------------------
  // Interconnect
  // --------------------------------------------------------------------------
  logic       [       NUM_CLASSES-1:0][   CELL_CNT_W-1:0] cell_reserved;
  logic       [       NUM_CLASSES-1:0][   CELL_CNT_W-1:0] cell_shared_max;
  logic       [       NUM_CLASSES-1:0][   NODE_CNT_W-1:0] node_reserved;
  logic       [       NUM_CLASSES-1:0][   NODE_CNT_W-1:0] node_shared_max;
  logic       [         NUM_PORTS-1:0][      CLASS_W-1:0] be_class;
  logic       [         NUM_PORTS-1:0][  NUM_CLASSES-1:0] reserved_classes;
  logic                                                   cut_en;

  logic       [       NUM_CLASSES-1:0][     CELL_CNT_W:0] cells_used;
  logic       [       NUM_CLASSES-1:0][     NODE_CNT_W:0] nodes_used;
  logic       [       NUM_CLASSES-1:0][             31:0] drops;
  logic       [        CELL_CNT_W-1:0]                    free_cells;
  logic       [        NODE_CNT_W-1:0]                    free_nodes;
  logic       [        NUM_QUEUES-1:0][   NODE_CNT_W-1:0] depth;
  logic       [        NUM_QUEUES-1:0]                    queue_empty;
  logic       [         NUM_PORTS-1:0]                    lost;
  qclass_t                                                lost_qclass;

  logic                                                   first_avail;
  logic                                                   first_take;
  logic       [            CELL_W-1:0]                    first_cell;
  logic       [         NUM_PORTS-1:0]                    next_req;
  logic       [         NUM_PORTS-1:0][       CELL_W-1:0] next_prev;
  logic       [         NUM_PORTS-1:0]                    next_grant;
  logic       [            CELL_W-1:0]                    next_cell;
  logic                                                   splice_valid;
  logic       [            CELL_W-1:0]                    splice_first;
  logic       [            CELL_W-1:0]                    splice_tail;
  logic       [     FRAME_CELLS_W-1:0]                    splice_cells;

  logic                                                   meta_we;
  logic       [            CELL_W-1:0]                    meta_waddr;
  meta_t                                                  meta_wdata;
  logic                                                   meta_re;
  logic       [            CELL_W-1:0]                    meta_raddr;
  logic       [     $bits(meta_t)-1:0]                    meta_rdata;
  logic                                                   cut_start;
  logic       [            PORT_W-1:0]                    cut_port;

  logic                                                   desc_we;
  logic       [            CELL_W-1:0]                    desc_waddr;
  desc_word_t                                             desc_wdata;
  logic                                                   desc_re;
  logic       [            CELL_W-1:0]                    desc_raddr;
  logic       [$bits(desc_word_t)-1:0]                    desc_rdata;
  desc_word_t                                             desc_read;

  logic                                                   job_valid;
  job_t                                                   job;
  logic                                                   job_full;
  logic                                                   ref_set;
  logic       [            CELL_W-1:0]                    ref_frame;
  ref_t                                                   ref_value;
  logic                                                   drop_valid;
  free_t                                                  drop_item;
  logic       [       NUM_CLASSES-1:0][FRAME_CELLS_W-1:0] rel_enq_cells;
  logic       [       NUM_CLASSES-1:0][     COPIES_W-1:0] rel_enq_nodes;
  logic       [       NUM_CLASSES-1:0][FRAME_CELLS_W-1:0] rel_free_cells;
  logic                                                   rel_done;
  logic       [           CLASS_W-1:0]                    rel_done_class;
  logic                                                   cut_clear;
  logic       [            PORT_W-1:0]                    cut_clear_port;
  logic       [            CELL_W-1:0]                    cut_clear_frame;

  logic       [         NUM_PORTS-1:0]                    line_req;
  logic       [         NUM_PORTS-1:0]                    line_urgent;
  logic       [         NUM_PORTS-1:0]                    line_urgent_nxt;
  logic       [         NUM_PORTS-1:0][  LINE_ADDR_W-1:0] line_addr;
  logic       [         NUM_PORTS-1:0][       LINE_W-1:0] line_data;
  logic       [         NUM_PORTS-1:0]                    line_grant;
  logic       [         NUM_PORTS-1:0]                    close_req;
  logic       [         NUM_PORTS-1:0][       CELL_W-1:0] close_frame;
  chain_t     [         NUM_PORTS-1:0]                    close_chain;
  logic       [         NUM_PORTS-1:0]                    close_grant;
  logic       [         NUM_CELLS-1:0]                    written;
  logic       [         NUM_PORTS-1:0]                    prog_line;
  logic       [         NUM_PORTS-1:0][       WBYTES_W:0] prog_bytes;
  logic       [         NUM_PORTS-1:0]                    prog_done;
  progress_t  [         NUM_PORTS-1:0]                    prog;
  logic       [         NUM_PORTS-1:0]                    drop_nxt;
  logic       [         NUM_PORTS-1:0]                    dec_valid;
  logic                                                   dec_admit;
  logic       [         NUM_PORTS-1:0]                    cut_busy;

  logic       [      NUM_CHANNELS-1:0][       CELL_W-1:0] deq_frame;
  logic       [      NUM_CHANNELS-1:0][       NODE_W-1:0] deq_node;
  logic                                                   node_free;
  logic       [            NODE_W-1:0]                    node;

  logic       [      NUM_CHANNELS-1:0]                    rd_req;
  logic       [      NUM_CHANNELS-1:0]                    rd_first;
  logic       [      NUM_CHANNELS-1:0]                    rd_urgent;
  logic       [      NUM_CHANNELS-1:0]                    rd_first_nxt;
  logic       [      NUM_CHANNELS-1:0]                    rd_urgent_nxt;
  logic       [      NUM_CHANNELS-1:0][  LINE_ADDR_W-1:0] rd_addr;
  logic       [      NUM_CHANNELS-1:0]                    rd_grant;
  logic                                                   ret_valid;
  logic       [         CHANNEL_W-1:0]                    ret_chan;
  logic       [            LINE_W-1:0]                    ret_data;

  logic       [      NUM_CHANNELS-1:0]                    look_desc_req;
  logic       [      NUM_CHANNELS-1:0][       CELL_W-1:0] look_desc_frame;
  logic       [      NUM_CHANNELS-1:0]                    look_desc_grant;
  logic       [      NUM_CHANNELS-1:0]                    look_link_req;
  logic       [      NUM_CHANNELS-1:0][       CELL_W-1:0] look_link_cell;
  logic       [      NUM_CHANNELS-1:0]                    look_link_grant;
  logic       [      NUM_CHANNELS-1:0]                    done_req;
  done_t      [      NUM_CHANNELS-1:0]                    done;
  logic       [      NUM_CHANNELS-1:0]                    done_grant;
  logic       [      NUM_CHANNELS-1:0]                    chan_desc_valid;
  logic                                                   desc_written;
  logic       [      NUM_CHANNELS-1:0]                    chan_link_valid;
  logic       [      NUM_CHANNELS-1:0]                    chan_ret_valid;

  // Only the express channels decide cut-through.
  // verilator lint_off UNUSEDSIGNAL
  logic       [      NUM_CHANNELS-1:0]                    chan_idle;
  // verilator lint_on UNUSEDSIGNAL
  logic       [         NUM_PORTS-1:0]                    express_idle;

  assign chan_idle          = i_chan_idle;
  assign express_idle       = chan_idle[NUM_PORTS-1:0];

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  assign o_reserved_classes = reserved_classes;
  assign o_be_class         = be_class;

  rbt_buf_regs u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg_req         (i_cfg_req),
      .o_cfg_rsp         (o_cfg_rsp),
      .o_cell_reserved   (cell_reserved),
      .o_cell_shared_max (cell_shared_max),
      .o_node_reserved   (node_reserved),
      .o_node_shared_max (node_shared_max),
      .o_be_class        (be_class),
      .o_reserved_classes(reserved_classes),
      .o_cut_en          (cut_en),
      .i_port_reserved   (i_port_reserved),
      .i_free_cells      (free_cells),
      .i_free_nodes      (free_nodes),
      .i_cells_used      (cells_used),
      .i_nodes_used      (nodes_used),
      .i_drops           (drops),
      .i_depth           (depth),
      .i_rd_req          (rd_req),
      .i_rd_grant        (rd_grant),
      .i_lost            (lost),
      .i_lost_qclass     (lost_qclass)
  );

  // --------------------------------------------------------------------------
  // Admission stage
  // --------------------------------------------------------------------------
  rbt_buf_admit u_admit (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_evt_valid       (i_adm_evt_valid),
      .i_evt             (i_adm_evt),
      .o_evt_valid       (o_adm_evt_valid),
      .o_evt             (o_adm_evt),
      .i_sel_recovery    (i_sel_recovery),
      .i_sel_admitted    (i_sel_admitted),
      .i_cell_reserved   (cell_reserved),
      .i_cell_shared_max (cell_shared_max),
      .i_node_reserved   (node_reserved),
      .i_node_shared_max (node_shared_max),
      .i_be_class        (be_class),
      .i_reserved_classes(reserved_classes),
      .i_cut_en          (cut_en),
      .i_express_map     (i_express_map),
      .i_express_idle    (express_idle),
      .i_queue_empty     (queue_empty),
      .i_cut_busy        (cut_busy),
      .i_first_avail     (first_avail),
      .o_first_take      (first_take),
      .i_first_cell      (first_cell),
      .o_meta_we         (meta_we),
      .o_meta_addr       (meta_waddr),
      .o_meta            (meta_wdata),
      .o_cut_start       (cut_start),
      .o_cut_port        (cut_port),
      .i_rel_enq_cells   (rel_enq_cells),
      .i_rel_enq_nodes   (rel_enq_nodes),
      .i_rel_free_cells  (rel_free_cells),
      .i_rel_done        (rel_done),
      .i_rel_done_class  (rel_done_class),
      .o_cells_used      (cells_used),
      .o_nodes_used      (nodes_used),
      .o_drops           (drops),
      .o_lost            (lost),
      .o_lost_qclass     (lost_qclass)
  );

  rbt_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH($bits(meta_t))
  ) u_meta (
      .i_clk    (i_clk),
      .i_wr_en  (meta_we),
      .i_wr_addr(meta_waddr),
      .i_wr_data(meta_wdata),
      .i_rd_en  (meta_re),
      .i_rd_addr(meta_raddr),
      .o_rd_data(meta_rdata)
  );

  // --------------------------------------------------------------------------
  // Cells and port writers
  // --------------------------------------------------------------------------
  logic                    look_found;
  logic [   CHANNEL_W-1:0] look_index;
  logic                    look_grant;
  logic [      CELL_W-1:0] look_next;
  logic [NUM_CHANNELS-1:0] look_onehot;
  logic [      CELL_W-1:0] look_cell;

  rbt_buf_cells u_cells (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_first_avail (first_avail),
      .i_first_take  (first_take),
      .o_first_cell  (first_cell),
      .i_next_req    (next_req),
      .i_next_prev   (next_prev),
      .o_next_grant  (next_grant),
      .o_next_cell   (next_cell),
      .i_splice_valid(splice_valid),
      .i_splice_first(splice_first),
      .i_splice_tail (splice_tail),
      .i_splice_cells(splice_cells),
      .i_look_valid  (look_found),
      .i_look_cell   (look_cell),
      .o_look_grant  (look_grant),
      .o_look_next   (look_next),
      .o_free_cells  (free_cells)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_wr
    rbt_buf_wr u_wr (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_wr_valid       (i_wr_valid[p]),
        .o_wr_ready       (o_wr_ready[p]),
        .i_wr_word        (i_wr_word[p]),
        .i_dec_valid      (dec_valid[p]),
        .i_dec_admit      (dec_admit),
        .i_dec_cut        (o_adm_evt.cut),
        .i_dec_frame      (o_adm_evt.frame),
        .o_line_req       (line_req[p]),
        .o_line_urgent    (line_urgent[p]),
        .o_line_urgent_nxt(line_urgent_nxt[p]),
        .o_line_addr      (line_addr[p]),
        .o_line_data      (line_data[p]),
        .i_line_grant     (line_grant[p]),
        .o_next_req       (next_req[p]),
        .o_next_prev      (next_prev[p]),
        .i_next_grant     (next_grant[p]),
        .i_next_cell      (next_cell),
        .o_close_req      (close_req[p]),
        .o_close_frame    (close_frame[p]),
        .o_close_chain    (close_chain[p]),
        .i_close_grant    (close_grant[p]),
        .o_prog_line      (prog_line[p]),
        .o_prog_bytes     (prog_bytes[p]),
        .o_prog_done      (prog_done[p])
    );
  end

  // --------------------------------------------------------------------------
  // Cut-through progress and writer decisions
  // --------------------------------------------------------------------------
  rbt_buf_prog u_prog (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_init_done      (o_init_done),
      .i_adm_valid      (o_adm_evt_valid),
      .i_adm_kind       (o_adm_evt.kind),
      .i_adm_port       (o_adm_evt.port),
      .i_adm_drop       (o_adm_evt.drop),
      .o_dec_valid      (dec_valid),
      .o_dec_admit      (dec_admit),
      .i_cut_start      (cut_start),
      .i_cut_port       (cut_port),
      .i_cut_frame      (first_cell),
      .i_enq_valid      (i_enq_evt_valid),
      .i_enq_kind       (i_enq_evt.kind),
      .i_enq_cut        (i_enq_evt.cut),
      .i_enq_port       (i_enq_evt.port),
      .i_enq_frame      (i_enq_evt.frame),
      .i_enq_drop       (i_enq_evt.drop),
      .i_cut_clear      (cut_clear),
      .i_cut_clear_port (cut_clear_port),
      .i_cut_clear_frame(cut_clear_frame),
      .i_prog_line      (prog_line),
      .i_prog_bytes     (prog_bytes),
      .i_prog_done      (prog_done),
      .o_prog           (prog),
      .o_cut_busy       (cut_busy),
      .o_drop_nxt       (drop_nxt)
  );

  // --------------------------------------------------------------------------
  // Enqueue stage
  // --------------------------------------------------------------------------
  rbt_buf_enq u_enq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_evt_valid (i_enq_evt_valid),
      .i_evt       (i_enq_evt),
      .o_meta_re   (meta_re),
      .o_meta_raddr(meta_raddr),
      .i_meta      (meta_t'(meta_rdata)),
      .i_desc      (desc_read),
      .o_desc_we   (desc_we),
      .o_desc_waddr(desc_waddr),
      .o_desc_wdata(desc_wdata),
      .o_job_valid (job_valid),
      .o_job       (job),
      .o_ref_set   (ref_set),
      .o_ref_frame (ref_frame),
      .o_ref       (ref_value),
      .o_free_valid(drop_valid),
      .o_free      (drop_item),
      .o_rel_cells (rel_enq_cells),
      .o_rel_nodes (rel_enq_nodes)
  );

  // --------------------------------------------------------------------------
  // Descriptors, the release reads ahead of the readers
  // --------------------------------------------------------------------------
  logic                    dlook_found;
  logic [NUM_CHANNELS-1:0] dlook_onehot;
  logic [   CHANNEL_W-1:0] dlook_index;
  logic                    dlook_take;

  rbt_buf_arb #(
      .N(NUM_CHANNELS)
  ) u_desc_arb (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (look_desc_req),
      .i_urgent('0),
      .i_first ('0),
      .i_accept(dlook_take),
      .o_valid (dlook_found),
      .o_grant (dlook_onehot),
      .o_index (dlook_index)
  );

  rbt_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH($bits(desc_word_t)),
      .STAGE(1'b1)
  ) u_desc (
      .i_clk    (i_clk),
      .i_wr_en  (desc_we),
      .i_wr_addr(desc_waddr),
      .i_wr_data(desc_wdata),
      .i_rd_en  (desc_re),
      .i_rd_addr(desc_raddr),
      .o_rd_data(desc_rdata)
  );

  assign desc_read = desc_word_t'(desc_rdata);

  // --------------------------------------------------------------------------
  // Link lookups
  // --------------------------------------------------------------------------
  rbt_buf_arb #(
      .N(NUM_CHANNELS)
  ) u_link_arb (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (look_link_req),
      .i_urgent(rd_urgent),
      .i_first (rd_first),
      .i_accept(look_grant),
      .o_valid (look_found),
      .o_grant (look_onehot),
      .o_index (look_index)
  );

  // --------------------------------------------------------------------------
  // Lookup selects and answers
  // --------------------------------------------------------------------------
  rbt_buf_look u_look (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rel_rd_valid(i_rel_rd_valid),
      .i_rel_rd_frame(i_rel_rd_frame),
      .i_desc_frame  (look_desc_frame),
      .o_desc_take   (dlook_take),
      .i_desc_found  (dlook_found),
      .i_desc_onehot (dlook_onehot),
      .i_desc_index  (dlook_index),
      .o_desc_grant  (look_desc_grant),
      .o_desc_re     (desc_re),
      .o_desc_raddr  (desc_raddr),
      .i_written     (written),
      .o_desc_valid  (chan_desc_valid),
      .o_desc_written(desc_written),
      .i_link_cell   (look_link_cell),
      .i_link_take   (look_grant),
      .i_link_onehot (look_onehot),
      .i_link_index  (look_index),
      .o_link_grant  (look_link_grant),
      .o_look_cell   (look_cell),
      .o_link_valid  (chan_link_valid),
      .i_ret_valid   (ret_valid),
      .i_ret_chan    (ret_chan),
      .o_ret_valid   (chan_ret_valid)
  );

  // --------------------------------------------------------------------------
  // Queues
  // --------------------------------------------------------------------------
  rbt_buf_queue u_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_job_valid  (job_valid),
      .i_job        (job),
      .o_job_full   (job_full),
      .i_deq_valid  (i_deq_valid),
      .i_deq_class  (i_deq_class),
      .o_deq_frame  (deq_frame),
      .o_deq_node   (deq_node),
      .i_node_free  (node_free),
      .i_node       (node),
      .i_prog       (prog),
      .o_head       (o_head),
      .o_queue_empty(queue_empty),
      .o_depth      (depth),
      .o_free_nodes (free_nodes)
  );

  // --------------------------------------------------------------------------
  // Reference counts and release
  // --------------------------------------------------------------------------
  rbt_buf_release u_release (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_alloc          (first_take),
      .i_alloc_cell     (first_cell),
      .i_close_req      (close_req),
      .i_close_frame    (close_frame),
      .i_close_chain    (close_chain),
      .o_close_grant    (close_grant),
      .o_written        (written),
      .i_ref_set        (ref_set),
      .i_ref_frame      (ref_frame),
      .i_ref            (ref_value),
      .i_drop_valid     (drop_valid),
      .i_drop           (drop_item),
      .i_done_req       (done_req),
      .i_done           (done),
      .o_done_grant     (done_grant),
      .o_node_free      (node_free),
      .o_node           (node),
      .o_rel_done       (rel_done),
      .o_rel_done_class (rel_done_class),
      .o_splice_valid   (splice_valid),
      .o_splice_first   (splice_first),
      .o_splice_tail    (splice_tail),
      .o_splice_cells   (splice_cells),
      .o_rel_cells      (rel_free_cells),
      .o_cut_clear      (cut_clear),
      .o_cut_clear_port (cut_clear_port),
      .o_cut_clear_frame(cut_clear_frame)
  );

  // --------------------------------------------------------------------------
  // Data store
  // --------------------------------------------------------------------------
  rbt_buf_data u_data (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_req       (line_req),
      .i_wr_urgent    (line_urgent),
      .i_wr_urgent_nxt(line_urgent_nxt),
      .i_wr_addr      (line_addr),
      .i_wr_data      (line_data),
      .o_wr_grant     (line_grant),
      .i_rd_req       (rd_req),
      .i_rd_urgent    (rd_urgent),
      .i_rd_first     (rd_first),
      .i_rd_urgent_nxt(rd_urgent_nxt),
      .i_rd_first_nxt (rd_first_nxt),
      .i_rd_addr      (rd_addr),
      .o_rd_grant     (rd_grant),
      .o_ret_valid    (ret_valid),
      .o_ret_chan     (ret_chan),
      .o_ret_data     (ret_data)
  );

  // --------------------------------------------------------------------------
  // Egress readers
  // --------------------------------------------------------------------------
  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_rd
    localparam logic [PORT_W-1:0] PORT = PORT_W'(ch);

    rbt_buf_rd #(
        .FAST(is_fast_port(PORT))
    ) u_rd (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_deq_valid    (i_deq_valid[ch]),
        .i_deq_discard  (i_deq_discard[ch]),
        .i_deq_class    (i_deq_class[ch]),
        .i_deq_frame    (deq_frame[ch]),
        .i_deq_node     (deq_node[ch]),
        .o_busy         (o_rd_busy[ch]),
        .o_desc_req     (look_desc_req[ch]),
        .o_desc_frame   (look_desc_frame[ch]),
        .i_desc_grant   (look_desc_grant[ch]),
        .i_desc_valid   (chan_desc_valid[ch]),
        .i_desc         (desc_read.desc),
        .i_desc_written (desc_written),
        .o_link_req     (look_link_req[ch]),
        .o_link_cell    (look_link_cell[ch]),
        .i_link_grant   (look_link_grant[ch]),
        .i_link_valid   (chan_link_valid[ch]),
        .i_link_next    (look_next),
        .o_rd_req       (rd_req[ch]),
        .o_rd_first     (rd_first[ch]),
        .o_rd_urgent    (rd_urgent[ch]),
        .o_rd_first_nxt (rd_first_nxt[ch]),
        .o_rd_urgent_nxt(rd_urgent_nxt[ch]),
        .o_rd_addr      (rd_addr[ch]),
        .i_rd_grant     (rd_grant[ch]),
        .i_ret_valid    (chan_ret_valid[ch]),
        .i_ret_data     (ret_data),
        .i_prog         (prog),
        .i_prog_line    (prog_line),
        .i_drop_nxt     (drop_nxt),
        .i_qmax_sdu     (i_qmax_sdu[PORT]),
        .o_done_req     (done_req[ch]),
        .o_done         (done[ch]),
        .i_done_grant   (done_grant[ch]),
        .o_cut_len_valid(o_cut_len_valid[ch]),
        .o_cut_len      (o_cut_len[ch]),
        .o_cut_started  (o_cut_started[ch]),
        .o_cut_drop     (o_cut_drop[ch]),
        .o_rd_valid     (o_rd_valid[ch]),
        .i_rd_ready     (i_rd_ready[ch]),
        .o_rd_word      (o_rd_word[ch])
    );
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_valid |-> !job_full);
  a_no_wr_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> (o_wr_ready == '0));
  a_meta_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                    meta_we && meta_re |-> (meta_waddr != meta_raddr));
  // Both ports are staged, so a read sees the writes given before it. A
  // release read given with a write of its own word would miss it.
  a_release_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                    i_rel_rd_valid && desc_we |-> (desc_waddr != i_rel_rd_frame));
  a_release_read_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                    i_enq_evt_valid && (i_enq_evt.kind == EVT_RELEASE)
                                    |-> $past(
      i_rel_rd_valid
  ) && ($past(
      i_rel_rd_frame
  ) == i_enq_evt.frame));
`endif

endmodule
