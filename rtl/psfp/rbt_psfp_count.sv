// ============================================================================
// rbt_psfp_count.sv : per-filter frame counters in RAM
// ============================================================================
module rbt_psfp_count
  import rbt_pkg::*;
  import rbt_psfp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // the read is issued with i_req_valid, the mask follows a cycle later
    input logic                    i_req_valid,
    input logic [    HANDLE_W-1:0] i_req_handle,
    input logic [NUM_COUNTERS-1:0] i_req_mask,

    // register reads, only while o_port_busy is low
    output logic                       o_port_busy,
    input  logic                       i_ctl_read,
    input  logic        [HANDLE_W-1:0] i_ctl_handle,
    output count_word_t                o_ctl_data,

    output logic o_init_done
);

  typedef struct packed {
    logic                valid;
    logic [HANDLE_W-1:0] handle;
    count_word_t         count;
  } count_wr_t;

  logic                           inc_valid_r;
  logic        [    HANDLE_W-1:0] inc_handle_r;
  logic        [NUM_COUNTERS-1:0] inc_mask_r;
  count_word_t                    rd_data;
  count_word_t                    current;
  count_wr_t                      wr_r;
  count_wr_t                      wr_nxt;
  count_wr_t                      wr_last_r;
  logic                           sweep_r;
  logic        [    HANDLE_W-1:0] sweep_index_r;
  logic                           hit_wr_r;
  logic                           hit_last_r;

  // --------------------------------------------------------------------------
  // Counter table
  // --------------------------------------------------------------------------
  rbt_ram_1r1w #(
      .DEPTH(NUM_STREAMS),
      .WIDTH($bits(count_word_t))
  ) u_count_ram (
      .i_clk    (i_clk),
      .i_wr_en  (wr_r.valid),
      .i_wr_addr(wr_r.handle),
      .i_wr_data(wr_r.count),
      .i_rd_en  (i_req_valid || i_ctl_read),
      .i_rd_addr(i_req_valid ? i_req_handle : i_ctl_handle),
      .o_rd_data(rd_data)
  );

  assign o_port_busy = i_req_valid;
  assign o_ctl_data  = rd_data;

  // --------------------------------------------------------------------------
  // Increment with forwarding
  // --------------------------------------------------------------------------
  // The forwarding selects compare the request with the writes one cycle
  // ahead, so the increment starts straight from registers.
  always_comb begin
    current = rd_data;
    if (hit_last_r) current = wr_last_r.count;
    if (hit_wr_r) current = wr_r.count;

    wr_nxt = '0;
    if (sweep_r) begin
      wr_nxt.valid  = 1'b1;
      wr_nxt.handle = sweep_index_r;
    end else if (inc_valid_r) begin
      wr_nxt.valid  = 1'b1;
      wr_nxt.handle = inc_handle_r;
      for (int c = 0; c < NUM_COUNTERS; c++) begin
        wr_nxt.count[c] = current[c] + COUNT_W'(inc_mask_r[c]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc_valid_r     <= 1'b0;
      wr_r.valid      <= 1'b0;
      wr_last_r.valid <= 1'b0;
      sweep_r         <= 1'b1;
      sweep_index_r   <= '0;
    end else begin
      inc_valid_r     <= i_req_valid;
      wr_r.valid      <= wr_nxt.valid;
      wr_last_r.valid <= wr_r.valid;
      sweep_index_r   <= sweep_index_r + HANDLE_W'(sweep_r);
      if (sweep_index_r == HANDLE_W'(NUM_STREAMS - 1)) begin
        sweep_r <= 1'b0;
      end
    end
    inc_handle_r <= i_req_handle;
    inc_mask_r <= i_req_mask;
    hit_wr_r <= wr_nxt.valid && wr_nxt.handle == i_req_handle;
    hit_last_r <= wr_r.valid && wr_r.handle == i_req_handle;
    wr_r.handle <= wr_nxt.handle;
    wr_r.count <= wr_nxt.count;
    wr_last_r.handle <= wr_r.handle;
    wr_last_r.count <= wr_r.count;
  end

  assign o_init_done = !sweep_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_count_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_r |-> !i_req_valid);
  a_ctl_read_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctl_read |-> !i_req_valid);
  a_hit_wr_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inc_valid_r |-> hit_wr_r == (wr_r.valid && wr_r.handle == inc_handle_r));
  a_hit_last_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inc_valid_r |-> hit_last_r == (wr_last_r.valid && wr_last_r.handle == inc_handle_r));
  a_increment_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inc_valid_r |=> wr_r.valid && wr_r.handle == $past(
      inc_handle_r
  ));
`endif

endmodule
