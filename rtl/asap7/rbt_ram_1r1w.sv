// ============================================================================
// rbt_ram_1r1w.sv : one-read one-write RAM, ASAP7 macro view
// ============================================================================
module rbt_ram_1r1w #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  // --------------------------------------------------------------------------
  // Macro choice
  // --------------------------------------------------------------------------
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam int unsigned NUM_KINDS = 3;

  typedef enum int unsigned {
    KIND_128X64,
    KIND_64X64,
    KIND_32X46
  } kind_e;

  // Shape and area (um2 times 1000, Liberty) of each fakeregfile macro
  function automatic int unsigned kind_depth(input int unsigned kind);
    case (kind)
      KIND_128X64: return 128;
      KIND_64X64:  return 64;
      default:     return 32;
    endcase
  endfunction

  function automatic int unsigned kind_width(input int unsigned kind);
    case (kind)
      KIND_32X46: return 46;
      default:    return 64;
    endcase
  endfunction

  function automatic longint unsigned kind_area(input int unsigned kind);
    case (kind)
      KIND_128X64: return 275188;
      KIND_64X64:  return 229324;
      default:     return 82413;
    endcase
  endfunction

  // Every macro also costs its halo and pin access, so at equal area the
  // fewer and larger macros win.
  localparam longint unsigned MACRO_OVERHEAD = 50000;

  function automatic int unsigned tiles(input int unsigned kind);
    return ((DEPTH + kind_depth(kind) - 1) / kind_depth(kind)) *
        ((WIDTH + kind_width(kind) - 1) / kind_width(kind));
  endfunction

  function automatic int unsigned best_kind();
    int unsigned     best;
    longint unsigned best_area;
    longint unsigned area;
    best      = 0;
    best_area = longint'(tiles(0)) * (kind_area(0) + MACRO_OVERHEAD);
    for (int unsigned kind = 1; kind < NUM_KINDS; kind++) begin
      area = longint'(tiles(kind)) * (kind_area(kind) + MACRO_OVERHEAD);
      if (area < best_area) begin
        best      = kind;
        best_area = area;
      end
    end
    return best;
  endfunction

  localparam int unsigned KIND = best_kind();
  localparam int unsigned M_DEPTH = kind_depth(KIND);
  localparam int unsigned M_WIDTH = kind_width(KIND);
  localparam int unsigned M_ADDR_W = $clog2(M_DEPTH);
  localparam int unsigned ROWS = (DEPTH + M_DEPTH - 1) / M_DEPTH;
  localparam int unsigned COLS = (WIDTH + M_WIDTH - 1) / M_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned LOW_W = (ADDR_W < M_ADDR_W) ? ADDR_W : M_ADDR_W;

  if (DEPTH * WIDTH <= MACRO_MIN_BITS) begin : g_flops

    // ------------------------------------------------------------------------
    // Small array in flip-flops
    // ------------------------------------------------------------------------
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem[i_wr_addr] <= i_wr_data;
      end
      if (i_rd_en) begin
        o_rd_data <= mem[i_rd_addr];
      end
    end

  end else begin : g_macros

    // ------------------------------------------------------------------------
    // Macro tiles
    // ------------------------------------------------------------------------
    logic [    M_ADDR_W-1:0]                   wr_macro_addr;
    logic [    M_ADDR_W-1:0]                   rd_macro_addr;
    logic [       ROW_W-1:0]                   wr_row;
    logic [       ROW_W-1:0]                   rd_row;
    logic [       ROW_W-1:0]                   read_row_r;
    logic [COLS*M_WIDTH-1:0]                   wdata;
    // Columns past WIDTH in the last macro are written with zero and never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [        ROWS-1:0][COLS*M_WIDTH-1:0] rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wr_macro_addr = M_ADDR_W'(i_wr_addr[LOW_W-1:0]);
    assign rd_macro_addr = M_ADDR_W'(i_rd_addr[LOW_W-1:0]);
    assign wdata         = (COLS * M_WIDTH)'(i_wr_data);

    if (ROWS > 1) begin : g_row
      assign wr_row = ROW_W'(i_wr_addr[ADDR_W-1:M_ADDR_W]);
      assign rd_row = ROW_W'(i_rd_addr[ADDR_W-1:M_ADDR_W]);
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    // The row of the last read steers the output, which holds like the macros.
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        read_row_r <= rd_row;
      end
    end

    assign o_rd_data = rdata[read_row_r][WIDTH-1:0];

    for (genvar r = 0; r < ROWS; r++) begin : g_rows
      logic write;
      logic read;

      assign write = i_wr_en && (wr_row == ROW_W'(r));
      assign read  = i_rd_en && (rd_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_cols
        case (KIND)
          KIND_128X64: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (i_clk),
                .wclk     (i_clk),
                .ren_in   (read),
                .wen_in   (write),
                .raddr_in (rd_macro_addr),
                .waddr_in (wr_macro_addr),
                .wdata_in (wdata[c*M_WIDTH+:M_WIDTH]),
                .wmask_in ({M_WIDTH{1'b1}}),
                .rdata_out(rdata[r][c*M_WIDTH+:M_WIDTH])
            );
          end
          KIND_64X64: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (i_clk),
                .wclk     (i_clk),
                .ren_in   (read),
                .wen_in   (write),
                .raddr_in (rd_macro_addr),
                .waddr_in (wr_macro_addr),
                .wdata_in (wdata[c*M_WIDTH+:M_WIDTH]),
                .wmask_in ({M_WIDTH{1'b1}}),
                .rdata_out(rdata[r][c*M_WIDTH+:M_WIDTH])
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (i_clk),
                .wclk     (i_clk),
                .ren_in   (read),
                .wen_in   (write),
                .raddr_in (rd_macro_addr),
                .waddr_in (wr_macro_addr),
                .wdata_in (wdata[c*M_WIDTH+:M_WIDTH]),
                .wmask_in ({M_WIDTH{1'b1}}),
                .rdata_out(rdata[r][c*M_WIDTH+:M_WIDTH])
            );
          end
        endcase
      end
    end

  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_wr_range :
  assert property (@(posedge i_clk) i_wr_en |-> (32'(i_wr_addr) < DEPTH));
  a_rd_range :
  assert property (@(posedge i_clk) i_rd_en |-> (32'(i_rd_addr) < DEPTH));
`endif

endmodule
