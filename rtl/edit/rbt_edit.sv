// ============================================================================
// rbt_edit.sv : egress header rebuild and bus conversion
// ============================================================================
module rbt_edit
  import rbt_pkg::*;
#(
    parameter bit PREEMPT_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic     [NUM_CHANNELS-1:0] i_rd_valid,
    output logic     [NUM_CHANNELS-1:0] o_rd_ready,
    input  rd_word_t [NUM_CHANNELS-1:0] i_rd_word,

    // transmit clients, express then preemptable
    output logic [NUM_PORTS-1:0]             o_txe_tvalid,
    input  logic [NUM_PORTS-1:0]             i_txe_tready,
    output logic [NUM_PORTS-1:0][AXIS_W-1:0] o_txe_tdata,
    output logic [NUM_PORTS-1:0][KEEP_W-1:0] o_txe_tkeep,
    output logic [NUM_PORTS-1:0]             o_txe_tlast,
    output logic [NUM_PORTS-1:0]             o_txe_tuser,
    output logic [NUM_PORTS-1:0]             o_txp_tvalid,
    input  logic [NUM_PORTS-1:0]             i_txp_tready,
    output logic [NUM_PORTS-1:0][AXIS_W-1:0] o_txp_tdata,
    output logic [NUM_PORTS-1:0][KEEP_W-1:0] o_txp_tkeep,
    output logic [NUM_PORTS-1:0]             o_txp_tlast,
    output logic [NUM_PORTS-1:0]             o_txp_tuser,

    // last beat accepted, per channel
    output logic [NUM_CHANNELS-1:0] o_tx_done,

    output logic [NUM_PORTS-1:0]            o_untag_en,
    output logic [NUM_PORTS-1:0][VID_W-1:0] o_untag_vid,

    output logic     o_init_done,
    input  cfg_req_t i_cfg_req,
    output cfg_rsp_t o_cfg_rsp
);

  localparam int unsigned PCP_MAP_W = NUM_CLASSES * PCP_W;
  localparam logic [31:0] UNTAG_RESET = 32'h0001_0001;
  localparam logic [31:0] PCP_MAP_RESET = 32'h00FA_C688;
  localparam int unsigned UNTAG_EN_BIT = 16;
  localparam int unsigned OCTET_INC_W = LEN_W + 1;
  localparam int unsigned FRAME_INC_W = 2;
  localparam int unsigned REG_W = 4;
  localparam int unsigned PORT_STRIDE_LG = 6;  // 0x40 per port

  typedef enum logic [REG_W-1:0] {
    REG_UNTAG     = 4'd0,
    REG_PCP_MAP   = 4'd1,
    REG_FRAMES_LO = 4'd2,
    REG_FRAMES_HI = 4'd3,
    REG_OCTETS_LO = 4'd4,
    REG_OCTETS_HI = 4'd5,
    REG_ABORTS    = 4'd6
  } reg_e;

  // --------------------------------------------------------------------------
  // Port settings
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0]                             untag_en_r;
  logic [NUM_PORTS-1:0][      VID_W-1:0]            untag_vid_r;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][PCP_W-1:0] pcp_map_r;

  assign o_untag_en  = untag_en_r;
  assign o_untag_vid = untag_vid_r;

  // --------------------------------------------------------------------------
  // Channels
  // --------------------------------------------------------------------------
  logic [NUM_CHANNELS-1:0]            done;
  logic [NUM_CHANNELS-1:0]            done_abort;
  logic [NUM_CHANNELS-1:0][LEN_W-1:0] done_bytes;

  for (genvar ch = 0; ch < NUM_PORTS; ch++) begin : g_express
    rbt_edit_chan u_chan (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_rd_valid  (i_rd_valid[ch]),
        .o_rd_ready  (o_rd_ready[ch]),
        .i_rd_word   (i_rd_word[ch]),
        .i_untag_en  (untag_en_r[ch]),
        .i_untag_vid (untag_vid_r[ch]),
        .i_pcp_map   (pcp_map_r[ch]),
        .o_tvalid    (o_txe_tvalid[ch]),
        .i_tready    (i_txe_tready[ch]),
        .o_tdata     (o_txe_tdata[ch]),
        .o_tkeep     (o_txe_tkeep[ch]),
        .o_tlast     (o_txe_tlast[ch]),
        .o_tuser     (o_txe_tuser[ch]),
        .o_done      (done[ch]),
        .o_done_abort(done_abort[ch]),
        .o_done_bytes(done_bytes[ch])
    );
  end

  if (PREEMPT_EN) begin : g_preempt
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      rbt_edit_chan u_chan (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_rd_valid  (i_rd_valid[NUM_PORTS+p]),
          .o_rd_ready  (o_rd_ready[NUM_PORTS+p]),
          .i_rd_word   (i_rd_word[NUM_PORTS+p]),
          .i_untag_en  (untag_en_r[p]),
          .i_untag_vid (untag_vid_r[p]),
          .i_pcp_map   (pcp_map_r[p]),
          .o_tvalid    (o_txp_tvalid[p]),
          .i_tready    (i_txp_tready[p]),
          .o_tdata     (o_txp_tdata[p]),
          .o_tkeep     (o_txp_tkeep[p]),
          .o_tlast     (o_txp_tlast[p]),
          .o_tuser     (o_txp_tuser[p]),
          .o_done      (done[NUM_PORTS+p]),
          .o_done_abort(done_abort[NUM_PORTS+p]),
          .o_done_bytes(done_bytes[NUM_PORTS+p])
      );
    end
  end else begin : g_no_preempt
    // Words on the preemptable channels are taken and dropped, so a stray
    // word can never stall a reader.
    assign o_rd_ready[NUM_CHANNELS-1:NUM_PORTS] = '1;
    assign o_txp_tvalid                         = '0;
    assign o_txp_tdata                          = '0;
    assign o_txp_tkeep                          = '0;
    assign o_txp_tlast                          = '0;
    assign o_txp_tuser                          = '0;
    assign done[NUM_CHANNELS-1:NUM_PORTS]       = '0;
    assign done_abort[NUM_CHANNELS-1:NUM_PORTS] = '0;
    assign done_bytes[NUM_CHANNELS-1:NUM_PORTS] = '0;

    // The preemptable inputs have no function in this build.
    // verilator lint_off UNUSEDSIGNAL
    logic unused_preempt;
    assign unused_preempt = ^{i_rd_word[NUM_CHANNELS-1:NUM_PORTS], i_txp_tready};
    // verilator lint_on UNUSEDSIGNAL
  end

  assign o_tx_done = done;

  // --------------------------------------------------------------------------
  // Transmit counters
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][FRAME_INC_W-1:0] frames_inc_r;
  logic [NUM_PORTS-1:0][OCTET_INC_W-1:0] octets_inc_r;
  logic [NUM_PORTS-1:0][FRAME_INC_W-1:0] aborts_inc_r;
  logic [NUM_PORTS-1:0][           31:0] frames_lo;
  logic [NUM_PORTS-1:0][           31:0] frames_hi;
  logic [NUM_PORTS-1:0]                  frames_carry;
  logic [NUM_PORTS-1:0][           31:0] octets_lo;
  logic [NUM_PORTS-1:0][           31:0] octets_hi;
  logic [NUM_PORTS-1:0]                  octets_carry;
  logic [NUM_PORTS-1:0][           31:0] aborts_r;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_stats
    logic good_e;
    logic good_p;
    logic bad_e;
    logic bad_p;

    assign good_e = done[p] && !done_abort[p];
    assign good_p = done[NUM_PORTS+p] && !done_abort[NUM_PORTS+p];
    assign bad_e  = done[p] && done_abort[p];
    assign bad_p  = done[NUM_PORTS+p] && done_abort[NUM_PORTS+p];

    // both channels of the port
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        frames_inc_r[p] <= '0;
        octets_inc_r[p] <= '0;
        aborts_inc_r[p] <= '0;
        aborts_r[p]     <= '0;
      end else begin
        frames_inc_r[p] <= FRAME_INC_W'(good_e) + FRAME_INC_W'(good_p);
        octets_inc_r[p] <= (good_e ? OCTET_INC_W'(done_bytes[p]) : '0)
                         + (good_p ? OCTET_INC_W'(done_bytes[NUM_PORTS+p]) : '0);
        aborts_inc_r[p] <= FRAME_INC_W'(bad_e) + FRAME_INC_W'(bad_p);
        aborts_r[p] <= aborts_r[p] + 32'(aborts_inc_r[p]);
      end
    end

    rbt_edit_counter #(
        .INC_W(FRAME_INC_W)
    ) u_frames (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_inc  (frames_inc_r[p]),
        .o_lo   (frames_lo[p]),
        .o_hi   (frames_hi[p]),
        .o_carry(frames_carry[p])
    );

    rbt_edit_counter #(
        .INC_W(OCTET_INC_W)
    ) u_octets (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_inc  (octets_inc_r[p]),
        .o_lo   (octets_lo[p]),
        .o_hi   (octets_hi[p]),
        .o_carry(octets_carry[p])
    );
  end

  // --------------------------------------------------------------------------
  // Register access
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    CFG_IDLE = 2'd0,
    CFG_EXEC = 2'd1,
    CFG_RSP  = 2'd2
  } cfg_state_e;

  cfg_state_e              cfg_state_r;
  cfg_state_e              cfg_state_nxt;
  cfg_req_t                req_r;
  logic                    rsp_err_r;
  logic                    rsp_err_nxt;
  logic       [      31:0] rsp_data_r;
  logic       [      31:0] rsp_data_nxt;
  logic                    init_done_r;
  logic       [      31:0] latch_r;
  logic       [  PORT_W:0] latch_tag_r;  // port and octets flag
  logic                    latch_valid_r;

  logic       [PORT_W-1:0] req_port;
  reg_e                    req_reg;
  logic                    req_mapped;
  logic                    req_stall;
  logic                    wr_untag;
  logic                    wr_pcp_map;
  logic                    latch_frames;
  logic                    latch_octets;

  assign req_port = req_r.addr[PORT_STRIDE_LG+:PORT_W];
  assign req_reg = reg_e'(req_r.addr[2+:REG_W]);
  assign req_mapped = (req_r.addr[CFG_ADDR_W-1:PORT_STRIDE_LG+PORT_W] == '0)
                   && (req_r.addr[1:0] == 2'b00)
                   && (req_r.addr[2+:REG_W] <= REG_W'(REG_ABORTS));

  // A low word is read only while its high word holds the last carry.
  always_comb begin
    req_stall = 1'b0;
    if (req_mapped && !req_r.write) begin
      if (req_reg == REG_FRAMES_LO) begin
        req_stall = frames_carry[req_port];
      end else if (req_reg == REG_OCTETS_LO) begin
        req_stall = octets_carry[req_port];
      end
    end
  end

  always_comb begin
    cfg_state_nxt = cfg_state_r;
    rsp_err_nxt   = rsp_err_r;
    rsp_data_nxt  = rsp_data_r;
    wr_untag      = 1'b0;
    wr_pcp_map    = 1'b0;
    latch_frames  = 1'b0;
    latch_octets  = 1'b0;

    unique case (cfg_state_r)
      CFG_IDLE: begin
        if (i_cfg_req.valid && init_done_r) begin
          cfg_state_nxt = CFG_EXEC;
        end
      end

      CFG_EXEC: begin
        rsp_err_nxt  = 1'b0;
        rsp_data_nxt = '0;
        if (!req_mapped) begin
          rsp_err_nxt = 1'b1;
        end else if (req_r.write) begin
          if (req_reg == REG_UNTAG) begin
            wr_untag = 1'b1;
          end else if (req_reg == REG_PCP_MAP) begin
            wr_pcp_map = 1'b1;
          end else begin
            rsp_err_nxt = 1'b1;
          end
        end else begin
          unique case (req_reg)
            REG_UNTAG: begin
              rsp_data_nxt[VID_W-1:0]    = untag_vid_r[req_port];
              rsp_data_nxt[UNTAG_EN_BIT] = untag_en_r[req_port];
            end
            REG_PCP_MAP: rsp_data_nxt[PCP_MAP_W-1:0] = pcp_map_r[req_port];
            REG_FRAMES_LO: begin
              rsp_data_nxt = frames_lo[req_port];
              latch_frames = 1'b1;
            end
            REG_FRAMES_HI:
            rsp_data_nxt = (latch_valid_r && (latch_tag_r == {1'b0, req_port})) ?
                latch_r : frames_hi[req_port];
            REG_OCTETS_LO: begin
              rsp_data_nxt = octets_lo[req_port];
              latch_octets = 1'b1;
            end
            REG_OCTETS_HI:
            rsp_data_nxt = (latch_valid_r && (latch_tag_r == {1'b1, req_port})) ?
                latch_r : octets_hi[req_port];
            REG_ABORTS: rsp_data_nxt = aborts_r[req_port];
            default: rsp_err_nxt = 1'b1;
          endcase
        end
        cfg_state_nxt = CFG_RSP;
        if (req_stall) begin
          cfg_state_nxt = CFG_EXEC;
          wr_untag      = 1'b0;
          wr_pcp_map    = 1'b0;
          latch_frames  = 1'b0;
          latch_octets  = 1'b0;
        end
      end

      CFG_RSP: begin
        cfg_state_nxt = CFG_IDLE;
      end

      default: begin
        cfg_state_nxt = CFG_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_state_r   <= CFG_IDLE;
      req_r         <= '0;
      rsp_err_r     <= 1'b0;
      rsp_data_r    <= '0;
      init_done_r   <= 1'b0;
      latch_r       <= '0;
      latch_tag_r   <= '0;
      latch_valid_r <= 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        untag_en_r[p]  <= UNTAG_RESET[UNTAG_EN_BIT];
        untag_vid_r[p] <= UNTAG_RESET[VID_W-1:0];
        pcp_map_r[p]   <= PCP_MAP_RESET[PCP_MAP_W-1:0];
      end
    end else begin
      cfg_state_r <= cfg_state_nxt;
      rsp_err_r   <= rsp_err_nxt;
      rsp_data_r  <= rsp_data_nxt;
      init_done_r <= 1'b1;
      if ((cfg_state_r == CFG_IDLE) && i_cfg_req.valid) begin
        req_r <= i_cfg_req;
      end
      if (wr_untag) begin
        untag_en_r[req_port]  <= req_r.wdata[UNTAG_EN_BIT];
        untag_vid_r[req_port] <= req_r.wdata[VID_W-1:0];
      end
      if (wr_pcp_map) begin
        pcp_map_r[req_port] <= req_r.wdata[PCP_MAP_W-1:0];
      end
      // one latch for the window, taken by the last low-word read
      if (latch_frames) begin
        latch_r       <= frames_hi[req_port];
        latch_tag_r   <= {1'b0, req_port};
        latch_valid_r <= 1'b1;
      end
      if (latch_octets) begin
        latch_r       <= octets_hi[req_port];
        latch_tag_r   <= {1'b1, req_port};
        latch_valid_r <= 1'b1;
      end
    end
  end

  assign o_init_done     = init_done_r;
  assign o_cfg_rsp.ready = (cfg_state_r == CFG_RSP);
  assign o_cfg_rsp.err   = (cfg_state_r == CFG_RSP) && rsp_err_r;
  assign o_cfg_rsp.rdata = (cfg_state_r == CFG_RSP) ? rsp_data_r : '0;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_cfg_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cfg_state_r != CFG_IDLE) |-> i_cfg_req.valid && (i_cfg_req == req_r));
  a_cfg_ready_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg_rsp.ready |=> !o_cfg_rsp.ready);
  if (!PREEMPT_EN) begin : g_a_no_preempt
    a_no_preempt_words :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rd_valid[NUM_CHANNELS-1:NUM_PORTS] == '0);
  end
`endif

endmodule
