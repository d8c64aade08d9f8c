// ============================================================================
// rbt_psfp_pkg.sv : filter, meter and stream gate formats
// ============================================================================
package rbt_psfp_pkg;
  import rbt_pkg::*;

  // --------------------------------------------------------------------------
  // Meter arithmetic, in units of 2^-20 bytes
  // --------------------------------------------------------------------------
  localparam int unsigned RATE_W = 32;
  localparam int unsigned BURST_W = 24;
  localparam int unsigned FRAC_W = 20;
  localparam int unsigned BUCKET_W = BURST_W + FRAC_W;
  localparam int unsigned REFILL_W = 45;  // refill saturates above CBS + EBS
  localparam int unsigned TOKEN_W = 48;  // signed loop arithmetic
  localparam int unsigned STAMP_W = 64;
  localparam int unsigned ELAPSED_W = 32;
  localparam int unsigned METER_LATENCY = 5;  // request to color

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned NUM_COUNTERS = 5;

  typedef enum logic [2:0] {
    CNT_MATCHING  = 3'd0,
    CNT_PASSING   = 3'd1,
    CNT_GATE_DROP = 3'd2,
    CNT_SDU_DROP  = 3'd3,
    CNT_RED_DROP  = 3'd4
  } counter_e;

  typedef logic [NUM_COUNTERS-1:0][COUNT_W-1:0] count_word_t;

  typedef enum logic [1:0] {
    COLOR_GREEN  = 2'd0,
    COLOR_YELLOW = 2'd1,
    COLOR_RED    = 2'd2
  } color_e;

  // --------------------------------------------------------------------------
  // Table rows
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic               enable;
    logic               gate_used;
    logic [SGATE_W-1:0] gate;
    logic               meter_used;
    logic [METER_W-1:0] meter;
    logic               block_oversize;
    logic [LEN_W-1:0]   max_sdu;
  } filter_cfg_t;

  typedef struct packed {
    logic [RATE_W-1:0]  cir;
    logic [BURST_W-1:0] cbs;
    logic [RATE_W-1:0]  eir;
    logic [BURST_W-1:0] ebs;
    logic               mark_all_red;
    logic               drop_yellow;
    logic               color_aware;
    logic               coupling;
  } meter_cfg_t;

  // --------------------------------------------------------------------------
  // Meter pipeline records
  // --------------------------------------------------------------------------
  typedef logic signed [TOKEN_W-1:0] token_t;

  // bucket state written back by a frame or by the control path
  typedef struct packed {
    logic                valid;
    logic [METER_W-1:0]  meter;
    logic                en_committed;
    logic                en_excess;
    logic                en_red;
    logic                en_stamp;
    logic [BUCKET_W-1:0] committed;
    logic [BUCKET_W-1:0] excess;
    logic                red;
    logic [STAMP_W-1:0]  stamp;
  } meter_wr_t;

  typedef struct packed {
    logic [METER_W-1:0]  meter;
    logic                charge;
    logic [LEN_W-1:0]    length;
    logic                dei;
    logic [STAMP_W-1:0]  stamp;
    meter_cfg_t          cfg;
    logic [BUCKET_W-1:0] committed;
    logic [BUCKET_W-1:0] excess;
    logic                red;
  } meter_stage_t;

  // thresholds prepared ahead of the bucket loop
  typedef struct packed {
    token_t committed_full;
    token_t excess_full;
    token_t add_committed;
    token_t add_excess;
    token_t over_limit;
    token_t green_limit;
    token_t green_offset;
    token_t committed_less_len;
    logic   green_when_full;
    token_t excess_limit;
    token_t yellow_limit;
    token_t yellow_offset;
    token_t coupled_offset;
    token_t coupled_bias;
    token_t coupled_yellow_bias;
    token_t excess_less_len;
    logic   yellow_when_full;
  } meter_prep_t;

  typedef struct packed {
    logic               open;
    logic               ipv_valid;
    logic [CLASS_W-1:0] ipv;
  } gate_state_t;

  // --------------------------------------------------------------------------
  // Stream gate lists
  // --------------------------------------------------------------------------
  localparam int unsigned SG_SLOT_W = $clog2(SGATE_LIST_LEN);
  localparam int unsigned SG_LEN_W = $clog2(SGATE_LIST_LEN + 1);
  localparam int unsigned SG_GAP_W = 24;

  typedef logic [SG_SLOT_W-1:0] sg_slot_t;

  typedef struct packed {
    gate_state_t         state;
    logic [SG_GAP_W-1:0] gap;
  } sg_entry_t;

  typedef struct packed {
    logic [TIME_W-1:0]     base;
    logic [INTERVAL_W-1:0] cycle;
    logic [INTERVAL_W-1:0] ext;
    logic [SG_LEN_W-1:0]   len;
  } sg_admin_t;

  typedef enum logic [1:0] {
    SG_IDLE,    // no oper list, the admin state holds
    SG_RUN,
    SG_RESTART,  // finding the position after a time step
    SG_ALIGN     // position found, catching up with the time
  } sg_mode_e;

  typedef enum logic [1:0] {
    SG_EDGE_ENTRY,
    SG_EDGE_CYCLE,
    SG_EDGE_SWAP,
    SG_EDGE_NONE
  } sg_edge_e;

  typedef enum logic [2:0] {
    SG_JOB_READ_OPER,
    SG_JOB_READ_ADMIN,
    SG_JOB_WRITE_ADMIN,
    SG_JOB_READ_CTX,
    SG_JOB_COMMIT
  } sg_job_e;

  // --------------------------------------------------------------------------
  // Register access inside the unit
  // --------------------------------------------------------------------------
  localparam int unsigned INDEX_W = 10;
  localparam int unsigned SEL_W = 6;

  typedef struct packed {
    logic               valid;
    logic               write;
    logic [INDEX_W-1:0] index;  // filter, meter or gate number
    logic [SEL_W-1:0]   sel;    // word offset in the item
    logic [31:0]        wdata;
  } ctl_req_t;

  // Filter register words
  localparam logic [SEL_W-1:0] SEL_FILTER_CFG = 6'd0;
  localparam logic [SEL_W-1:0] SEL_MAX_SDU = 6'd1;
  localparam logic [SEL_W-1:0] SEL_MATCHING = 6'd2;
  localparam logic [SEL_W-1:0] SEL_RED_DROP = 6'd6;

  // Meter register words
  localparam logic [SEL_W-1:0] SEL_CIR = 6'd0;
  localparam logic [SEL_W-1:0] SEL_CBS = 6'd1;
  localparam logic [SEL_W-1:0] SEL_EIR = 6'd2;
  localparam logic [SEL_W-1:0] SEL_EBS = 6'd3;
  localparam logic [SEL_W-1:0] SEL_METER_CFG = 6'd4;

  // Stream gate register words
  localparam logic [SEL_W-1:0] SEL_SG_CTRL = 6'd0;
  localparam logic [SEL_W-1:0] SEL_SG_BASE_LO = 6'd1;
  localparam logic [SEL_W-1:0] SEL_SG_BASE_HI = 6'd2;
  localparam logic [SEL_W-1:0] SEL_SG_CYCLE = 6'd3;
  localparam logic [SEL_W-1:0] SEL_SG_CYCLE_EXT = 6'd4;
  localparam logic [SEL_W-1:0] SEL_SG_LEN = 6'd5;
  localparam logic [SEL_W-1:0] SEL_SG_STATUS = 6'd6;
  localparam logic [SEL_W-1:0] SEL_SG_OPER_CYC = 6'd7;
  localparam logic [SEL_W-1:0] SEL_SG_CHANGE_LO = 6'd8;
  localparam logic [SEL_W-1:0] SEL_SG_CHANGE_HI = 6'd9;
  localparam logic [SEL_W-1:0] SEL_SG_ADMIN = 6'd16;  // to 31
  localparam logic [SEL_W-1:0] SEL_SG_OPER = 6'd32;  // to 47

endpackage
