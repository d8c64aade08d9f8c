// ============================================================================
// rbt_gcl_banks.sv : gate list banks and their port sharing
// ============================================================================
module rbt_gcl_banks
  import rbt_pkg::*;
#(
    parameter int unsigned LEN       = 128,
    parameter int unsigned PAYLOAD_W = 10,
    parameter int unsigned IDX_W     = $clog2(LEN)
) (
    input logic i_clk,
    input logic i_rst_n,

    // initialization sweep and list swap, which is undone or shown later
    input  logic i_init,
    output logic o_init_last,
    input  logic i_swap,
    input  logic i_revert,
    input  logic i_shown,
    input  logic i_swap_waiting,
    output logic o_copying,

    // entry access, request held until ready
    input  logic                   i_mem_req,
    input  logic                   i_mem_write,
    input  bank_e                  i_mem_bank,
    input  logic  [     IDX_W-1:0] i_mem_idx,
    input  logic  [ PAYLOAD_W-1:0] i_mem_wpayload,
    input  logic  [INTERVAL_W-1:0] i_mem_winterval,
    output logic                   o_mem_ready,
    output logic  [ PAYLOAD_W-1:0] o_mem_rpayload,
    output logic  [INTERVAL_W-1:0] o_mem_rinterval,

    // admin bank scan, data one cycle after the read
    input  logic                  i_scan_rd,
    input  logic [     IDX_W-1:0] i_scan_idx,
    output logic [ PAYLOAD_W-1:0] o_scan_payload,
    output logic [INTERVAL_W-1:0] o_scan_interval,

    // walker reads of the oper bank, data one cycle after the read
    input  logic                  i_walk_rd,
    input  logic [     IDX_W-1:0] i_walk_idx,
    output logic [ PAYLOAD_W-1:0] o_oper_payload,
    output logic [INTERVAL_W-1:0] o_oper_interval,

    // entry 0 of each list
    output logic [ PAYLOAD_W-1:0] o_oper_first_payload,
    output logic [INTERVAL_W-1:0] o_oper_first_interval,
    output logic [ PAYLOAD_W-1:0] o_admin_first_payload,
    output logic [INTERVAL_W-1:0] o_admin_first_interval
);

  localparam int unsigned ENTRY_W = PAYLOAD_W + INTERVAL_W;

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------
  logic                  oper_bank_r;
  logic                  oper_bank_nxt;
  logic                  shown_bank;
  logic                  mem_on_walk;
  logic [     IDX_W-1:0] init_idx_r;
  logic [     IDX_W-1:0] init_idx_nxt;
  logic [ PAYLOAD_W-1:0] e0_oper_pay_r;
  logic [ PAYLOAD_W-1:0] e0_oper_pay_nxt;
  logic [INTERVAL_W-1:0] e0_oper_intv_r;
  logic [INTERVAL_W-1:0] e0_oper_intv_nxt;
  logic [ PAYLOAD_W-1:0] e0_admin_pay_r;
  logic [ PAYLOAD_W-1:0] e0_admin_pay_nxt;
  logic [INTERVAL_W-1:0] e0_admin_intv_r;
  logic [INTERVAL_W-1:0] e0_admin_intv_nxt;
  logic [ PAYLOAD_W-1:0] e0_prev_pay_r;
  logic [INTERVAL_W-1:0] e0_prev_intv_r;

  // copy of the new oper list into the admin bank after a change
  logic                  copy_r;
  logic                  copy_nxt;
  logic [     IDX_W-1:0] copy_idx_r;
  logic [     IDX_W-1:0] copy_idx_nxt;
  logic                  copy_wr_r;
  logic                  copy_wr_nxt;
  logic [     IDX_W-1:0] copy_wr_idx_r;
  logic [     IDX_W-1:0] copy_wr_idx_nxt;
  logic                  copy_rd;

  // memory access
  logic                  mem_busy_r;
  logic                  mem_busy_nxt;
  logic                  mem_ready_r;
  logic                  mem_ready_nxt;
  logic                  mem_rd_bank_r;
  logic                  mem_rd_bank_nxt;
  logic                  mem_rd_r;
  logic [   ENTRY_W-1:0] mem_rdata_r;
  logic                  mem_grant;
  logic                  mem_phys;
  logic                  scan_phys_r;

  // RAM ports, physical banks 0 and 1
  logic [           1:0] ram_we;
  logic [     IDX_W-1:0] ram_waddr         [2];
  logic [   ENTRY_W-1:0] ram_wdata         [2];
  logic [           1:0] ram_re;
  logic [     IDX_W-1:0] ram_raddr         [2];
  logic [   ENTRY_W-1:0] ram_rdata         [2];

  logic [   ENTRY_W-1:0] oper_rdata;
  logic                  admin_phys;

  // --------------------------------------------------------------------------
  // RAM banks
  // --------------------------------------------------------------------------
  for (genvar b = 0; b < 2; b++) begin : g_bank
    rbt_ram_1r1w #(
        .DEPTH(LEN),
        .WIDTH(ENTRY_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (ram_we[b]),
        .i_wr_addr(ram_waddr[b]),
        .i_wr_data(ram_wdata[b]),
        .i_rd_en  (ram_re[b]),
        .i_rd_addr(ram_raddr[b]),
        .o_rd_data(ram_rdata[b])
    );
  end

  // Register accesses see the banks as the port shows them, so a change that
  // is made but not yet shown leaves both lists where they were.
  assign admin_phys  = !oper_bank_r;
  assign oper_rdata  = ram_rdata[oper_bank_r];
  assign shown_bank  = oper_bank_r ^ i_swap_waiting;
  assign mem_phys    = (i_mem_bank == BANK_OPER) ? shown_bank : !shown_bank;
  assign mem_on_walk = (mem_phys == oper_bank_r);

  // Port use: the walker owns the oper read port when it needs it, then the
  // copy, then register reads. The scan owns the admin read port, and the
  // copy owns the admin write port.
  always_comb begin
    copy_rd   = copy_r && !i_walk_rd;
    mem_grant = 1'b0;
    if (i_mem_req && !mem_busy_r && !mem_ready_r && !i_init) begin
      if (i_mem_write) begin
        mem_grant = (i_mem_bank == BANK_ADMIN) && !copy_r && !copy_wr_r && !i_swap_waiting;
      end else if (mem_on_walk) begin
        mem_grant = !i_walk_rd && !copy_rd;
      end else begin
        mem_grant = !i_scan_rd;
      end
    end

    for (int b = 0; b < 2; b++) begin
      ram_we[b]    = 1'b0;
      ram_waddr[b] = i_mem_idx;
      ram_wdata[b] = {i_mem_wpayload, i_mem_winterval};
      ram_re[b]    = 1'b0;
      ram_raddr[b] = i_mem_idx;
    end

    // writes
    if (i_init) begin
      for (int b = 0; b < 2; b++) begin
        ram_we[b]    = 1'b1;
        ram_waddr[b] = init_idx_r;
        ram_wdata[b] = '0;
      end
    end else if (copy_wr_r) begin
      ram_we[admin_phys]    = 1'b1;
      ram_waddr[admin_phys] = copy_wr_idx_r;
      ram_wdata[admin_phys] = oper_rdata;
    end else if (mem_grant && i_mem_write) begin
      ram_we[admin_phys] = 1'b1;
    end

    // oper read port
    if (i_walk_rd) begin
      ram_re[oper_bank_r]    = 1'b1;
      ram_raddr[oper_bank_r] = i_walk_idx;
    end else if (copy_rd) begin
      ram_re[oper_bank_r]    = 1'b1;
      ram_raddr[oper_bank_r] = copy_idx_r;
    end else if (mem_grant && !i_mem_write && mem_on_walk) begin
      ram_re[oper_bank_r] = 1'b1;
    end

    // admin read port
    if (i_scan_rd) begin
      ram_re[admin_phys]    = 1'b1;
      ram_raddr[admin_phys] = i_scan_idx;
    end else if (mem_grant && !i_mem_write && !mem_on_walk) begin
      ram_re[admin_phys] = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Sweep, entry 0 shadows, copy and access state
  // --------------------------------------------------------------------------
  always_comb begin
    oper_bank_nxt     = oper_bank_r;
    init_idx_nxt      = init_idx_r;
    e0_oper_pay_nxt   = e0_oper_pay_r;
    e0_oper_intv_nxt  = e0_oper_intv_r;
    e0_admin_pay_nxt  = e0_admin_pay_r;
    e0_admin_intv_nxt = e0_admin_intv_r;
    copy_nxt          = copy_r;
    copy_idx_nxt      = copy_idx_r;
    copy_wr_nxt       = copy_rd;
    copy_wr_idx_nxt   = copy_idx_r;
    mem_busy_nxt      = mem_grant;
    mem_ready_nxt     = mem_busy_r;
    mem_rd_bank_nxt   = mem_grant ? mem_phys : mem_rd_bank_r;

    if (i_init) begin
      init_idx_nxt = init_idx_r + 1'b1;
    end

    if (mem_grant && i_mem_write && i_mem_idx == '0) begin
      e0_admin_pay_nxt  = i_mem_wpayload;
      e0_admin_intv_nxt = i_mem_winterval;
    end

    if (copy_rd) begin
      copy_idx_nxt = copy_idx_r + 1'b1;
      if (32'(copy_idx_r) == LEN - 1) begin
        copy_nxt = 1'b0;
      end
    end

    // The admin list becomes the oper list, and is refilled from it once the
    // change is shown. Until then the old list stays in the admin bank, so
    // that the change can be undone.
    if (i_swap) begin
      oper_bank_nxt    = !oper_bank_r;
      e0_oper_pay_nxt  = e0_admin_pay_r;
      e0_oper_intv_nxt = e0_admin_intv_r;
    end
    if (i_revert) begin
      oper_bank_nxt    = !oper_bank_r;
      e0_oper_pay_nxt  = e0_prev_pay_r;
      e0_oper_intv_nxt = e0_prev_intv_r;
    end
    if (i_shown) begin
      copy_nxt     = 1'b1;
      copy_idx_nxt = '0;
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oper_bank_r     <= 1'b0;
      init_idx_r      <= '0;
      e0_oper_pay_r   <= '0;
      e0_oper_intv_r  <= '0;
      e0_admin_pay_r  <= '0;
      e0_admin_intv_r <= '0;
      copy_r          <= 1'b0;
      copy_idx_r      <= '0;
      copy_wr_r       <= 1'b0;
      mem_busy_r      <= 1'b0;
      mem_ready_r     <= 1'b0;
      mem_rd_r        <= 1'b0;
    end else begin
      oper_bank_r     <= oper_bank_nxt;
      init_idx_r      <= init_idx_nxt;
      e0_oper_pay_r   <= e0_oper_pay_nxt;
      e0_oper_intv_r  <= e0_oper_intv_nxt;
      e0_admin_pay_r  <= e0_admin_pay_nxt;
      e0_admin_intv_r <= e0_admin_intv_nxt;
      copy_r          <= copy_nxt;
      copy_idx_r      <= copy_idx_nxt;
      copy_wr_r       <= copy_wr_nxt;
      mem_busy_r      <= mem_busy_nxt;
      mem_ready_r     <= mem_ready_nxt;
      mem_rd_r        <= mem_grant && !i_mem_write;
    end
  end

  always_ff @(posedge i_clk) begin
    copy_wr_idx_r <= copy_wr_idx_nxt;
    if (i_swap) begin
      e0_prev_pay_r  <= e0_oper_pay_r;
      e0_prev_intv_r <= e0_oper_intv_r;
    end
    mem_rd_bank_r <= mem_rd_bank_nxt;
    scan_phys_r   <= admin_phys;
  end

  // The word of a register read is kept from the cycle after the grant,
  // because the walker, the copy or the scan may read the same RAM in that
  // cycle and replace the RAM output before the read is answered.
  always_ff @(posedge i_clk) begin
    if (mem_rd_r) begin
      mem_rdata_r <= ram_rdata[mem_rd_bank_r];
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign o_init_last            = (32'(init_idx_r) == LEN - 1);
  assign o_copying              = copy_r || copy_wr_r;
  assign o_mem_ready            = mem_ready_r;
  assign o_mem_rpayload         = mem_rdata_r[ENTRY_W-1:INTERVAL_W];
  assign o_mem_rinterval        = mem_rdata_r[INTERVAL_W-1:0];
  assign o_scan_payload         = ram_rdata[scan_phys_r][ENTRY_W-1:INTERVAL_W];
  assign o_scan_interval        = ram_rdata[scan_phys_r][INTERVAL_W-1:0];
  assign o_oper_payload         = oper_rdata[ENTRY_W-1:INTERVAL_W];
  assign o_oper_interval        = oper_rdata[INTERVAL_W-1:0];
  assign o_oper_first_payload   = e0_oper_pay_r;
  assign o_oper_first_interval  = e0_oper_intv_r;
  assign o_admin_first_payload  = e0_admin_pay_r;
  assign o_admin_first_interval = e0_admin_intv_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_mem_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mem_busy_r |-> i_mem_req);
  a_no_oper_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                      i_mem_req && i_mem_write |-> i_mem_bank == BANK_ADMIN);
  a_swap_or_revert :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_swap && i_revert));
  a_revert_before_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_revert |-> !copy_r && !copy_wr_r);
  a_one_admin_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                         copy_wr_r |-> !(mem_grant && i_mem_write));
`endif

endmodule
