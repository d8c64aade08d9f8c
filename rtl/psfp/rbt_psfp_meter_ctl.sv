// ============================================================================
// rbt_psfp_meter_ctl.sv : meter register access and initialization sweep
// ============================================================================
module rbt_psfp_meter_ctl
  import rbt_pkg::*;
  import rbt_psfp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_req_valid,
    input logic i_frame_busy,

    output logic     o_init_done,
    input  ctl_req_t i_ctl_req,
    output cfg_rsp_t o_ctl_rsp,

    // table access
    output logic                     o_read,
    input  meter_cfg_t               i_cfg_rd_data,
    input  logic                     i_red_rd,
    output logic                     o_cfg_wr_en,
    output logic       [METER_W-1:0] o_cfg_wr_addr,
    output meter_cfg_t               o_cfg_wr_data,

    // bucket fill through the write stage
    output logic      o_fill_valid,
    output meter_wr_t o_fill
);

  typedef enum logic [2:0] {
    CTL_SWEEP,
    CTL_IDLE,
    CTL_DATA,
    CTL_FILL,
    CTL_DONE
  } ctl_state_e;

  ctl_state_e               ctl_state_r;
  ctl_state_e               ctl_state_nxt;
  logic       [METER_W-1:0] sweep_index_r;
  logic                     init_done_r;
  cfg_rsp_t                 rsp_r;
  cfg_rsp_t                 rsp_nxt;
  meter_wr_t                fill_r;
  meter_wr_t                fill_nxt;
  meter_cfg_t               cfg_merged;

  assign o_read = (ctl_state_r == CTL_IDLE) && i_ctl_req.valid && !i_req_valid
                 && (i_ctl_req.sel <= SEL_METER_CFG);

  always_comb begin
    cfg_merged = i_cfg_rd_data;
    case (i_ctl_req.sel)
      SEL_CIR: cfg_merged.cir = i_ctl_req.wdata;
      SEL_CBS: cfg_merged.cbs = i_ctl_req.wdata[BURST_W-1:0];
      SEL_EIR: cfg_merged.eir = i_ctl_req.wdata;
      SEL_EBS: cfg_merged.ebs = i_ctl_req.wdata[BURST_W-1:0];
      default: begin
        cfg_merged.coupling     = i_ctl_req.wdata[0];
        cfg_merged.color_aware  = i_ctl_req.wdata[1];
        cfg_merged.drop_yellow  = i_ctl_req.wdata[2];
        cfg_merged.mark_all_red = i_ctl_req.wdata[3];
      end
    endcase
  end

  always_comb begin
    ctl_state_nxt = ctl_state_r;
    rsp_nxt       = '0;
    fill_nxt      = fill_r;
    o_cfg_wr_en   = 1'b0;
    o_cfg_wr_addr = i_ctl_req.index[METER_W-1:0];
    o_cfg_wr_data = cfg_merged;

    case (ctl_state_r)
      CTL_SWEEP: begin
        o_cfg_wr_en = 1'b1;
        o_cfg_wr_addr = sweep_index_r;
        o_cfg_wr_data = '0;
        fill_nxt = '{
            valid: 1'b1,
            meter: sweep_index_r + 1'b1,
            en_committed: 1'b1,
            en_excess: 1'b1,
            en_red: 1'b1,
            en_stamp: 1'b1,
            default: '0
        };
        if (sweep_index_r == METER_W'(NUM_METERS - 1)) begin
          ctl_state_nxt = CTL_IDLE;
        end
      end

      CTL_IDLE: begin
        if (i_ctl_req.valid) begin
          if (i_ctl_req.sel > SEL_METER_CFG) begin
            rsp_nxt       = '{ready: 1'b1, err: 1'b1, rdata: '0};
            ctl_state_nxt = CTL_DONE;
          end else if (o_read) begin
            ctl_state_nxt = CTL_DATA;
          end
        end
      end

      CTL_DATA: begin
        if (!i_ctl_req.write) begin
          rsp_nxt.ready = 1'b1;
          case (i_ctl_req.sel)
            SEL_CIR: rsp_nxt.rdata = i_cfg_rd_data.cir;
            SEL_CBS: rsp_nxt.rdata = 32'(i_cfg_rd_data.cbs);
            SEL_EIR: rsp_nxt.rdata = i_cfg_rd_data.eir;
            SEL_EBS: rsp_nxt.rdata = 32'(i_cfg_rd_data.ebs);
            default: begin
              rsp_nxt.rdata = {
                27'h0,
                i_red_rd,
                i_cfg_rd_data.mark_all_red,
                i_cfg_rd_data.drop_yellow,
                i_cfg_rd_data.color_aware,
                i_cfg_rd_data.coupling
              };
            end
          endcase
          ctl_state_nxt = CTL_DONE;
        end else begin
          o_cfg_wr_en           = 1'b1;
          fill_nxt              = '0;
          fill_nxt.valid        = 1'b1;
          fill_nxt.meter        = i_ctl_req.index[METER_W-1:0];
          fill_nxt.committed    = {i_ctl_req.wdata[BURST_W-1:0], FRAC_W'(0)};
          fill_nxt.excess       = {i_ctl_req.wdata[BURST_W-1:0], FRAC_W'(0)};
          fill_nxt.en_committed = (i_ctl_req.sel == SEL_CBS);
          fill_nxt.en_excess    = (i_ctl_req.sel == SEL_EBS);
          fill_nxt.en_red       = (i_ctl_req.sel == SEL_METER_CFG) && !i_ctl_req.wdata[4];
          if (fill_nxt.en_committed || fill_nxt.en_excess || fill_nxt.en_red) begin
            ctl_state_nxt = CTL_FILL;
          end else begin
            rsp_nxt.ready = 1'b1;
            ctl_state_nxt = CTL_DONE;
          end
        end
      end

      CTL_FILL: begin
        if (!i_frame_busy) begin
          rsp_nxt.ready = 1'b1;
          ctl_state_nxt = CTL_DONE;
        end
      end

      default: begin
        ctl_state_nxt = CTL_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_state_r <= CTL_SWEEP;
      sweep_index_r <= '0;
      init_done_r <= 1'b0;
      rsp_r <= '0;
      fill_r <= '{
          valid: 1'b1,
          en_committed: 1'b1,
          en_excess: 1'b1,
          en_red: 1'b1,
          en_stamp: 1'b1,
          default: '0
      };
    end else begin
      ctl_state_r   <= ctl_state_nxt;
      sweep_index_r <= sweep_index_r + METER_W'(ctl_state_r == CTL_SWEEP);
      init_done_r   <= init_done_r || (ctl_state_r == CTL_SWEEP && ctl_state_nxt == CTL_IDLE);
      rsp_r         <= rsp_nxt;
      fill_r        <= fill_nxt;
    end
  end



  assign o_ctl_rsp    = rsp_r;
  assign o_init_done  = init_done_r;
  assign o_fill_valid = (ctl_state_r == CTL_SWEEP) || (ctl_state_r == CTL_FILL);
  assign o_fill       = fill_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_frame_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctl_state_r == CTL_SWEEP |-> !i_req_valid);
  a_rsp_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ctl_rsp.ready |=> !o_ctl_rsp.ready);
`endif

endmodule
