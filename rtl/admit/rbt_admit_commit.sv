// ============================================================================
// rbt_admit_commit.sv : admission entry tables and port sums
// ============================================================================
module rbt_admit_commit
  import rbt_pkg::*;
  import rbt_admit_pkg::*;
#(
    parameter int unsigned MULT_W = WIRE_W + FPI_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // initialization sweep
    input logic                i_init,
    input logic [HANDLE_W-1:0] i_init_index,

    // request under way
    input logic                   i_commit,
    // The flip flag is already part of the commit strobe.
    /* verilator lint_off UNUSEDSIGNAL */
    input request_t               i_cur,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [CLASS_W-1:0] i_class,
    input entry_t                 i_entry,
    input logic     [ MULT_W-1:0] i_product,

    // table updates after the commit
    input logic             i_rescan_done,
    input logic [LAT_W-1:0] i_rescan_min,
    input logic             i_remove_done,

    // entry reads
    input  logic                   i_entry_rd,
    input  logic   [ HANDLE_W-1:0] i_entry_addr,
    output entry_t                 o_entry,
    input  logic                   i_mask_rd,
    input  logic   [ HANDLE_W-1:0] i_mask_addr,
    output logic   [NUM_PORTS-1:0] o_mask,

    // port tables
    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][  SUM_W-1:0] o_burst_sum,
    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] o_count,
    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][  LAT_W-1:0] o_headroom,
    output logic [NUM_PORTS-1:0]                               o_reserved
);

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------
  logic                                                 entry_wr_en;
  logic   [ HANDLE_W-1:0]                               entry_wr_addr;
  entry_t                                               entry_wr_data;

  logic   [NUM_PORTS-1:0][NUM_CLASSES-1:0][  SUM_W-1:0] burst_sum_r;
  logic   [NUM_PORTS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] count_r;
  logic   [NUM_PORTS-1:0][NUM_CLASSES-1:0][  LAT_W-1:0] headroom_r;
  logic   [NUM_PORTS-1:0]                               reserved_r;

  // next values of the sums of the request
  logic   [    SUM_W-1:0]                               sum_now_r;
  logic   [    SUM_W-1:0]                               sum_next;
  logic   [  COUNT_W-1:0]                               count_next_r;
  logic   [    LAT_W-1:0]                               room_r;
  logic                                                 room_less_r;
  logic                                                 count_last_r;

  // --------------------------------------------------------------------------
  // Tables
  // --------------------------------------------------------------------------
  rbt_ram_1r1w #(
      .DEPTH(NUM_STREAMS),
      .WIDTH($bits(entry_t))
  ) u_entry_ram (
      .i_clk    (i_clk),
      .i_wr_en  (entry_wr_en),
      .i_wr_addr(entry_wr_addr),
      .i_wr_data(entry_wr_data),
      .i_rd_en  (i_entry_rd),
      .i_rd_addr(i_entry_addr),
      .o_rd_data(o_entry)
  );

  // Copy of the port masks, read by the buffer admission stage
  rbt_ram_1r1w #(
      .DEPTH(NUM_STREAMS),
      .WIDTH(NUM_PORTS)
  ) u_mask_ram (
      .i_clk    (i_clk),
      .i_wr_en  (entry_wr_en),
      .i_wr_addr(entry_wr_addr),
      .i_wr_data(entry_wr_data.mask),
      .i_rd_en  (i_mask_rd),
      .i_rd_addr(i_mask_addr),
      .o_rd_data(o_mask)
  );

  // --------------------------------------------------------------------------
  // Commit
  // --------------------------------------------------------------------------
  always_comb begin
    entry_wr_en   = i_init || i_commit;
    entry_wr_addr = i_init ? i_init_index : i_cur.handle;
    entry_wr_data = '0;
    if (i_commit) begin
      if (i_cur.kind == KIND_ADD) begin
        entry_wr_data.mask          = i_entry.mask | (NUM_PORTS'(1) << i_cur.port);
        entry_wr_data.rsv.tclass    = i_cur.tclass;
        entry_wr_data.rsv.max_frame = i_cur.max_frame;
        entry_wr_data.rsv.fpi       = i_cur.fpi;
        entry_wr_data.rsv.acc_lat   = i_cur.acc_lat;
        entry_wr_data.rsv.budget    = i_cur.budget;
      end else begin
        entry_wr_data      = i_entry;
        entry_wr_data.mask = i_entry.mask & ~(NUM_PORTS'(1) << i_cur.port);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Port sums and headroom
  // --------------------------------------------------------------------------
  // The new sum, count and headroom of the request are formed every cycle
  // from the registered tables, so that the commit only selects them. The
  // sum takes two cycles after the product is final, which is the shortest
  // time from the multiply to a commit (a removal). The request and its
  // class are held from the pop on, and no table changes in the two cycles
  // before a commit.
  always_ff @(posedge i_clk) begin
    sum_now_r    <= burst_sum_r[i_cur.port][i_class];
    room_r       <= i_cur.budget - i_cur.acc_lat;
    room_less_r  <= room_r < headroom_r[i_cur.port][i_class];
    count_last_r <= count_r[i_cur.port][i_class] == COUNT_W'(1);
    if (i_cur.kind == KIND_REMOVE) begin
      count_next_r <= count_r[i_cur.port][i_class] - 1'b1;
    end else begin
      count_next_r <= count_r[i_cur.port][i_class] + 1'b1;
    end
  end

  rbt_admit_adder #(
      .WIDTH(SUM_W)
  ) u_sum (
      .i_clk  (i_clk),
      .i_a    (sum_now_r),
      .i_b    ((i_cur.kind == KIND_REMOVE) ? ~SUM_W'(i_product) : SUM_W'(i_product)),
      .i_carry(i_cur.kind == KIND_REMOVE),
      .o_sum  (sum_next)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_sum_r <= '0;
      count_r     <= '0;
      headroom_r  <= '1;
      reserved_r  <= '0;
    end else begin
      if (i_commit) begin
        burst_sum_r[i_cur.port][i_class] <= sum_next;
        count_r[i_cur.port][i_class]     <= count_next_r;
      end
      if (i_commit && (i_cur.kind == KIND_ADD)) begin
        reserved_r[i_cur.port] <= 1'b1;
        if (room_less_r) begin
          headroom_r[i_cur.port][i_class] <= room_r;
        end
      end
      if (i_commit && (i_cur.kind == KIND_REMOVE) && count_last_r) begin
        headroom_r[i_cur.port][i_class] <= LAT_INF;
      end
      if (i_rescan_done) begin
        headroom_r[i_cur.port][i_class] <= i_rescan_min;
      end
      if (i_remove_done) begin
        reserved_r[i_cur.port] <= |count_r[i_cur.port];
      end
    end
  end

  assign o_burst_sum = burst_sum_r;
  assign o_count     = count_r;
  assign o_headroom  = headroom_r;
  assign o_reserved  = reserved_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_count_nonneg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit && (i_cur.kind == KIND_REMOVE) |-> count_r[i_cur.port][i_class] != '0);
  a_no_commit_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_init && i_commit));
  a_next_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> $stable(
      i_cur
  ) && $stable(
      i_class
  ) && $stable(
      i_product
  ) && $past(
      $stable(i_product)
  ) && !$past(
      i_commit
  ) && !$past(
      i_commit, 2
  ) && !$past(
      i_commit, 3
  ) && !$past(
      i_rescan_done
  ) && !$past(
      i_rescan_done, 2
  ) && !$past(
      i_rescan_done, 3
  ));
  a_reserved_has_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r[i_cur.port] != '0 |-> reserved_r[i_cur.port]);
`endif

endmodule
