// ============================================================================
// rbt_buf_pkg.sv : buffer-internal formats and sizes
// ============================================================================
package rbt_buf_pkg;
  import rbt_pkg::*;

  // --------------------------------------------------------------------------
  // Data store geometry
  // --------------------------------------------------------------------------
  localparam int unsigned NUM_BANKS = 32;
  localparam int unsigned BANK_W = 5;
  localparam int unsigned BANK_DEPTH = 256;
  localparam int unsigned ROW_W = 8;
  localparam int unsigned LINE_ADDR_W = CELL_W + 2;
  localparam int unsigned LINE_BYTES = LINE_W / 8;
  localparam int unsigned LINE_SEL_W = 2;  // line in cell
  localparam int unsigned FRAME_CELLS_W = 4;  // 0 to 12 cells
  localparam int unsigned FRAME_LINES_W = 6;  // 0 to 48 lines
  localparam int unsigned MAX_FRAME_LINES = MAX_FRAME_CELLS * LINES_PER_CELL;
  localparam int unsigned COPIES_W = 4;  // 0 to 8 copies

  // --------------------------------------------------------------------------
  // Per-port queue class of a frame
  // --------------------------------------------------------------------------
  typedef logic [NUM_PORTS-1:0][CLASS_W-1:0] qclass_t;

  // Admission result kept per frame for the enqueue stage
  typedef struct packed {
    logic [NUM_PORTS-1:0]   demote;
    qclass_t                qclass;
    logic [NUM_CLASSES-1:0] charge;  // classes holding cells for the frame
  } meta_t;

  // Descriptor RAM word
  typedef struct packed {
    desc_t                  desc;
    qclass_t                qclass;
    logic [NUM_CLASSES-1:0] charge;
  } desc_word_t;

  // Frame waiting to be linked into its queues
  typedef struct packed {
    logic [CELL_W-1:0]    frame;
    logic [NUM_PORTS-1:0] mask;
    qclass_t              qclass;
    logic [LEN_W-1:0]     length;     // 0 for a cut-through frame
    logic [VID_W-1:0]     vid;
    logic                 seq_valid;
    logic                 cut;
    logic [PORT_W-1:0]    port;       // ingress port
  } job_t;

  // Queue node contents
  typedef struct packed {
    logic [CELL_W-1:0] frame;
    logic [LEN_W-1:0]  length;
    logic [VID_W-1:0]  vid;
    logic              seq_valid;
    logic              cut;
    logic [PORT_W-1:0] port;
  } node_t;

  // Release information kept with the reference count
  typedef struct packed {
    logic [NUM_CLASSES-1:0]   charge;
    logic [FRAME_CELLS_W-1:0] cells;   // cells charged to each class
    logic                     cut;
    logic [PORT_W-1:0]        port;
  } release_t;

  typedef struct packed {
    logic [COPIES_W-1:0] count;
    release_t            info;
  } ref_t;

  typedef struct packed {
    logic [CELL_W-1:0] frame;
    release_t          info;
  } free_t;

  // Copy finished by a reader
  typedef struct packed {
    logic [CELL_W-1:0]  frame;
    logic [NODE_W-1:0]  node;
    logic [CLASS_W-1:0] tclass;
  } done_t;

  // Chain record written when the writer closes a frame
  typedef struct packed {
    logic [CELL_W-1:0]        tail;
    logic [FRAME_CELLS_W-1:0] cells;
  } chain_t;

  // Writer progress of the cut-through frame of an ingress port
  typedef struct packed {
    logic                     active;
    logic [CELL_W-1:0]        frame;
    logic [FRAME_LINES_W-1:0] lines;   // lines written
    logic [LEN_W-1:0]         bytes;   // bytes written
    logic                     done;    // last line written
    logic                     ended;   // END event seen
    logic                     drop;    // END asked for an abort
  } progress_t;

  // One line in a reader FIFO
  typedef struct packed {
    logic [LINE_W-1:0]   data;
    logic                two;      // upper word valid
    logic                first;
    logic                last;
    logic [WBYTES_W-1:0] bytes;    // valid bytes of the last word
    logic                aborted;
    logic                discard;  // copy ended before its first word, nothing sent
    logic                hold;     // upper word waits for the QMAX_SDU decision
  } rd_line_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic logic [FRAME_CELLS_W-1:0] cells_of(input logic [LEN_W-1:0] length);
    logic [LEN_W:0] rounded;
    rounded = {1'b0, length} + (LEN_W + 1)'(CELL_BYTES - 1);
    return FRAME_CELLS_W'(rounded >> $clog2(CELL_BYTES));
  endfunction

  function automatic logic [FRAME_LINES_W-1:0] lines_of(input logic [LEN_W-1:0] length);
    logic [LEN_W:0] rounded;
    rounded = {1'b0, length} + (LEN_W + 1)'(LINE_BYTES - 1);
    return FRAME_LINES_W'(rounded >> $clog2(LINE_BYTES));
  endfunction

  function automatic logic [COPIES_W-1:0] count_ports(input logic [NUM_PORTS-1:0] mask);
    logic [COPIES_W-1:0] total;
    total = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      total = total + COPIES_W'(mask[p]);
    end
    return total;
  endfunction

endpackage
