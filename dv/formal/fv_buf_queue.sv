// ============================================================================
// fv_buf_queue.sv : queue order and node ownership in the queue lists
// ============================================================================
// Every node is stamped with its queue and its place in that queue when the
// copy engine links it. A dequeue must take the node whose stamp comes next
// in its queue, carrying the frame it was linked with, and a node is linked
// only while no queue and no reader holds it.
module fv_buf_queue
  import rbt_pkg::*;
  import rbt_buf_pkg::*;
(
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input logic                                  i_job_valid,
    input logic [               CELL_W-1:0]      i_job_frame,
    input logic [            NUM_PORTS-1:0]      i_job_mask,
    input qclass_t                               i_job_qclass,
    input logic [         NUM_CHANNELS-1:0]      i_deq_valid,
    input logic [NUM_CHANNELS-1:0][CLASS_W-1:0] i_deq_class,
    input logic                                  i_node_free,
    input logic [               NODE_W-1:0]      i_node
);

  job_t                                    job;
  logic                                    job_full;
  logic  [NUM_CHANNELS-1:0][ CELL_W-1:0]   deq_frame;
  logic  [NUM_CHANNELS-1:0][ NODE_W-1:0]   deq_node;
  head_t [  NUM_QUEUES-1:0]                head;
  logic  [  NUM_QUEUES-1:0]                queue_empty;
  logic  [  NUM_QUEUES-1:0][NODE_CNT_W-1:0] depth;
  logic  [  NODE_CNT_W-1:0]                free_nodes;

  assign job = '{
          frame: i_job_frame,
          mask: i_job_mask,
          qclass: i_job_qclass,
          length: '0,
          vid: '0,
          seq_valid: 1'b0,
          cut: 1'b0,
          port: '0
      };

  rbt_buf_queue #(
      .JOB_DEPTH(2)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_job_valid  (i_job_valid),
      .i_job        (job),
      .o_job_full   (job_full),
      .i_deq_valid  (i_deq_valid),
      .i_deq_class  (i_deq_class),
      .o_deq_frame  (deq_frame),
      .o_deq_node   (deq_node),
      .i_node_free  (i_node_free),
      .i_node       (i_node),
      .i_prog       ('0),
      .o_head       (head),
      .o_queue_empty(queue_empty),
      .o_depth      (depth),
      .o_free_nodes (free_nodes)
  );

  function automatic logic [QUEUE_W-1:0] chan_queue(input int ch, input logic [CLASS_W-1:0] tclass);
    return {PORT_W'(ch), tclass};
  endfunction

  // --------------------------------------------------------------------------
  // Stamps
  // --------------------------------------------------------------------------
  logic                                    started = 1'b0;
  logic [ NUM_NODES-1:0]                   linked_r;
  logic [ NUM_NODES-1:0]                   taken_r;
  logic [ NUM_NODES-1:0][NODE_CNT_W-1:0]   stamp_r;
  logic [ NUM_NODES-1:0][   QUEUE_W-1:0]   stamp_queue_r;
  logic [ NUM_NODES-1:0][    CELL_W-1:0]   stamp_frame_r;
  logic [NUM_QUEUES-1:0][NODE_CNT_W-1:0]   enq_seen_r;
  logic [NUM_QUEUES-1:0][NODE_CNT_W-1:0]   deq_seen_r;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
    if (!i_rst_n) begin
      linked_r   <= '0;
      taken_r    <= '0;
      enq_seen_r <= '0;
      deq_seen_r <= '0;
    end else begin
      if (u_dut.copy_go) begin
        linked_r[u_dut.pf_head]      <= 1'b1;
        stamp_r[u_dut.pf_head]       <= enq_seen_r[u_dut.copy_queue];
        stamp_queue_r[u_dut.pf_head] <= u_dut.copy_queue;
        stamp_frame_r[u_dut.pf_head] <= u_dut.job.frame;
        enq_seen_r[u_dut.copy_queue] <= enq_seen_r[u_dut.copy_queue] + 1'b1;
      end
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (i_deq_valid[ch]) begin
          linked_r[deq_node[ch]] <= 1'b0;
          taken_r[deq_node[ch]]  <= 1'b1;
          deq_seen_r[chan_queue(ch, i_deq_class[ch])] <=
              deq_seen_r[chan_queue(ch, i_deq_class[ch])] + 1'b1;
        end
      end
      if (i_node_free) begin
        taken_r[i_node] <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  // Jobs only with room, a dequeue only of a valid head and by one channel
  // per queue, and a node returned only by the reader that took it.
  always_comb begin
    if (!started) assume (!i_rst_n);
    assume (!i_job_valid || !job_full);
    assume (!i_node_free || taken_r[i_node]);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (i_deq_valid[ch]) begin
        assume (head[chan_queue(ch, i_deq_class[ch])].valid);
        for (int other = 0; other < ch; other++) begin
          assume (!i_deq_valid[other]
                  || (chan_queue(other, i_deq_class[other]) != chan_queue(ch, i_deq_class[ch])));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_comb begin
    if (started && i_rst_n) begin
      // a node is linked only while free
      if (u_dut.copy_go) assert (!linked_r[u_dut.pf_head] && !taken_r[u_dut.pf_head]);

      // frames leave each queue in the order they were linked, once each
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (i_deq_valid[ch]) begin
          assert (linked_r[deq_node[ch]]);
          assert (stamp_queue_r[deq_node[ch]] == chan_queue(ch, i_deq_class[ch]));
          assert (stamp_r[deq_node[ch]] == deq_seen_r[chan_queue(ch, i_deq_class[ch])]);
          assert (stamp_frame_r[deq_node[ch]] == deq_frame[ch]);
        end
      end

      // the queue depth counts exactly the frames linked and not yet taken
      for (int q = 0; q < NUM_QUEUES; q++) begin
        assert (depth[q] == enq_seen_r[q] - deq_seen_r[q]);
      end
    end
  end

endmodule
