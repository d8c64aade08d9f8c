// ============================================================================
// gcl_engine_bench.svh : gate list engine under test with its signals
// ============================================================================
// Included in the module body after LEN, PAYLOAD_W, STEP_THRESH and
// IDLE_PAYLOAD.

  `include "gcl_list_port.svh"

  logic [ PAYLOAD_W-1:0] payload;
  logic                  computing;
  logic                  pending;

  // Outputs that not every testbench reads.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ PAYLOAD_W-1:0] scan_payload;
  logic [INTERVAL_W-1:0] scan_interval;
  logic                  entry_start;
  logic                  entry_end_valid;
  logic [    TIME_W-1:0] entry_end;
  logic                  cycle_end_valid;
  logic [    TIME_W-1:0] cycle_end;
  logic                  cycle_end_swap;
  /* verilator lint_on UNUSEDSIGNAL */

  rbt_gcl_engine #(
      .LEN      (LEN),
      .PAYLOAD_W(PAYLOAD_W)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_time_ns        (time_ns),
      .i_time_step      (time_step),
      .i_admin_base     (admin_base),
      .i_admin_cycle    (admin_cycle),
      .i_admin_ext      (admin_ext),
      .i_admin_len      (admin_len),
      .i_idle_payload   (IDLE_PAYLOAD),
      .i_commit         (commit),
      .i_mem_req        (mem_req),
      .i_mem_write      (mem_write),
      .i_mem_bank       (mem_bank),
      .i_mem_idx        (mem_idx),
      .i_mem_wpayload   (mem_wpayload),
      .i_mem_winterval  (mem_winterval),
      .o_mem_ready      (mem_ready),
      .o_mem_rpayload   (mem_rpayload),
      .o_mem_rinterval  (mem_rinterval),
      .i_scan_rd        (1'b0),
      .i_scan_idx       ('0),
      .o_scan_payload   (scan_payload),
      .o_scan_interval  (scan_interval),
      .o_init_done      (init_done),
      .o_payload        (payload),
      .o_entry_idx      (entry_idx),
      .o_entry_start    (entry_start),
      .o_running        (running),
      .o_restarting     (restarting),
      .o_computing      (computing),
      .o_pending        (pending),
      .o_change_time    (change_time),
      .o_change_min     (change_min),
      .o_refused        (refused),
      .o_swap           (swap),
      .o_copying        (copying),
      .o_oper_base      (oper_base),
      .o_oper_cycle     (oper_cycle),
      .o_oper_ext       (oper_ext),
      .o_oper_len       (oper_len),
      .o_entry_end_valid(entry_end_valid),
      .o_entry_end      (entry_end),
      .o_cycle_end_valid(cycle_end_valid),
      .o_cycle_end      (cycle_end),
      .o_cycle_end_swap (cycle_end_swap)
  );
