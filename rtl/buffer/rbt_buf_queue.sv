// ============================================================================
// rbt_buf_queue.sv : queue nodes, queue lists and head cache
// ============================================================================
module rbt_buf_queue
  import rbt_pkg::*;
  import rbt_buf_pkg::*;
#(
    parameter int unsigned JOB_DEPTH = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // frames to link into their queues
    input  logic i_job_valid,
    input  job_t i_job,
    output logic o_job_full,

    // dequeue
    input  logic [NUM_CHANNELS-1:0]              i_deq_valid,
    input  logic [NUM_CHANNELS-1:0][CLASS_W-1:0] i_deq_class,
    output logic [NUM_CHANNELS-1:0][ CELL_W-1:0] o_deq_frame,
    output logic [NUM_CHANNELS-1:0][ NODE_W-1:0] o_deq_node,

    // node back from a reader
    input logic              i_node_free,
    input logic [NODE_W-1:0] i_node,

    // writer progress of the cut-through frame of each ingress port
    input progress_t [NUM_PORTS-1:0] i_prog,

    output head_t [NUM_QUEUES-1:0]                 o_head,
    output logic  [NUM_QUEUES-1:0]                 o_queue_empty,
    output logic  [NUM_QUEUES-1:0][NODE_CNT_W-1:0] o_depth,
    output logic  [NODE_CNT_W-1:0]                 o_free_nodes
);

  localparam int unsigned JOB_BITS = $bits(job_t);
  localparam int unsigned JOB_LO_W = JOB_BITS / 2;
  localparam int unsigned JOB_HI_W = JOB_BITS - JOB_LO_W;
  localparam int unsigned NODE_BITS = $bits(node_t);
  localparam int unsigned PREFETCH = 4;
  localparam int unsigned PF_CNT_W = 3;

  function automatic logic [QUEUE_W-1:0] chan_queue(input logic [PORT_W-1:0] port,
                                                    input logic [CLASS_W-1:0] tclass);
    return {port, tclass};
  endfunction

  // --------------------------------------------------------------------------
  // Node pool
  // --------------------------------------------------------------------------
  logic [NODE_CNT_W-1:0] fresh_r;
  logic [    NODE_W-1:0] pool_wr_r;
  logic [    NODE_W-1:0] pool_rd_r;
  logic [NODE_CNT_W-1:0] pooled_r;
  logic                  pool_issued_r;
  logic                  pool_inflight_r;
  logic                  pool_issue;
  logic [    NODE_W-1:0] pool_rdata;
  logic [NODE_CNT_W-1:0] in_use_r;

  logic                  pf_push;
  logic [    NODE_W-1:0] pf_data;
  logic                  pf_pop;
  logic [    NODE_W-1:0] pf_head;
  logic                  pf_empty;
  logic [  PF_CNT_W-1:0] pf_count;

  logic                  fresh_push;

  assign fresh_push = (fresh_r != NODE_CNT_W'(NUM_NODES)) && !pool_inflight_r
                    && (32'(pf_count) < PREFETCH - 1);
  assign pool_issue = !fresh_push && (fresh_r == NODE_CNT_W'(NUM_NODES)) && (pooled_r != '0)
                    && (32'(pf_count) + 32'(pool_issued_r) + 32'(pool_inflight_r) < PREFETCH - 1);
  assign pf_push = fresh_push || pool_inflight_r;
  assign pf_data = pool_inflight_r ? pool_rdata : NODE_W'(fresh_r);

  // Fill counts and flags not needed here are left open.
  // verilator lint_off PINCONNECTEMPTY
  rbt_fifo #(
      .DEPTH(PREFETCH),
      .WIDTH(NODE_W)
  ) u_prefetch (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (pf_push),
      .i_data (pf_data),
      .o_full (),
      .i_pop  (pf_pop),
      .o_data (pf_head),
      .o_empty(pf_empty),
      .o_count(pf_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  // The pool RAM registers its inputs, so read data arrives two cycles after
  // the issue and a freed node is written one cycle after it returns.
  rbt_ram_1r1w #(
      .DEPTH(NUM_NODES),
      .WIDTH(NODE_W),
      .STAGE(1'b1)
  ) u_pool (
      .i_clk    (i_clk),
      .i_wr_en  (i_node_free),
      .i_wr_addr(pool_wr_r),
      .i_wr_data(i_node),
      .i_rd_en  (pool_issue),
      .i_rd_addr(pool_rd_r),
      .o_rd_data(pool_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r         <= '0;
      pool_wr_r       <= '0;
      pool_rd_r       <= '0;
      pooled_r        <= '0;
      pool_issued_r   <= 1'b0;
      pool_inflight_r <= 1'b0;
      in_use_r        <= '0;
    end else begin
      if (fresh_push) begin
        fresh_r <= fresh_r + 1'b1;
      end
      if (i_node_free) begin
        pool_wr_r <= pool_wr_r + 1'b1;
      end
      if (pool_issue) begin
        pool_rd_r <= pool_rd_r + 1'b1;
      end
      pooled_r        <= pooled_r + NODE_CNT_W'(i_node_free) - NODE_CNT_W'(pool_issue);
      pool_issued_r   <= pool_issue;
      pool_inflight_r <= pool_issued_r;
      in_use_r        <= in_use_r + NODE_CNT_W'(pf_pop) - NODE_CNT_W'(i_node_free);
    end
  end

  assign o_free_nodes = (NODE_CNT_W'(NUM_NODES) - fresh_r) + pooled_r
                      + NODE_CNT_W'(pf_count) + NODE_CNT_W'(pool_issued_r)
                      + NODE_CNT_W'(pool_inflight_r);

  // --------------------------------------------------------------------------
  // Job FIFO and copy engine
  // --------------------------------------------------------------------------
  logic                  job_empty;
  logic                  job_pop;
  logic  [ JOB_BITS-1:0] job_head_r;
  job_t                  job;
  logic                  job_open_r;
  logic  [NUM_PORTS-1:0] job_left_r;
  logic  [NUM_PORTS-1:0] job_left;
  logic  [   PORT_W-1:0] copy_port;
  logic                  copy_go;
  logic  [  QUEUE_W-1:0] copy_queue;
  node_t                 copy_data;

  // The copy engine works from a head register in front of the job FIFO,
  // so that the FIFO read multiplexer ends at a register. A job goes straight
  // into the head register when the FIFO behind it is empty, and the head
  // register is empty only while the FIFO is.
  logic                  fifo_empty;
  logic                  fifo_push;
  logic                  fifo_pop;
  logic                  direct;
  logic  [ JOB_BITS-1:0] fifo_bits;
  logic                  job_valid_r;

  assign direct    = !job_valid_r || (job_pop && fifo_empty);
  assign fifo_push = i_job_valid && !direct;
  assign fifo_pop  = job_pop && !fifo_empty;
  assign job_empty = !job_valid_r;

  // Fill counts and flags not needed here are left open.
  // The jobs sit in two FIFOs side by side, each under the size at which
  // synthesis wants a RAM macro.
  // verilator lint_off PINCONNECTEMPTY
  rbt_fifo #(
      .DEPTH(JOB_DEPTH),
      .WIDTH(JOB_LO_W)
  ) u_jobs_lo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (fifo_push),
      .i_data (i_job[JOB_LO_W-1:0]),
      .o_full (o_job_full),
      .i_pop  (fifo_pop),
      .o_data (fifo_bits[JOB_LO_W-1:0]),
      .o_empty(fifo_empty),
      .o_count()
  );

  rbt_fifo #(
      .DEPTH(JOB_DEPTH),
      .WIDTH(JOB_HI_W)
  ) u_jobs_hi (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (fifo_push),
      .i_data (i_job[JOB_BITS-1:JOB_LO_W]),
      .o_full (),
      .i_pop  (fifo_pop),
      .o_data (fifo_bits[JOB_BITS-1:JOB_LO_W]),
      .o_empty(),
      .o_count()
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= 1'b0;
      job_head_r  <= '0;
    end else if (fifo_pop) begin
      job_head_r <= fifo_bits;
    end else if (direct) begin
      job_valid_r <= i_job_valid;
      job_head_r  <= i_job;
    end
  end

  assign job      = job_t'(job_head_r);
  assign job_left = job_open_r ? job_left_r : job.mask;

  always_comb begin
    copy_port = '0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (job_left[p]) begin
        copy_port = PORT_W'(p);
      end
    end
  end

  assign copy_go = !job_empty && !pf_empty && (job_left != '0);
  assign copy_queue = {copy_port, job.qclass[copy_port]};
  assign copy_data = '{
          frame: job.frame,
          length: job.length,
          vid: job.vid,
          seq_valid: job.seq_valid,
          cut: job.cut,
          port: job.port
      };
  assign pf_pop = copy_go;
  assign job_pop    = !job_empty && (copy_go ? ((job_left & ~(NUM_PORTS'(1) << copy_port)) == '0)
                                             : (job_left == '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_open_r <= 1'b0;
      job_left_r <= '0;
    end else if (job_pop) begin
      job_open_r <= 1'b0;
    end else if (copy_go) begin
      job_open_r <= 1'b1;
      job_left_r <= job_left & ~(NUM_PORTS'(1) << copy_port);
    end
  end

  // --------------------------------------------------------------------------
  // Queue lists
  // --------------------------------------------------------------------------
  logic  [NUM_QUEUES-1:0][    NODE_W-1:0] head_node_r;
  logic  [NUM_QUEUES-1:0][    NODE_W-1:0] tail_node_r;
  logic  [NUM_QUEUES-1:0][NODE_CNT_W-1:0] count_r;
  logic  [NUM_QUEUES-1:0]                 head_valid_r;
  node_t [NUM_QUEUES-1:0]                 head_r;
  logic  [NUM_QUEUES-1:0]                 reload_r;
  logic  [NUM_QUEUES-1:0]                 busy_r;  // count_r not 0
  logic  [NUM_QUEUES-1:0]                 ended_r;
  logic  [NUM_QUEUES-1:0]                 end_seen;
  logic  [NUM_QUEUES-1:0][     LEN_W-1:0] end_length;

  logic  [NUM_QUEUES-1:0]                 deq_hit;
  logic                                   link_we;

  always_comb begin
    deq_hit = '0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (i_deq_valid[ch]) begin
        deq_hit[chan_queue(PORT_W'(ch), i_deq_class[ch])] = 1'b1;
      end
    end
  end

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_deq
    assign o_deq_frame[ch] = head_r[chan_queue(PORT_W'(ch), i_deq_class[ch])].frame;
    assign o_deq_node[ch]  = head_node_r[chan_queue(PORT_W'(ch), i_deq_class[ch])];
  end

  // A flag per queue keeps the wide count compare off the link write.
  assign link_we = copy_go && busy_r[copy_queue];

  // reload pipeline
  logic                 rl_pick;
  logic [  QUEUE_W-1:0] rl_queue;
  logic                 rl1_r;
  logic [  QUEUE_W-1:0] rl1_queue_r;
  logic                 rl2_r;
  logic [  QUEUE_W-1:0] rl2_queue_r;
  logic [   NODE_W-1:0] next_rdata;
  logic [NODE_BITS-1:0] next_data_rdata;
  logic [NODE_BITS-1:0] data_rdata;

  always_comb begin
    rl_queue = '0;
    for (int q = NUM_QUEUES - 1; q >= 0; q--) begin
      if (reload_r[q]) begin
        rl_queue = QUEUE_W'(q);
      end
    end
  end

  assign rl_pick = (reload_r != '0);

  // A cut-through head takes the stored length of its frame once the frame
  // has ended good with every line written, and length 0 once it has ended
  // with a drop, so that the scheduler can time it as a stored frame. The
  // writer progress of the ingress port still holds the frame, because it is
  // cleared only when the last copy is released.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      // Only the end of the frame is taken from its progress.
      /* verilator lint_off UNUSEDSIGNAL */
      progress_t prog;
      /* verilator lint_on UNUSEDSIGNAL */
      prog = i_prog[head_r[q].port];
      end_seen[q]   = head_valid_r[q] && head_r[q].cut && !ended_r[q] && prog.ended
                    && (prog.drop || prog.done);
      end_length[q] = prog.drop ? '0 : prog.bytes;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_node_r  <= '0;
      tail_node_r  <= '0;
      count_r      <= '0;
      busy_r       <= '0;
      head_valid_r <= '0;
      head_r       <= '0;
      ended_r      <= '0;
      reload_r     <= '0;
      rl1_r        <= 1'b0;
      rl1_queue_r  <= '0;
      rl2_r        <= 1'b0;
      rl2_queue_r  <= '0;
    end else begin
      rl1_r       <= rl_pick;
      rl1_queue_r <= rl_queue;
      rl2_r       <= rl1_r;
      rl2_queue_r <= rl1_queue_r;
      if (rl_pick) begin
        reload_r[rl_queue] <= 1'b0;
      end

      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic enq;
        logic [NODE_CNT_W-1:0] left;
        enq  = copy_go && (copy_queue == QUEUE_W'(q));
        left = count_r[q] + NODE_CNT_W'(enq) - NODE_CNT_W'(deq_hit[q]);
        count_r[q] <= left;
        busy_r[q]  <= (left != '0);
        if (end_seen[q]) begin
          head_r[q].length <= end_length[q];
          ended_r[q]       <= 1'b1;
        end
        if (enq) begin
          tail_node_r[q] <= pf_head;
          if (!busy_r[q]) begin
            head_node_r[q]  <= pf_head;
            head_r[q]       <= copy_data;
            head_valid_r[q] <= 1'b1;
            ended_r[q]      <= 1'b0;
          end
        end
        if (deq_hit[q]) begin
          head_valid_r[q] <= 1'b0;
          if (left != '0) begin
            reload_r[q] <= 1'b1;
          end
        end
        if (rl2_r && (rl2_queue_r == QUEUE_W'(q))) begin
          head_node_r[q]  <= next_rdata;
          head_r[q]       <= node_t'(data_rdata);
          head_valid_r[q] <= 1'b1;
          ended_r[q]      <= 1'b0;
        end
      end
    end
  end

  // Each link entry holds the next node and the contents of that node, so a
  // reload reads one RAM and no RAM address comes from another RAM's output.
  // The RAM registers its inputs, so the data of a reload picked in one cycle
  // returns two cycles later, in the second reload stage, and a link write
  // lands one cycle late, which still comes before any reload of that entry.
  rbt_ram_1r1w #(
      .DEPTH(NUM_NODES),
      .WIDTH(NODE_W + NODE_BITS),
      .STAGE(1'b1)
  ) u_link (
      .i_clk    (i_clk),
      .i_wr_en  (link_we),
      .i_wr_addr(tail_node_r[copy_queue]),
      .i_wr_data({pf_head, copy_data}),
      .i_rd_en  (rl_pick),
      .i_rd_addr(head_node_r[rl_queue]),
      .o_rd_data({next_rdata, next_data_rdata})
  );

  assign data_rdata = next_data_rdata;

  // --------------------------------------------------------------------------
  // Head cache
  // --------------------------------------------------------------------------
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_head
    assign o_head[q] = '{
            valid: head_valid_r[q],
            length: head_r[q].length,
            vid: head_r[q].vid,
            seq_valid: head_r[q].seq_valid,
            cut: head_r[q].cut,
            ended: ended_r[q]
        };
    assign o_queue_empty[q] = !busy_r[q];
    assign o_depth[q] = count_r[q];
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [NUM_QUEUES-1:0][4:0] deq_count;

  always_comb begin
    deq_count = '0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (i_deq_valid[ch]) begin
        deq_count[chan_queue(PORT_W'(ch), i_deq_class[ch])] += 5'd1;
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_check
    a_one_channel :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) deq_count[q] <= 5'd1);
    a_deq_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) deq_hit[q] |-> head_valid_r[q]);
    a_valid_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                       head_valid_r[q] |-> (count_r[q] != '0));
    a_cut_progress :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        head_valid_r[q] && head_r[q].cut
        |-> i_prog[head_r[q].port].active && (i_prog[head_r[q].port].frame == head_r[q].frame));
  end
  a_node_conservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                         32'(o_free_nodes) + 32'(in_use_r) == NUM_NODES);
  a_job_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid |-> !o_job_full);
  a_job_head_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !job_valid_r |-> fifo_empty);
  a_pool_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                         i_node_free |-> (32'(pooled_r) < NUM_NODES));
  a_reload_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                         rl_pick |-> !(rl1_r && rl1_queue_r == rl_queue));

  // Queue order. Each node is stamped with its queue and its place in that
  // queue when it is linked, and a dequeue must take the node whose stamp
  // comes next, with the frame it was linked with. A node is linked only
  // while it is free and dequeued only while it is linked.
  logic [ NUM_NODES-1:0]                 linked_r;
  logic [ NUM_NODES-1:0]                 taken_r;
  logic [ NUM_NODES-1:0][NODE_CNT_W-1:0] stamp_r;
  logic [ NUM_NODES-1:0][   QUEUE_W-1:0] stamp_queue_r;
  logic [ NUM_NODES-1:0][    CELL_W-1:0] stamp_frame_r;
  logic [NUM_QUEUES-1:0][NODE_CNT_W-1:0] enq_seen_r;
  logic [NUM_QUEUES-1:0][NODE_CNT_W-1:0] deq_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      linked_r   <= '0;
      taken_r    <= '0;
      enq_seen_r <= '0;
      deq_seen_r <= '0;
    end else begin
      if (copy_go) begin
        linked_r[pf_head]      <= 1'b1;
        stamp_r[pf_head]       <= enq_seen_r[copy_queue];
        stamp_queue_r[pf_head] <= copy_queue;
        stamp_frame_r[pf_head] <= job.frame;
        enq_seen_r[copy_queue] <= enq_seen_r[copy_queue] + 1'b1;
      end
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (i_deq_valid[ch]) begin
          linked_r[o_deq_node[ch]] <= 1'b0;
          taken_r[o_deq_node[ch]] <= 1'b1;
          deq_seen_r[chan_queue(
              PORT_W'(ch), i_deq_class[ch]
          )] <= deq_seen_r[chan_queue(
              PORT_W'(ch), i_deq_class[ch]
          )] + 1'b1;
        end
      end
      if (i_node_free) begin
        taken_r[i_node] <= 1'b0;
      end
    end
  end

  a_link_free_node :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                         copy_go |-> !linked_r[pf_head] && !taken_r[pf_head]);
  a_free_taken_node :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_node_free |-> taken_r[i_node]);
  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_order
    a_queue_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                         i_deq_valid[ch] |->
                                         linked_r[o_deq_node[ch]]
                                         && (stamp_queue_r[o_deq_node[ch]]
                                             == chan_queue(
        PORT_W'(ch), i_deq_class[ch]
    )) && (stamp_r[o_deq_node[ch]] == deq_seen_r[chan_queue(
        PORT_W'(ch), i_deq_class[ch]
    )]) && (stamp_frame_r[o_deq_node[ch]] == o_deq_frame[ch]));
  end
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_count
    a_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r[q] == (count_r[q] != '0));
    a_queue_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                         count_r[q] == enq_seen_r[q] - deq_seen_r[q]);
  end
`endif

endmodule
