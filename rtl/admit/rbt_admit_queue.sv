// ============================================================================
// rbt_admit_queue.sv : admission request queue and result FIFO
// ============================================================================
module rbt_admit_queue
  import rbt_pkg::*;
  import rbt_admit_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // requests from the registers and list swaps from the scheduler
    input  logic                  i_push,
    input  request_t              i_request,
    output logic                  o_req_full,
    input  logic                  i_swap_req,
    input  logic     [PORT_W-1:0] i_swap_port,

    // controller side
    input  logic                    i_pop,
    output request_t                o_head,
    output logic                    o_empty,
    output logic     [QCOUNT_W-1:0] o_count,
    input  logic                    i_result_push,
    input  result_t                 i_result,
    input  logic                    i_flip_done,
    input  logic                    i_add_done,
    input  logic     [  PORT_W-1:0] i_add_port,
    output logic                    o_result_full,

    // results read by the registers
    input  logic    i_result_pop,
    output result_t o_result_head,
    output logic    o_result_empty,
    output logic    o_flip_pending,

    // ports with an add between its push and its result
    output logic [NUM_PORTS-1:0] o_add_pending
);

  localparam int unsigned REQ_COUNT_W = $clog2(REQ_DEPTH + 1);
  localparam int unsigned ADD_COUNT_W = $clog2(REQ_DEPTH + 2);

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------
  logic                                        queue_push;
  request_t                                    queue_in;
  logic                                        queue_full;
  logic                                        result_pop;
  logic     [   RCOUNT_W-1:0]                  result_count;
  logic     [REQ_COUNT_W-1:0]                  req_count_r;
  logic     [   QCOUNT_W-1:0]                  flip_count_r;
  logic     [  NUM_PORTS-1:0][ADD_COUNT_W-1:0] add_count_r;
  logic                                        add_push;

  // --------------------------------------------------------------------------
  // Request queue
  // --------------------------------------------------------------------------
  always_comb begin
    queue_push = i_swap_req || i_push;
    queue_in   = '0;
    if (i_swap_req) begin
      queue_in.kind = KIND_SWAP;
      queue_in.port = i_swap_port;
    end else begin
      queue_in = i_request;
    end
  end

  rbt_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(request_t))
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (queue_push),
      .i_data (queue_in),
      .o_full (queue_full),
      .i_pop  (i_pop),
      .o_data (o_head),
      .o_empty(o_empty),
      .o_count(o_count)
  );

  // --------------------------------------------------------------------------
  // Result FIFO
  // --------------------------------------------------------------------------
  assign result_pop = i_result_pop && !o_result_empty;

  rbt_fifo #(
      .DEPTH(RES_DEPTH),
      .WIDTH($bits(result_t))
  ) u_results (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_result_push),
      .i_data (i_result),
      .o_full (o_result_full),
      .i_pop  (result_pop),
      .o_data (o_result_head),
      .o_empty(o_result_empty),
      .o_count(result_count)
  );

  // --------------------------------------------------------------------------
  // Requests and flips outstanding
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flip_count_r <= '0;
      req_count_r  <= '0;
    end else begin
      flip_count_r <= flip_count_r + QCOUNT_W'(i_push && i_request.flip && !i_swap_req)
                    - QCOUNT_W'(i_flip_done);
      req_count_r <= req_count_r + REQ_COUNT_W'(i_push && !i_swap_req)
                   - REQ_COUNT_W'(i_pop && (o_head.kind != KIND_SWAP));
    end
  end

  assign o_req_full     = (32'(req_count_r) == REQ_DEPTH);
  assign o_flip_pending = (flip_count_r != '0);

  // --------------------------------------------------------------------------
  // Adds outstanding per port
  // --------------------------------------------------------------------------
  // At most REQ_DEPTH adds wait in the queue and one more is being decided.
  assign add_push       = i_push && !i_swap_req && (i_request.kind == KIND_ADD);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      add_count_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        add_count_r[p] <= add_count_r[p]
                        + ADD_COUNT_W'(add_push && (i_request.port == PORT_W'(p)))
                        - ADD_COUNT_W'(i_add_done && (i_add_port == PORT_W'(p)));
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_add_pending[p] = (add_count_r[p] != '0);
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_push |-> !queue_full);
  a_one_swap_per_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_swap_req |-> o_count < QCOUNT_W'(QUEUE_DEPTH));
  a_result_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_push |-> 32'(result_count) < RES_DEPTH);
  a_pop_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);
  a_add_done_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_add_done |-> add_count_r[i_add_port] != '0);
`endif

endmodule
