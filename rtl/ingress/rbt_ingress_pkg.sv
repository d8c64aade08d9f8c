// ============================================================================
// rbt_ingress_pkg.sv : ingress parser and stream table types
// ============================================================================
package rbt_ingress_pkg;

  import rbt_pkg::*;

  // --------------------------------------------------------------------------
  // Stream table geometry
  // --------------------------------------------------------------------------
  localparam int unsigned MAC_W = 48;
  localparam int unsigned KEY_W = 1 + MAC_W + VID_W;
  localparam int unsigned NUM_SUBTABLES = 2;
  localparam int unsigned NUM_BUCKETS = 256;
  localparam int unsigned BUCKET_W = 8;
  localparam int unsigned NUM_WAYS = 4;
  localparam int unsigned WAY_W = 2;
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned TABLE_DEPTH = NUM_BANKS * NUM_BUCKETS;
  localparam int unsigned TABLE_ADDR_W = 1 + BUCKET_W;
  localparam int unsigned STASH_DEPTH = 16;
  localparam int unsigned STASH_W = 4;
  localparam int unsigned MAX_KEYS = 1024;
  localparam int unsigned KEY_COUNT_W = 11;
  localparam int unsigned KEY_CHUNKS = 4;
  localparam int unsigned KEY_CHUNK_W = 16;

  // Hash polynomials, x^8 implied
  localparam logic [BUCKET_W-1:0] HASH0_POLY = 8'h07;
  localparam logic [BUCKET_W-1:0] HASH1_POLY = 8'h1D;

  // --------------------------------------------------------------------------
  // Keys and entries
  // --------------------------------------------------------------------------
  typedef enum logic {
    KIND_NULL   = 1'b0,  // destination MAC and VID
    KIND_SOURCE = 1'b1   // source MAC and VID
  } key_kind_e;

  typedef struct packed {
    key_kind_e        kind;
    logic [MAC_W-1:0] mac;
    logic [VID_W-1:0] vid;
  } stream_key_t;

  typedef struct packed {
    logic [HANDLE_W-1:0]  handle;
    logic [NUM_PORTS-1:0] mask;
  } stream_info_t;

  typedef struct packed {
    logic         valid;
    stream_key_t  key;
    stream_info_t info;
  } table_entry_t;

  localparam int unsigned ENTRY_W = $bits(table_entry_t);

  // --------------------------------------------------------------------------
  // Commands and results
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    CMD_NONE        = 3'd0,
    CMD_INSERT      = 3'd1,
    CMD_DELETE      = 3'd2,
    CMD_READ_SHADOW = 3'd3,
    CMD_READ_ACTIVE = 3'd4,
    CMD_FLIP        = 3'd5
  } table_cmd_e;

  typedef enum logic [3:0] {
    RESULT_OK        = 4'd0,
    RESULT_FULL      = 4'd1,
    RESULT_NOT_FOUND = 4'd2,
    RESULT_REFUSED   = 4'd3
  } table_result_e;

  // --------------------------------------------------------------------------
  // Parser to frame context
  // --------------------------------------------------------------------------
  localparam int unsigned RX_LEN_W = 12;  // received bytes, saturating

  typedef enum logic [2:0] {
    RX_OK   = 3'd0,
    RX_KEEP = 3'd1,
    RX_FCS  = 3'd2,
    RX_RUNT = 3'd3,
    RX_OVER = 3'd4
  } rx_err_e;

  typedef struct packed {
    logic               lookup;  // DA and SA complete, identify the frame
    logic [MAC_W-1:0]   da;
    logic [MAC_W-1:0]   sa;
    logic [VID_W-1:0]   vid;
    logic [PCP_W-1:0]   pcp;
    logic               dei;
    logic [CLASS_W-1:0] tclass;
    logic               rtag;
    logic [SEQ_W-1:0]   seq;
  } rx_hdr_t;

  typedef struct packed {
    logic [LEN_W-1:0]    length;     // stored bytes, saturating
    logic [RX_LEN_W-1:0] rx_length;  // received bytes, saturating
    rx_err_e             err;
  } rx_end_t;

  // Event as queued per port, with its entry priority
  typedef struct packed {
    logic express;
    evt_t evt;
  } port_evt_t;

endpackage
