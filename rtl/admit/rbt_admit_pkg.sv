// ============================================================================
// rbt_admit_pkg.sv : admission request, result and bound types
// ============================================================================
package rbt_admit_pkg;
  import rbt_pkg::*;

  localparam int unsigned LAT_W = 32;
  localparam logic [LAT_W-1:0] LAT_MAX = 32'hFFFF_FFFE;
  localparam logic [LAT_W-1:0] LAT_INF = 32'hFFFF_FFFF;

  // A finite bound is carried up to 2^32, which is above every BUDGET and
  // HEADROOM, so the checks compare it exactly. Only the reported value
  // saturates at LAT_MAX.
  localparam int unsigned BOUND_W = LAT_W + 1;
  localparam logic [BOUND_W-1:0] BOUND_LIMIT = 33'h1_0000_0000;

  // Burst sums are limited to 10 x 2^32, above T of the longest cycle. A
  // burst that large leaves no n for the Bursts rule, as the whole sum would.
  localparam int unsigned BURST_W = LAT_W + 4;
  localparam logic [BURST_W-1:0] BURST_LIMIT = 36'hA_0000_0000;

  localparam int unsigned WIRE_W = 18;
  localparam int unsigned FPI_W = 16;
  localparam int unsigned BRIDGE_DELAY = 10000;  // 1.0 us in 0.1 ns units
  localparam int unsigned REQ_DEPTH = 4;
  localparam int unsigned QUEUE_DEPTH = REQ_DEPTH + NUM_PORTS;
  localparam int unsigned RES_DEPTH = 8;
  localparam int unsigned SUM_W = 44;
  localparam int unsigned COUNT_W = HANDLE_W + 1;
  localparam int unsigned QCOUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned RCOUNT_W = $clog2(RES_DEPTH + 1);
  localparam int unsigned NUM_REASONS = 9;
  localparam int unsigned STAT_W = 32;

  // Wire time of a frame in 0.1 ns units, with padding, preamble, FCS and
  // gap: 8 units per byte at 10 Gb/s, 80 at 1 Gb/s.
  function automatic logic [WIRE_W-1:0] wire_time(input logic [LEN_W:0] bytes, input logic fast);
    logic [LEN_W+1:0] padded;
    padded = (bytes < (LEN_W + 1)'(MIN_TX_LEN)) ? (LEN_W + 2)'(MIN_TX_LEN) : (LEN_W + 2)'(bytes);
    padded = padded + (LEN_W + 2)'(WIRE_OVERHEAD);
    return fast ? (WIRE_W'(padded) << 3) : ((WIRE_W'(padded) << 6) + (WIRE_W'(padded) << 4));
  endfunction

  typedef enum logic [1:0] {
    KIND_ADD    = 2'd0,
    KIND_REMOVE = 2'd1,
    KIND_SWAP   = 2'd2
  } kind_e;

  typedef enum logic [3:0] {
    REASON_OK          = 4'd0,
    REASON_BUDGET      = 4'd1,
    REASON_BREAKS      = 4'd2,
    REASON_SHAPED      = 4'd3,
    REASON_DUPLICATE   = 4'd4,
    REASON_UNKNOWN     = 4'd5,
    REASON_CYCLE       = 4'd6,
    REASON_INFINITE    = 4'd7,
    REASON_BAD_REQUEST = 4'd8
  } reason_e;

  typedef struct packed {
    logic infinite;
    logic [BOUND_W-1:0] value;
  } bound_t;

  // Register image of a bound
  function automatic logic [LAT_W-1:0] bound_image(input bound_t bound);
    if (bound.infinite) begin
      return LAT_INF;
    end else if (bound.value > BOUND_W'(LAT_MAX)) begin
      return LAT_MAX;
    end
    return bound.value[LAT_W-1:0];
  endfunction

  typedef struct packed {
    kind_e               kind;
    logic [HANDLE_W-1:0] handle;
    logic [PORT_W-1:0]   port;
    logic [CLASS_W-1:0]  tclass;
    logic                flip;
    logic [LEN_W-1:0]    max_frame;
    logic [FPI_W-1:0]    fpi;
    logic [LAT_W-1:0]    acc_lat;
    logic [LAT_W-1:0]    budget;
  } request_t;

  // One reservation per handle, shared by every port it is admitted on
  typedef struct packed {
    logic [CLASS_W-1:0] tclass;
    logic [LEN_W-1:0]   max_frame;
    logic [FPI_W-1:0]   fpi;
    logic [LAT_W-1:0]   acc_lat;
    logic [LAT_W-1:0]   budget;
  } reservation_t;

  // Admitted ports and reservation of one handle
  typedef struct packed {
    logic [NUM_PORTS-1:0] mask;
    reservation_t         rsv;
  } entry_t;

  typedef struct packed {
    kind_e             kind;
    logic              accepted;
    reason_e           reason;
    logic [HANDLE_W:0] id;
    logic [LAT_W-1:0]  bound_oper;
    logic [LAT_W-1:0]  bound_pend;
  } result_t;

endpackage
