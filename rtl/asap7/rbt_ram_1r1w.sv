// ============================================================================
// rbt_ram_1r1w.sv : one-read one-write RAM, ASAP7 macro view
// ============================================================================
module rbt_ram_1r1w #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = $clog2(DEPTH),
    parameter bit          STAGE  = 1'b0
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
  // Arrays of more than 2,048 bits take macros. From there on one macro is
  // smaller than the flip-flops and their read multiplexer, even with most
  // of its columns unused.
  localparam int unsigned MACRO_MIN_BITS = 2048;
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
  localparam int unsigned DATA_ROWS = 4;
  localparam int unsigned DATA_COPIES = (ROWS + DATA_ROWS - 1) / DATA_ROWS;
  localparam int unsigned SELECT_BITS = 16;

  if (DEPTH * WIDTH <= MACRO_MIN_BITS) begin : g_flops

    // ------------------------------------------------------------------------
    // Small array in flip-flops
    // ------------------------------------------------------------------------
    logic [ WIDTH-1:0] mem     [DEPTH];
    logic              wr_en;
    logic [ADDR_W-1:0] wr_addr;
    logic [ WIDTH-1:0] wr_data;
    logic              rd_en;
    logic [ADDR_W-1:0] rd_addr;

    if (STAGE) begin : g_stage
      always_ff @(posedge i_clk) begin
        wr_en   <= i_wr_en;
        wr_addr <= i_wr_addr;
        wr_data <= i_wr_data;
        rd_en   <= i_rd_en;
        rd_addr <= i_rd_addr;
      end
    end else begin : g_direct
      assign wr_en   = i_wr_en;
      assign wr_addr = i_wr_addr;
      assign wr_data = i_wr_data;
      assign rd_en   = i_rd_en;
      assign rd_addr = i_rd_addr;
    end

    always_ff @(posedge i_clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        o_rd_data <= mem[rd_addr];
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
    logic [COLS*M_WIDTH-1:0]                   wdata;
    // Columns past WIDTH in the last macro are written with zero and never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [        ROWS-1:0][COLS*M_WIDTH-1:0] rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    // What the macros of each row see
    logic [        ROWS-1:0]                   write;
    logic [        ROWS-1:0]                   read;
    logic [        ROWS-1:0][    M_ADDR_W-1:0] row_waddr;
    logic [        ROWS-1:0][    M_ADDR_W-1:0] row_raddr;
    logic [        ROWS-1:0][COLS*M_WIDTH-1:0] row_wdata;
    // A single row needs no output select.
    /* verilator lint_off UNUSEDSIGNAL */
    logic                                      read_any;
    logic [       ROW_W-1:0]                   read_row;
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

    if (STAGE) begin : g_stage

      // ----------------------------------------------------------------------
      // Input stage
      // ----------------------------------------------------------------------
      // Every row has its own copy of the enables and addresses, and every
      // DATA_ROWS rows share one copy of the write data, so that no register
      // drives more than a few macro pins. The keep attribute stops synthesis
      // from joining the copies again.
      (* keep *)logic [       ROWS-1:0]                   write_r;
      (* keep *)logic [       ROWS-1:0]                   read_r;
      (* keep *)logic [       ROWS-1:0][    M_ADDR_W-1:0] waddr_r;
      (* keep *)logic [       ROWS-1:0][    M_ADDR_W-1:0] raddr_r;
      (* keep *)logic [DATA_COPIES-1:0][COLS*M_WIDTH-1:0] wdata_r;
      logic                                     read_any_r;
      logic [      ROW_W-1:0]                   read_row_q;

      always_ff @(posedge i_clk) begin
        for (int r = 0; r < ROWS; r++) begin
          write_r[r] <= i_wr_en && (wr_row == ROW_W'(r));
          read_r[r]  <= i_rd_en && (rd_row == ROW_W'(r));
          waddr_r[r] <= wr_macro_addr;
          raddr_r[r] <= rd_macro_addr;
        end
        for (int copy = 0; copy < DATA_COPIES; copy++) begin
          wdata_r[copy] <= wdata;
        end
        read_any_r <= i_rd_en;
        read_row_q <= rd_row;
      end

      for (genvar r = 0; r < ROWS; r++) begin : g_fan
        assign write[r]     = write_r[r];
        assign read[r]      = read_r[r];
        assign row_waddr[r] = waddr_r[r];
        assign row_raddr[r] = raddr_r[r];
        assign row_wdata[r] = wdata_r[r/DATA_ROWS];
      end

      assign read_any = read_any_r;
      assign read_row = read_row_q;

    end else begin : g_direct

      for (genvar r = 0; r < ROWS; r++) begin : g_fan
        assign write[r]     = i_wr_en && (wr_row == ROW_W'(r));
        assign read[r]      = i_rd_en && (rd_row == ROW_W'(r));
        assign row_waddr[r] = wr_macro_addr;
        assign row_raddr[r] = rd_macro_addr;
        assign row_wdata[r] = wdata;
      end

      assign read_any = i_rd_en;
      assign read_row = rd_row;

    end

    if (ROWS > 1) begin : g_select
      rbt_ram_select #(
          .WIDTH      (WIDTH),
          .ROWS       (ROWS),
          .ROW_WIDTH  (COLS * M_WIDTH),
          .SELECT_BITS(SELECT_BITS),
          .ROW_W      (ROW_W)
      ) u_select (
          .i_clk     (i_clk),
          .i_read    (read_any),
          .i_read_row(read_row),
          .i_rdata   (rdata),
          .o_rdata   (o_rd_data)
      );
    end else begin : g_one_select
      assign o_rd_data = rdata[0][WIDTH-1:0];
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_rows
      for (genvar c = 0; c < COLS; c++) begin : g_cols
        case (KIND)
          KIND_128X64: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (i_clk),
                .wclk     (i_clk),
                .ren_in   (read[r]),
                .wen_in   (write[r]),
                .raddr_in (row_raddr[r]),
                .waddr_in (row_waddr[r]),
                .wdata_in (row_wdata[r][c*M_WIDTH+:M_WIDTH]),
                .wmask_in ({M_WIDTH{1'b1}}),
                .rdata_out(rdata[r][c*M_WIDTH+:M_WIDTH])
            );
          end
          KIND_64X64: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (i_clk),
                .wclk     (i_clk),
                .ren_in   (read[r]),
                .wen_in   (write[r]),
                .raddr_in (row_raddr[r]),
                .waddr_in (row_waddr[r]),
                .wdata_in (row_wdata[r][c*M_WIDTH+:M_WIDTH]),
                .wmask_in ({M_WIDTH{1'b1}}),
                .rdata_out(rdata[r][c*M_WIDTH+:M_WIDTH])
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (i_clk),
                .wclk     (i_clk),
                .ren_in   (read[r]),
                .wen_in   (write[r]),
                .raddr_in (row_raddr[r]),
                .waddr_in (row_waddr[r]),
                .wdata_in (row_wdata[r][c*M_WIDTH+:M_WIDTH]),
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
