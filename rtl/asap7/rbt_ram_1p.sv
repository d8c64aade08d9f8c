// ============================================================================
// rbt_ram_1p.sv : one-port RAM, ASAP7 macro view
// ============================================================================
module rbt_ram_1p #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = $clog2(DEPTH),
    parameter bit          STAGE  = 1'b0
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // --------------------------------------------------------------------------
  // Macro choice
  // --------------------------------------------------------------------------
  // Arrays of more than 2,048 bits take macros. From there on one macro is
  // smaller than the flip-flops and their read multiplexer, even with most
  // of its columns unused.
  localparam int unsigned MACRO_MIN_BITS = 2048;
  localparam int unsigned NUM_KINDS = 9;

  typedef enum int unsigned {
    KIND_256X256,
    KIND_2048X39,
    KIND_64X256,
    KIND_128X64,
    KIND_256X32,
    KIND_256X34,
    KIND_64X28,
    KIND_64X25,
    KIND_64X21
  } kind_e;

  // Shape and area (um2 times 1000, Liberty) of each fakeram7 macro
  function automatic int unsigned kind_depth(input int unsigned kind);
    case (kind)
      KIND_256X256: return 256;
      KIND_2048X39: return 2048;
      KIND_128X64:  return 128;
      KIND_256X32:  return 256;
      KIND_256X34:  return 256;
      default:      return 64;
    endcase
  endfunction

  function automatic int unsigned kind_width(input int unsigned kind);
    case (kind)
      KIND_256X256: return 256;
      KIND_2048X39: return 39;
      KIND_64X256:  return 256;
      KIND_128X64:  return 64;
      KIND_256X32:  return 32;
      KIND_256X34:  return 34;
      KIND_64X28:   return 28;
      KIND_64X25:   return 25;
      default:      return 21;
    endcase
  endfunction

  function automatic longint unsigned kind_area(input int unsigned kind);
    case (kind)
      KIND_256X256: return 2751883;
      KIND_2048X39: return 3353857;
      KIND_64X256:  return 1517411;
      KIND_128X64:  return 343985;
      KIND_256X32:  return 343985;
      KIND_256X34:  return 365484;
      KIND_64X28:   return 75247;
      KIND_64X25:   return 67185;
      default:      return 56435;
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
    logic [ WIDTH-1:0] mem   [DEPTH];
    logic              en;
    logic              we;
    logic [ADDR_W-1:0] addr;
    logic [ WIDTH-1:0] wdata;

    if (STAGE) begin : g_stage
      always_ff @(posedge i_clk) begin
        en    <= i_en;
        we    <= i_we;
        addr  <= i_addr;
        wdata <= i_wdata;
      end
    end else begin : g_direct
      assign en    = i_en;
      assign we    = i_we;
      assign addr  = i_addr;
      assign wdata = i_wdata;
    end

    always_ff @(posedge i_clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          o_rdata <= mem[addr];
        end
      end
    end

  end else begin : g_macros

    // ------------------------------------------------------------------------
    // Macro tiles
    // ------------------------------------------------------------------------
    logic [    M_ADDR_W-1:0]                   macro_addr;
    logic [       ROW_W-1:0]                   row;
    logic [COLS*M_WIDTH-1:0]                   wdata;
    // Columns past WIDTH in the last macro are written with zero and never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [        ROWS-1:0][COLS*M_WIDTH-1:0] rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    // What the macros of each row see
    logic [        ROWS-1:0]                   enable;
    logic [        ROWS-1:0]                   write;
    logic [        ROWS-1:0][    M_ADDR_W-1:0] row_addr;
    logic [        ROWS-1:0][COLS*M_WIDTH-1:0] row_wdata;
    // A single row needs no output select.
    /* verilator lint_off UNUSEDSIGNAL */
    logic                                      read_any;
    logic [       ROW_W-1:0]                   read_row;
    /* verilator lint_on UNUSEDSIGNAL */

    assign macro_addr = M_ADDR_W'(i_addr[LOW_W-1:0]);
    assign wdata      = (COLS * M_WIDTH)'(i_wdata);

    if (ROWS > 1) begin : g_row
      assign row = ROW_W'(i_addr[ADDR_W-1:M_ADDR_W]);
    end else begin : g_one_row
      assign row = '0;
    end

    if (STAGE) begin : g_stage

      // ----------------------------------------------------------------------
      // Input stage
      // ----------------------------------------------------------------------
      // Every row has its own copy of the enables and address, and every
      // DATA_ROWS rows share one copy of the write data, so that no register
      // drives more than a few macro pins. The keep attribute stops synthesis
      // from joining the copies again.
      (* keep *)logic [       ROWS-1:0]                   enable_r;
      (* keep *)logic [       ROWS-1:0]                   write_r;
      (* keep *)logic [       ROWS-1:0][    M_ADDR_W-1:0] addr_r;
      (* keep *)logic [DATA_COPIES-1:0][COLS*M_WIDTH-1:0] wdata_r;
      logic                                     read_any_r;
      logic [      ROW_W-1:0]                   read_row_q;

      always_ff @(posedge i_clk) begin
        for (int r = 0; r < ROWS; r++) begin
          enable_r[r] <= i_en && (row == ROW_W'(r));
          write_r[r]  <= i_we;
          addr_r[r]   <= macro_addr;
        end
        for (int copy = 0; copy < DATA_COPIES; copy++) begin
          wdata_r[copy] <= wdata;
        end
        read_any_r <= i_en && !i_we;
        read_row_q <= row;
      end

      for (genvar r = 0; r < ROWS; r++) begin : g_fan
        assign enable[r]    = enable_r[r];
        assign write[r]     = write_r[r];
        assign row_addr[r]  = addr_r[r];
        assign row_wdata[r] = wdata_r[r/DATA_ROWS];
      end

      assign read_any = read_any_r;
      assign read_row = read_row_q;

    end else begin : g_direct

      for (genvar r = 0; r < ROWS; r++) begin : g_fan
        assign enable[r]    = i_en && (row == ROW_W'(r));
        assign write[r]     = i_we;
        assign row_addr[r]  = macro_addr;
        assign row_wdata[r] = wdata;
      end

      assign read_any = i_en && !i_we;
      assign read_row = row;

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
          .o_rdata   (o_rdata)
      );
    end else begin : g_one_select
      assign o_rdata = rdata[0][WIDTH-1:0];
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_rows
      for (genvar c = 0; c < COLS; c++) begin : g_cols
        case (KIND)
          KIND_256X256: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (enable[r]),
                .we_in  (write[r]),
                .addr_in(row_addr[r]),
                .wd_in  (row_wdata[r][c*M_WIDTH+:M_WIDTH]),
                .rd_out (rdata[r][c*M_WIDTH+:M_WIDTH])
            );
          end
          KIND_2048X39: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (i_clk),
                .ce_in  (enable[r]),
                .we_in  (write[r]),
                .addr_in(row_addr[r]),
                .wd_in  (row_wdata[r][c*M_WIDTH+:M_WIDTH]),
                .rd_out (rdata[r][c*M_WIDTH+:M_WIDTH])
            );
          end
          KIND_64X256: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (i_clk),
                .ce_in  (enable[r]),
                .we_in  (write[r]),
                .addr_in(row_addr[r]),
                .wd_in  (row_wdata[r][c*M_WIDTH+:M_WIDTH]),
                .rd_out (rdata[r][c*M_WIDTH+:M_WIDTH])
            );
          end
          KIND_128X64: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (i_clk),
                .ce_in  (enable[r]),
                .we_in  (write[r]),
                .addr_in(row_addr[r]),
                .wd_in  (row_wdata[r][c*M_WIDTH+:M_WIDTH]),
                .rd_out (rdata[r][c*M_WIDTH+:M_WIDTH])
            );
          end
          KIND_256X32: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (enable[r]),
                .we_in  (write[r]),
                .addr_in(row_addr[r]),
                .wd_in  (row_wdata[r][c*M_WIDTH+:M_WIDTH]),
                .rd_out (rdata[r][c*M_WIDTH+:M_WIDTH])
            );
          end
          KIND_256X34: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (i_clk),
                .ce_in  (enable[r]),
                .we_in  (write[r]),
                .addr_in(row_addr[r]),
                .wd_in  (row_wdata[r][c*M_WIDTH+:M_WIDTH]),
                .rd_out (rdata[r][c*M_WIDTH+:M_WIDTH])
            );
          end
          KIND_64X28: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (i_clk),
                .ce_in  (enable[r]),
                .we_in  (write[r]),
                .addr_in(row_addr[r]),
                .wd_in  (row_wdata[r][c*M_WIDTH+:M_WIDTH]),
                .rd_out (rdata[r][c*M_WIDTH+:M_WIDTH])
            );
          end
          KIND_64X25: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (i_clk),
                .ce_in  (enable[r]),
                .we_in  (write[r]),
                .addr_in(row_addr[r]),
                .wd_in  (row_wdata[r][c*M_WIDTH+:M_WIDTH]),
                .rd_out (rdata[r][c*M_WIDTH+:M_WIDTH])
            );
          end
          default:
          begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (i_clk),
                .ce_in  (enable[r]),
                .we_in  (write[r]),
                .addr_in(row_addr[r]),
                .wd_in  (row_wdata[r][c*M_WIDTH+:M_WIDTH]),
                .rd_out (rdata[r][c*M_WIDTH+:M_WIDTH])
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
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH));
`endif

endmodule
