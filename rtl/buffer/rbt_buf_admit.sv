// ============================================================================
// rbt_buf_admit.sv : buffer admission, demotion and class usage
// ============================================================================
module rbt_buf_admit
  import rbt_pkg::*;
  import rbt_buf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // filtered event after stage 1, admitted event after stage 3
    input  logic i_evt_valid,
    input  evt_t i_evt,
    output logic o_evt_valid,
    output evt_t o_evt,

    // handle lookups of the START, answered in the cycle of i_evt
    input logic                 i_sel_recovery,
    input logic [NUM_PORTS-1:0] i_sel_admitted,

    // settings
    input logic [NUM_CLASSES-1:0][ CELL_CNT_W-1:0] i_cell_reserved,
    input logic [NUM_CLASSES-1:0][ CELL_CNT_W-1:0] i_cell_shared_max,
    input logic [NUM_CLASSES-1:0][ NODE_CNT_W-1:0] i_node_reserved,
    input logic [NUM_CLASSES-1:0][ NODE_CNT_W-1:0] i_node_shared_max,
    input logic [  NUM_PORTS-1:0][    CLASS_W-1:0] i_be_class,
    input logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0] i_reserved_classes,
    input logic                                    i_cut_en,

    // cut-through conditions
    input logic [ NUM_PORTS-1:0][NUM_CLASSES-1:0] i_express_map,
    input logic [ NUM_PORTS-1:0]                  i_express_idle,
    input logic [NUM_QUEUES-1:0]                  i_queue_empty,
    input logic [ NUM_PORTS-1:0]                  i_cut_busy,

    // first cell
    input  logic              i_first_avail,
    output logic              o_first_take,
    input  logic [CELL_W-1:0] i_first_cell,

    // per-frame result and cut-through start
    output logic               o_meta_we,
    output logic  [CELL_W-1:0] o_meta_addr,
    output meta_t              o_meta,
    output logic               o_cut_start,
    output logic  [PORT_W-1:0] o_cut_port,

    // releases
    input logic [NUM_CLASSES-1:0][FRAME_CELLS_W-1:0] i_rel_enq_cells,
    input logic [NUM_CLASSES-1:0][     COPIES_W-1:0] i_rel_enq_nodes,
    input logic [NUM_CLASSES-1:0][FRAME_CELLS_W-1:0] i_rel_free_cells,
    input logic                                      i_rel_done,
    input logic [    CLASS_W-1:0]                    i_rel_done_class,

    // usage
    output logic [NUM_CLASSES-1:0][CELL_CNT_W:0] o_cells_used,
    output logic [NUM_CLASSES-1:0][NODE_CNT_W:0] o_nodes_used,
    output logic [NUM_CLASSES-1:0][        31:0] o_drops,

    // copies lost to a refusal, one cycle after the decision
    output logic    [NUM_PORTS-1:0] o_lost,
    output qclass_t                 o_lost_qclass
);

  localparam int unsigned CU_W = CELL_CNT_W + 1;  // class cell usage
  localparam int unsigned NU_W = NODE_CNT_W + 1;  // class node usage
  localparam int unsigned SUM_W = 16;
  localparam int unsigned HIST = 6;  // cycles before a charge shows in the decision

  // --------------------------------------------------------------------------
  // Stage 2: demotion and queue classes
  // --------------------------------------------------------------------------
  logic                 v2_r;
  evt_t                 e2_r;
  logic                 recovery2_r;
  logic [NUM_PORTS-1:0] admitted2_r;
  logic                 recovery2;
  logic [NUM_PORTS-1:0] admitted2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v2_r <= 1'b0;
    end else begin
      v2_r <= i_evt_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    e2_r        <= i_evt;
    recovery2_r <= i_sel_recovery;
    admitted2_r <= i_sel_admitted;
  end

  assign recovery2 = recovery2_r && e2_r.hit;
  assign admitted2 = e2_r.hit ? admitted2_r : '0;

  logic    [  NUM_PORTS-1:0]               demote2;
  qclass_t                                 qclass2;
  logic    [NUM_CLASSES-1:0][COPIES_W-1:0] copies2;
  logic    [      SUM_W-1:0]               cells2;
  logic    [NUM_CLASSES-1:0]               copies_any2;
  logic    [      SUM_W-1:0]               nodes2;
  logic    [  NUM_PORTS-1:0]               cut_ok2;
  logic    [NUM_CLASSES-1:0]               at_or_below2;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      at_or_below2[c] = (CLASS_W'(c) <= e2_r.tclass);
    end

    // A copy in or above a reserved class without an admission is demoted.
    for (int p = 0; p < NUM_PORTS; p++) begin
      demote2[p] = ((i_reserved_classes[p] & at_or_below2) != '0) && !admitted2[p];
      qclass2[p] = demote2[p] ? i_be_class[p] : e2_r.tclass;
      cut_ok2[p] = i_express_map[p][qclass2[p]]
                 && i_queue_empty[{PORT_W'(p), qclass2[p]}]
                 && i_express_idle[p]
                 && (is_fast_port(e2_r.port) || !is_fast_port(PORT_W'(p)));
    end

    // charges of the frame if admitted, taken off the room of later frames
    copies_any2 = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      copies2[c] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        copies2[c] = copies2[c] + COPIES_W'(e2_r.mask[p] && (qclass2[p] == CLASS_W'(c)));
        if (e2_r.mask[p] && (qclass2[p] == CLASS_W'(c))) begin
          copies_any2[c] = 1'b1;
        end
      end
    end

    // a whole frame for every class with copies
    cells2 = SUM_W'(MAX_FRAME_CELLS) * SUM_W'($countones(copies_any2));

    // Every copy lands in exactly one class, so the node total is the copy
    // count of the mask and need not wait for the queue classes.
    nodes2 = SUM_W'(count_ports(e2_r.mask));
  end

  logic                                    v3_r;
  evt_t                                    e3_r;
  logic                                    recovery3_r;
  logic    [  NUM_PORTS-1:0]               demote3_r;
  qclass_t                                 qclass3_r;
  logic    [NUM_CLASSES-1:0][COPIES_W-1:0] copies3_r;
  logic    [      SUM_W-1:0]               cells3_r;
  logic    [      SUM_W-1:0]               nodes3_r;
  logic    [  NUM_PORTS-1:0]               cut_ok3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v3_r <= 1'b0;
    end else begin
      v3_r <= v2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    e3_r        <= e2_r;
    recovery3_r <= recovery2;
    demote3_r   <= demote2;
    qclass3_r   <= qclass2;
    copies3_r   <= copies2;
    cells3_r    <= cells2;
    nodes3_r    <= nodes2;
    cut_ok3_r   <= cut_ok2;
  end

  // --------------------------------------------------------------------------
  // Room per class, four cycles behind the usage counters
  // --------------------------------------------------------------------------
  logic [NUM_CLASSES-1:0][ CU_W-1:0] cells_used_r;
  logic [NUM_CLASSES-1:0][ NU_W-1:0] nodes_used_r;

  logic [NUM_CLASSES-1:0][ CU_W-1:0] cell_own_r;
  logic [NUM_CLASSES-1:0][ CU_W-1:0] cell_over_r;
  logic [NUM_CLASSES-1:0][ NU_W-1:0] node_own_r;
  logic [NUM_CLASSES-1:0][ NU_W-1:0] node_over_r;
  logic [NUM_CLASSES-1:0][ CU_W-1:0] cell_own2_r;
  logic [NUM_CLASSES-1:0][ NU_W-1:0] node_own2_r;
  logic [NUM_CLASSES-1:0][ CU_W-1:0] cell_left_r;
  logic [NUM_CLASSES-1:0][ NU_W-1:0] node_left_r;
  logic [      SUM_W-1:0]            cell_shared_used_r;
  logic [      SUM_W-1:0]            node_shared_used_r;
  logic [      SUM_W-1:0]            cell_reserved_sum_r;
  logic [      SUM_W-1:0]            node_reserved_sum_r;
  logic [NUM_CLASSES-1:0][SUM_W-1:0] cell_room_r;
  logic [NUM_CLASSES-1:0][SUM_W-1:0] node_room_r;

  // own reserved room and use beyond it
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (cells_used_r[c] < CU_W'(i_cell_reserved[c])) begin
        cell_own_r[c]  <= CU_W'(i_cell_reserved[c]) - cells_used_r[c];
        cell_over_r[c] <= '0;
      end else begin
        cell_own_r[c]  <= '0;
        cell_over_r[c] <= cells_used_r[c] - CU_W'(i_cell_reserved[c]);
      end
      if (nodes_used_r[c] < NU_W'(i_node_reserved[c])) begin
        node_own_r[c]  <= NU_W'(i_node_reserved[c]) - nodes_used_r[c];
        node_over_r[c] <= '0;
      end else begin
        node_own_r[c]  <= '0;
        node_over_r[c] <= nodes_used_r[c] - NU_W'(i_node_reserved[c]);
      end
    end
  end

  // shared pool use and each class limit
  always_ff @(posedge i_clk) begin
    logic [SUM_W-1:0] cell_sum;
    logic [SUM_W-1:0] node_sum;
    logic [SUM_W-1:0] cell_res_sum;
    logic [SUM_W-1:0] node_res_sum;
    cell_sum     = '0;
    node_sum     = '0;
    cell_res_sum = '0;
    node_res_sum = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cell_sum     = cell_sum + SUM_W'(cell_over_r[c]);
      node_sum     = node_sum + SUM_W'(node_over_r[c]);
      cell_res_sum = cell_res_sum + SUM_W'(i_cell_reserved[c]);
      node_res_sum = node_res_sum + SUM_W'(i_node_reserved[c]);
      cell_left_r[c] <= (CU_W'(i_cell_shared_max[c]) > cell_over_r[c])
                      ? CU_W'(i_cell_shared_max[c]) - cell_over_r[c] : '0;
      node_left_r[c] <= (NU_W'(i_node_shared_max[c]) > node_over_r[c])
                      ? NU_W'(i_node_shared_max[c]) - node_over_r[c] : '0;
    end
    cell_shared_used_r  <= cell_sum;
    node_shared_used_r  <= node_sum;
    cell_reserved_sum_r <= cell_res_sum;
    node_reserved_sum_r <= node_res_sum;
    cell_own2_r         <= cell_own_r;
    node_own2_r         <= node_own_r;
  end

  // shared pool left
  logic [NUM_CLASSES-1:0][CU_W-1:0] cell_own3_r;
  logic [NUM_CLASSES-1:0][NU_W-1:0] node_own3_r;
  logic [NUM_CLASSES-1:0][CU_W-1:0] cell_left2_r;
  logic [NUM_CLASSES-1:0][NU_W-1:0] node_left2_r;
  logic [      SUM_W-1:0]           cell_free_r;
  logic [      SUM_W-1:0]           node_free_r;

  always_ff @(posedge i_clk) begin
    logic [SUM_W-1:0] cell_pool;
    logic [SUM_W-1:0] node_pool;
    cell_pool = (cell_reserved_sum_r < SUM_W'(NUM_CELLS)) ? SUM_W'(NUM_CELLS) - cell_reserved_sum_r : '0;
    node_pool = (node_reserved_sum_r < SUM_W'(NUM_NODES)) ? SUM_W'(NUM_NODES) - node_reserved_sum_r : '0;
    cell_free_r  <= (cell_pool > cell_shared_used_r) ? cell_pool - cell_shared_used_r : '0;
    node_free_r  <= (node_pool > node_shared_used_r) ? node_pool - node_shared_used_r : '0;
    cell_own3_r  <= cell_own2_r;
    node_own3_r  <= node_own2_r;
    cell_left2_r <= cell_left_r;
    node_left2_r <= node_left_r;
  end

  // room = own reserved room + min(limit left, shared pool left)
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cell_room_r[c] <= SUM_W'(cell_own3_r[c])
                      + ((SUM_W'(cell_left2_r[c]) < cell_free_r) ? SUM_W'(cell_left2_r[c]) : cell_free_r);
      node_room_r[c] <= SUM_W'(node_own3_r[c])
                      + ((SUM_W'(node_left2_r[c]) < node_free_r) ? SUM_W'(node_left2_r[c]) : node_free_r);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: decision
  // --------------------------------------------------------------------------
  // Charges of the last HIST decisions are not yet in room_r, so they are
  // taken off every class. This is conservative and never over-admits.
  // The charges themselves reach the counters one cycle after the decision.
  logic [       HIST-1:0][    SUM_W-1:0] hist_cells_r;
  logic [       HIST-1:0][    SUM_W-1:0] hist_nodes_r;
  logic [      SUM_W-1:0]                recent_cells_r;
  logic [      SUM_W-1:0]                recent_nodes_r;

  logic                                  start3;
  logic                                  end3;
  logic [NUM_CLASSES-1:0]                need3;
  logic [NUM_CLASSES-1:0]                fits3;
  logic [NUM_CLASSES-1:0]                refused3;
  logic                                  admit3;
  logic [  NUM_PORTS-1:0]                mask3;
  logic [NUM_CLASSES-1:0]                charge3;
  logic [NUM_CLASSES-1:0][ COPIES_W-1:0] charge_nodes3;
  logic                                  cut3;
  logic [      SUM_W-1:0]                total_cells3;
  logic [      SUM_W-1:0]                total_nodes3;
  logic [NUM_CLASSES-1:0]                count_drop3;
  evt_t                                  out3;

  // per-port record of the open frame
  logic [  NUM_PORTS-1:0]                rec_admit_r;
  logic [  NUM_PORTS-1:0]                rec_cut_r;
  logic [  NUM_PORTS-1:0][   CELL_W-1:0] rec_frame_r;
  logic [  NUM_PORTS-1:0][NUM_PORTS-1:0] rec_mask_r;

  // Both sums are formed beside the decision, which then only selects one.
  logic [      SUM_W-1:0]                recent_cells_keep;
  logic [      SUM_W-1:0]                recent_nodes_keep;
  logic [      SUM_W-1:0]                recent_cells_take;
  logic [      SUM_W-1:0]                recent_nodes_take;

  assign recent_cells_keep = recent_cells_r - hist_cells_r[HIST-1];
  assign recent_nodes_keep = recent_nodes_r - hist_nodes_r[HIST-1];
  assign recent_cells_take = recent_cells_r + cells3_r - hist_cells_r[HIST-1];
  assign recent_nodes_take = recent_nodes_r + nodes3_r - hist_nodes_r[HIST-1];

  // The room left after the recent charges is formed a cycle ahead for both
  // outcomes of the decision before, so that the decision only compares it
  // with the needs of its own frame. It works from room_r a cycle old, which
  // HIST counts.
  logic                            admit_last_r;
  logic [NUM_CLASSES-1:0][SUM_W:0] cell_left_keep_r;
  logic [NUM_CLASSES-1:0][SUM_W:0] cell_left_take_r;
  logic [NUM_CLASSES-1:0][SUM_W:0] node_left_keep_r;
  logic [NUM_CLASSES-1:0][SUM_W:0] node_left_take_r;
  logic [NUM_CLASSES-1:0][SUM_W:0] cell_spare;
  logic [NUM_CLASSES-1:0][SUM_W:0] node_spare;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      admit_last_r <= 1'b0;
    end else begin
      admit_last_r <= admit3;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      // one sum of four terms each, with no carry between two adds
      cell_left_keep_r[c] <= {1'b0, cell_room_r[c]} + {1'b0, hist_cells_r[HIST-1]}
                           - {1'b0, recent_cells_r};
      cell_left_take_r[c] <= {1'b0, cell_room_r[c]} + {1'b0, hist_cells_r[HIST-1]}
                           - {1'b0, recent_cells_r} - {1'b0, cells3_r};
      node_left_keep_r[c] <= {1'b0, node_room_r[c]} + {1'b0, hist_nodes_r[HIST-1]}
                           - {1'b0, recent_nodes_r};
      node_left_take_r[c] <= {1'b0, node_room_r[c]} + {1'b0, hist_nodes_r[HIST-1]}
                           - {1'b0, recent_nodes_r} - {1'b0, nodes3_r};
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cell_spare[c] = admit_last_r ? cell_left_take_r[c] : cell_left_keep_r[c];
      node_spare[c] = admit_last_r ? node_left_take_r[c] : node_left_keep_r[c];
    end
  end

  assign start3 = v3_r && (e3_r.kind == EVT_START);
  assign end3   = v3_r && (e3_r.kind == EVT_END);

  // Each room check is one compare, and the charges follow
  // from the classes that fit, so the decision needs no count of the mask.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      need3[c] = (copies3_r[c] != '0);
      fits3[c] = !cell_spare[c][SUM_W] && (cell_spare[c] >= (SUM_W + 1)'(MAX_FRAME_CELLS))
              && !node_spare[c][SUM_W] && (node_spare[c] >= (SUM_W + 1)'(copies3_r[c]));
    end
    refused3 = need3 & ~fits3;

    mask3 = e3_r.mask;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (refused3[qclass3_r[p]]) begin
        mask3[p] = 1'b0;
      end
    end

    // The frame class decides for the whole frame; other classes only lose
    // their own copies.
    admit3 = start3 && (e3_r.drop == DROP_NONE) && (e3_r.mask != '0)
          && !refused3[e3_r.tclass] && ((need3 & fits3) != '0) && i_first_avail;

    charge3 = '0;
    charge_nodes3 = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (admit3 && need3[c] && fits3[c]) begin
        charge3[c]       = 1'b1;
        charge_nodes3[c] = copies3_r[c];
      end
    end

    // the history counts every class with copies, refused or not
    total_cells3 = admit3 ? cells3_r : '0;
    total_nodes3 = admit3 ? nodes3_r : '0;

    cut3 = admit3 && i_cut_en && !recovery3_r && !i_cut_busy[e3_r.port]
        && ((cut_ok3_r | ~mask3) == '1);

    // refusals counted per class
    count_drop3 = '0;
    if (start3 && (e3_r.drop == DROP_NONE) && (e3_r.mask != '0)) begin
      count_drop3 = refused3;
      if (!admit3 && (refused3 == '0)) begin
        count_drop3[e3_r.tclass] = 1'b1;
      end
    end

    // event fields written here
    out3 = e3_r;
    if (start3) begin
      out3.frame = i_first_cell;
      out3.cut   = cut3;
      out3.mask  = admit3 ? mask3 : e3_r.mask;
      if (!admit3 && (e3_r.drop == DROP_NONE)) begin
        out3.drop = DROP_NOROOM;
      end
    end else if (end3) begin
      out3.frame = rec_frame_r[e3_r.port];
      out3.cut   = rec_cut_r[e3_r.port];
      out3.mask  = rec_mask_r[e3_r.port];
      // A receive error, SDU or meter code at the END would make the enqueue
      // stage return a hold that the START never took, so only the filter
      // code survives on a frame without cells.
      if (!rec_admit_r[e3_r.port] && (e3_r.drop != DROP_FILTER)) begin
        out3.drop = DROP_NOROOM;
      end
    end
  end

  assign o_first_take = admit3;
  assign o_meta_we    = admit3;
  assign o_meta_addr  = i_first_cell;
  assign o_meta       = '{demote: demote3_r & mask3, qclass: qclass3_r, charge: charge3};
  assign o_cut_start  = cut3;
  assign o_cut_port   = e3_r.port;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_admit_r  <= '0;
      rec_cut_r    <= '0;
      rec_frame_r  <= '0;
      rec_mask_r   <= '0;
      hist_cells_r   <= '0;
      hist_nodes_r   <= '0;
      recent_cells_r <= '0;
      recent_nodes_r <= '0;
    end else begin
      if (start3) begin
        rec_admit_r[e3_r.port] <= admit3;
        rec_cut_r[e3_r.port]   <= cut3;
        rec_frame_r[e3_r.port] <= i_first_cell;
        rec_mask_r[e3_r.port]  <= admit3 ? mask3 : e3_r.mask;
      end
      hist_cells_r   <= {hist_cells_r[HIST-2:0], total_cells3};
      hist_nodes_r   <= {hist_nodes_r[HIST-2:0], total_nodes3};
      recent_cells_r <= admit3 ? recent_cells_take : recent_cells_keep;
      recent_nodes_r <= admit3 ? recent_nodes_take : recent_nodes_keep;
    end
  end

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------
  logic                                    v4_r;
  evt_t                                    e4_r;
  logic    [NUM_CLASSES-1:0]               charge4;
  logic    [NUM_CLASSES-1:0][COPIES_W-1:0] charge_nodes4;
  logic                                    admit4_r;
  logic    [NUM_CLASSES-1:0]               fits4_r;
  logic    [NUM_CLASSES-1:0][COPIES_W-1:0] copies4_r;
  logic    [NUM_CLASSES-1:0]               count_drop4_r;
  logic                                    refusable4_r;
  logic    [  NUM_PORTS-1:0]               refused_copies4_r;
  qclass_t                                 qclass4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v4_r          <= 1'b0;
      admit4_r      <= 1'b0;
      fits4_r       <= '0;
      copies4_r     <= '0;
      count_drop4_r <= '0;
      refusable4_r  <= 1'b0;
    end else begin
      v4_r          <= v3_r;
      admit4_r      <= admit3;
      fits4_r       <= need3 & fits3;
      copies4_r     <= copies3_r;
      count_drop4_r <= count_drop3;
      refusable4_r  <= start3 && (e3_r.drop == DROP_NONE) && (e3_r.mask != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    e4_r              <= out3;
    refused_copies4_r <= e3_r.mask & ~mask3;
    qclass4_r         <= qclass3_r;
  end

  assign o_evt_valid = v4_r;
  assign o_evt = e4_r;

  // Lost copies are rebuilt from the stage 4 event rather than from admit3,
  // to keep new loads off the decision path. A refused frame leaves with
  // DROP_NOROOM and its whole mask. An admitted frame loses only the copies
  // of its refused classes.
  assign o_lost = !refusable4_r ? '0 : (e4_r.drop == DROP_NOROOM) ? e4_r.mask : refused_copies4_r;
  assign o_lost_qclass = qclass4_r;

  // --------------------------------------------------------------------------
  // Usage counters
  // --------------------------------------------------------------------------
  // The charges are rebuilt here from the registered decision, to keep the
  // last gates of the decision off its registers.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      charge4[c]       = admit4_r && fits4_r[c];
      charge_nodes4[c] = charge4[c] ? copies4_r[c] : '0;
    end
  end

  logic [NUM_CLASSES-1:0][FRAME_CELLS_W-1:0] rel_enq_cells_r;
  logic [NUM_CLASSES-1:0][     COPIES_W-1:0] rel_enq_nodes_r;
  logic [NUM_CLASSES-1:0][FRAME_CELLS_W-1:0] rel_free_cells_r;
  logic [NUM_CLASSES-1:0]                    rel_done_r;
  logic [NUM_CLASSES-1:0][             31:0] drops_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_enq_cells_r  <= '0;
      rel_enq_nodes_r  <= '0;
      rel_free_cells_r <= '0;
      rel_done_r       <= '0;
    end else begin
      rel_enq_cells_r  <= i_rel_enq_cells;
      rel_enq_nodes_r  <= i_rel_enq_nodes;
      rel_free_cells_r <= i_rel_free_cells;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        rel_done_r[c] <= i_rel_done && (i_rel_done_class == CLASS_W'(c));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cells_used_r <= '0;
      nodes_used_r <= '0;
      drops_r      <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        cells_used_r[c] <= cells_used_r[c]
                         + (charge4[c] ? CU_W'(MAX_FRAME_CELLS) : '0)
                         - CU_W'(rel_enq_cells_r[c]) - CU_W'(rel_free_cells_r[c]);
        nodes_used_r[c] <= nodes_used_r[c] + NU_W'(charge_nodes4[c])
                         - NU_W'(rel_enq_nodes_r[c]) - NU_W'(rel_done_r[c]);
        if (count_drop4_r[c]) begin
          drops_r[c] <= drops_r[c] + 1'b1;
        end
      end
    end
  end

  assign o_cells_used = cells_used_r;
  assign o_nodes_used = nodes_used_r;
  assign o_drops      = drops_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_check
    a_cells_not_negative :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        cells_used_r[c] >= CU_W'(rel_enq_cells_r[c]) + CU_W'(rel_free_cells_r[c]));
    a_nodes_not_negative :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        nodes_used_r[c] >= NU_W'(rel_enq_nodes_r[c]) + NU_W'(rel_done_r[c]));
  end
  a_no_release_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) v3_r |-> (e3_r.kind != EVT_RELEASE));
  logic [NUM_CLASSES-1:0][SUM_W-1:0] cell_room_old_r;
  logic [NUM_CLASSES-1:0][SUM_W-1:0] node_room_old_r;
  always_ff @(posedge i_clk) begin
    cell_room_old_r <= cell_room_r;
    node_room_old_r <= node_room_r;
  end
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_spare
    a_spare :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        start3 |-> (cell_spare[c] == {1'b0, cell_room_old_r[c]} - {1'b0, recent_cells_r})
                && (node_spare[c] == {1'b0, node_room_old_r[c]} - {1'b0, recent_nodes_r}));
  end
  a_charge_rebuilt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (charge4 == $past(
      charge3
  )) && (charge_nodes4 == $past(
      charge_nodes3
  )));
  a_cut_admitted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cut3 |-> admit3);
  a_lost_iff_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_lost != '0) == (count_drop4_r != '0));
`endif

endmodule
