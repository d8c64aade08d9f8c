// ============================================================================
// rbt_pkg.sv : bridge-wide constants, formats and types
// ============================================================================
package rbt_pkg;

  // --------------------------------------------------------------------------
  // Geometry
  // --------------------------------------------------------------------------
  localparam int unsigned NUM_PORTS      = 8;
  localparam int unsigned PORT_W         = 3;
  localparam int unsigned NUM_FAST_PORTS = 2;  // ports 0 and 1 run at 10 Gb/s
  localparam int unsigned NUM_CLASSES    = 8;
  localparam int unsigned CLASS_W        = 3;
  localparam int unsigned NUM_QUEUES     = NUM_PORTS * NUM_CLASSES;
  localparam int unsigned QUEUE_W        = 6;
  localparam int unsigned NUM_CHANNELS   = 2 * NUM_PORTS;  // express 0..7, preemptable 8..15
  localparam int unsigned CHANNEL_W      = 4;

  // --------------------------------------------------------------------------
  // Client bus and internal words
  // --------------------------------------------------------------------------
  localparam int unsigned AXIS_W         = 64;
  localparam int unsigned KEEP_W         = AXIS_W / 8;
  localparam int unsigned WORD_W         = 128;
  localparam int unsigned WORD_BYTES     = WORD_W / 8;
  localparam int unsigned WBYTES_W       = 5;  // 1..16 valid bytes
  localparam int unsigned LINE_W         = 256;

  // --------------------------------------------------------------------------
  // Buffer
  // --------------------------------------------------------------------------
  localparam int unsigned CELL_BYTES     = 128;
  localparam int unsigned LINES_PER_CELL = 4;
  localparam int unsigned NUM_CELLS      = 2048;
  localparam int unsigned CELL_W         = 11;
  localparam int unsigned CELL_CNT_W     = 12;
  localparam int unsigned NUM_NODES      = 4096;
  localparam int unsigned NODE_W         = 12;
  localparam int unsigned NODE_CNT_W     = 13;
  localparam int unsigned MAX_FRAME_CELLS = 12;

  // --------------------------------------------------------------------------
  // Frame lengths (bytes, without FCS)
  // --------------------------------------------------------------------------
  localparam int unsigned LEN_W          = 11;
  localparam int unsigned MIN_RX_LEN     = 60;    // shorter frames are runts
  localparam int unsigned MAX_STORED_LEN = 1518;  // longer stored frames are oversize
  localparam int unsigned MIN_TX_LEN     = 60;    // shorter egress frames are padded
  localparam int unsigned WIRE_OVERHEAD  = 24;    // preamble 8, FCS 4, IFG 12

  // --------------------------------------------------------------------------
  // Tags
  // --------------------------------------------------------------------------
  localparam logic [15:0] TPID_CTAG      = 16'h8100;
  localparam logic [15:0] ETYPE_RTAG     = 16'hF1C1;
  localparam int unsigned CTAG_BYTES     = 4;
  localparam int unsigned RTAG_BYTES     = 6;
  localparam int unsigned VID_W          = 12;
  localparam int unsigned PCP_W          = 3;
  localparam int unsigned SEQ_W          = 16;

  // --------------------------------------------------------------------------
  // Streams and functions
  // --------------------------------------------------------------------------
  localparam int unsigned NUM_STREAMS    = 1024;
  localparam int unsigned HANDLE_W       = 10;
  localparam int unsigned NUM_METERS     = 256;
  localparam int unsigned METER_W        = 8;
  localparam int unsigned NUM_SGATES     = 64;
  localparam int unsigned SGATE_W        = 6;
  localparam int unsigned SGATE_LIST_LEN = 16;
  localparam int unsigned NUM_FRER_FN    = 256;
  localparam int unsigned FRER_FN_W      = 8;
  localparam int unsigned MAX_HISTORY    = 32;

  // --------------------------------------------------------------------------
  // Time and gate lists
  // --------------------------------------------------------------------------
  localparam int unsigned TIME_W         = 64;
  localparam int unsigned INTERVAL_W     = 32;
  localparam int unsigned LIST_LEN       = 128;
  localparam int unsigned LIST_IDX_W     = 7;

  // --------------------------------------------------------------------------
  // Register space: one 64 KiB window per unit, unit = address[19:16]
  // --------------------------------------------------------------------------
  localparam int unsigned CFG_ADDR_W     = 16;
  localparam int unsigned NUM_UNITS      = 8;

  typedef enum logic [2:0] {
    UNIT_GLOBAL  = 3'd0,
    UNIT_INGRESS = 3'd1,
    UNIT_PSFP    = 3'd2,
    UNIT_FRER    = 3'd3,
    UNIT_BUFFER  = 3'd4,
    UNIT_SCHED   = 3'd5,
    UNIT_EDIT    = 3'd6,
    UNIT_ADMIT   = 3'd7
  } unit_e;

  // Request is held until the unit answers with a one-cycle ready.
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [CFG_ADDR_W-1:0] addr;   // byte address in the window, word aligned
    logic [31:0]           wdata;
  } cfg_req_t;

  typedef struct packed {
    logic        ready;
    logic        err;     // answered as SLVERR
    logic [31:0] rdata;
  } cfg_rsp_t;

  // --------------------------------------------------------------------------
  // Receive words into the buffer write FIFOs
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [WORD_W-1:0]   data;   // byte 0 in bits 7:0
    logic                last;
    logic [WBYTES_W-1:0] bytes;  // valid bytes from byte 0, 16 except on last
  } wr_word_t;

  // --------------------------------------------------------------------------
  // Frame events
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    EVT_START   = 2'd0,  // header parsed and identified
    EVT_END     = 2'd1,  // tlast seen, length and error known
    EVT_RELEASE = 2'd2   // held frame leaves the recovery window
  } evt_kind_e;

  typedef enum logic [2:0] {
    DROP_NONE   = 3'd0,
    DROP_RX_ERR = 3'd1,  // FCS, runt, oversize, tkeep
    DROP_FILTER = 3'd2,  // filter blocked or stream gate closed
    DROP_SDU    = 3'd3,
    DROP_RED    = 3'd4,
    DROP_NOROOM = 3'd5,  // buffer cells or nodes
    DROP_FRER   = 3'd6   // duplicate or rogue
  } drop_e;

  typedef struct packed {
    evt_kind_e             kind;
    logic [PORT_W-1:0]     port;      // ingress port
    // identification, valid from START on
    logic                  hit;
    logic [HANDLE_W-1:0]   handle;
    logic [NUM_PORTS-1:0]  mask;      // egress ports, ingress port removed
    logic [VID_W-1:0]      vid;
    logic [PCP_W-1:0]      pcp;
    logic                  dei;
    logic [CLASS_W-1:0]    tclass;
    logic                  rtag;      // arrived with an R-TAG
    logic [SEQ_W-1:0]      seq_in;
    // completion, valid on END
    logic [LEN_W-1:0]      length;    // stored length
    // decisions of later stages
    drop_e                 drop;
    logic                  cut;       // cut through, enqueued at START
    logic [CELL_W-1:0]     frame;     // first cell, set by buffer admission
    logic                  seq_valid; // egress copies carry an R-TAG
    logic [SEQ_W-1:0]      seq;
    logic                  held;      // parked in a recovery window
  } evt_t;

  // --------------------------------------------------------------------------
  // Frame descriptor, indexed by first cell
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [LEN_W-1:0]     length;
    logic [NUM_PORTS-1:0] mask;
    logic [NUM_PORTS-1:0] demote;    // copies queued at the port best-effort class
    logic [CLASS_W-1:0]   tclass;
    logic [VID_W-1:0]     vid;
    logic [PCP_W-1:0]     pcp;
    logic                 dei;
    logic                 seq_valid;
    logic [SEQ_W-1:0]     seq;
    logic                 cut;
    logic                 abort;
    logic [PORT_W-1:0]    port;
    logic                 hit;
    logic [HANDLE_W-1:0]  handle;
  } desc_t;

  // --------------------------------------------------------------------------
  // Queue head cache, read by the scheduler
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic               valid;      // queue holds a frame and the head is loaded
    logic [LEN_W-1:0]   length;     // stored length, for a cut-through head see ended
    logic [VID_W-1:0]   vid;
    logic               seq_valid;
    logic               cut;
    logic               ended;      // cut-through frame ended, length 0 after a drop
  } head_t;

  // --------------------------------------------------------------------------
  // Reader to editor
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [LEN_W-1:0]   length;     // stored length, 0 while a cut-through frame runs
    logic [VID_W-1:0]   vid;
    logic [PCP_W-1:0]   pcp;
    logic               dei;
    logic [CLASS_W-1:0] tclass;
    logic               seq_valid;
    logic [SEQ_W-1:0]   seq;
  } edit_desc_t;

  typedef struct packed {
    logic [WORD_W-1:0]   data;
    logic                first;
    logic                last;
    logic [WBYTES_W-1:0] bytes;
    logic                abort;     // last word of an aborted copy
    edit_desc_t          desc;      // valid with first
  } rd_word_t;

  // --------------------------------------------------------------------------
  // Gate list summaries for admission, per port, bank and class (ns)
  // --------------------------------------------------------------------------
  typedef enum logic {
    BANK_OPER  = 1'b0,
    BANK_ADMIN = 1'b1
  } bank_e;

  typedef struct packed {
    logic                  valid;        // oper: list running, admin: change pending
    logic                  gated;        // gate control enabled on the port
    logic [INTERVAL_W-1:0] cycle_time;
    logic [INTERVAL_W-1:0] cycle_ext;
    logic [INTERVAL_W-1:0] closed_max;   // longest closed run
    logic [INTERVAL_W-1:0] open_min;     // shortest open window
    logic [INTERVAL_W-1:0] lead_closed;  // closed run at the cycle start
    logic [INTERVAL_W-1:0] trail_closed; // closed run at the cycle end
  } list_sum_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic logic is_fast_port(input logic [PORT_W-1:0] port);
    return port < PORT_W'(NUM_FAST_PORTS);
  endfunction

endpackage
