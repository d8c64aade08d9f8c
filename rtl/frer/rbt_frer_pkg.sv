// ============================================================================
// rbt_frer_pkg.sv : replication and elimination formats
// ============================================================================
package rbt_frer_pkg;
  import rbt_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned HIST_LEN_W = 6;
  localparam int unsigned SLOT_W = 6;  // window slot = number mod 64
  localparam int unsigned NUM_SLOTS = 1 << SLOT_W;
  localparam int unsigned HELD_CNT_W = 7;
  localparam int unsigned US_W = 16;  // timeout settings
  localparam int unsigned STAMP_W = 17;  // time stamps, so that 65,535 us can expire
  localparam int unsigned CNT_W = 32;
  localparam int unsigned US_CYCLES = 480;  // core cycles per microsecond
  localparam int unsigned PRESCALE_W = 9;
  localparam int unsigned SWEEP_W = HANDLE_W;
  localparam int unsigned SWEEP_LAST = NUM_STREAMS - 1;
  localparam int unsigned RCV_REG_W = 4;
  localparam int unsigned WIN_ADDR_W = FRER_FN_W + SLOT_W;
  localparam int unsigned NUM_WIN = NUM_FRER_FN * NUM_SLOTS;
  localparam int unsigned REL_COPIES = 4;  // release slot copies in the recovery loop

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  localparam logic [15:0] GEN_BASE = 16'h1000;
  localparam logic [15:0] GEN_END = 16'h1400;
  localparam logic [15:0] RCV_BASE = 16'h4000;
  localparam logic [15:0] RCV_END = 16'h8000;

  typedef enum logic [RCV_REG_W-1:0] {
    RCV_CFG    = 4'd0,
    RCV_RESET  = 4'd1,
    RCV_HOLD   = 4'd2,
    RCV_STATUS = 4'd3,
    RCV_PASSED = 4'd4,
    RCV_DISC   = 4'd5,
    RCV_OOO    = 4'd6,
    RCV_ROGUE  = 4'd7,
    RCV_LOST   = 4'd8,
    RCV_TAGLES = 4'd9,
    RCV_RESETS = 4'd10
  } rcv_reg_e;

  localparam logic [HIST_LEN_W-1:0] HIST_MIN = 6'd2;
  localparam logic [HIST_LEN_W-1:0] HIST_RESET = 6'd2;

  // --------------------------------------------------------------------------
  // Selection entry, FRER_SEL layout
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                 rcv_used;
    logic [FRER_FN_W-1:0] rcv_fn;
    logic                 gen_used;
    logic [FRER_FN_W-1:0] gen_fn;
  } sel_t;

  localparam int unsigned SEL_W = $bits(sel_t);

  // --------------------------------------------------------------------------
  // Pipeline operations
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    OP_EVENT   = 2'd0,
    OP_RELEASE = 2'd1,
    OP_TIMER   = 2'd2,
    OP_CFG     = 2'd3
  } op_e;

  typedef enum logic [1:0] {
    CFG_NONE = 2'd0,
    CFG_SEL  = 2'd1,
    CFG_GEN  = 2'd2,
    CFG_RCV  = 2'd3
  } cfg_target_e;

  typedef enum logic [1:0] {
    VERDICT_NONE    = 2'd0,
    VERDICT_PASS    = 2'd1,
    VERDICT_HOLD    = 2'd2,
    VERDICT_DISCARD = 2'd3
  } verdict_e;

  // --------------------------------------------------------------------------
  // Recovery function state, one RAM word per function
  // --------------------------------------------------------------------------
  typedef struct packed {
    // configuration
    logic [HIST_LEN_W-1:0]  hist_len;
    logic                   in_order;
    logic [US_W-1:0]        reset_to;
    logic [US_W-1:0]        hold_to;
    // vector recovery
    logic                   take_any;
    logic [SEQ_W-1:0]       recov;
    logic [MAX_HISTORY-1:0] hist;           // bit i: number recov - i seen
    // in-order release
    logic [SEQ_W-1:0]       rel;            // next number to leave
    logic [NUM_SLOTS-1:0]   held;           // bit n mod 64: number n parked
    logic [HELD_CNT_W-1:0]  held_count;
    logic                   flushing;
    logic [SEQ_W-1:0]       flush_to;
    logic                   reset_pending;
    // timers, microsecond stamps
    logic [STAMP_W-1:0]     last_us;
    logic [STAMP_W-1:0]     hold_us;
  } rcv_state_t;

  localparam int unsigned RCV_STATE_W = $bits(rcv_state_t);

  // --------------------------------------------------------------------------
  // Counters of a function, kept apart so that their adders stay out of the
  // state update loop
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [CNT_W-1:0] passed;
    logic [CNT_W-1:0] discarded;
    logic [CNT_W-1:0] out_of_ord;
    logic [CNT_W-1:0] rogue;
    logic [CNT_W-1:0] lost;
    logic [CNT_W-1:0] tagless;
    logic [CNT_W-1:0] resets;
  } rcv_count_t;

  localparam int unsigned RCV_COUNT_W = $bits(rcv_count_t);

  // Counter changes of one operation. LOST grows by lost, the numbers given
  // up by a release, or by the count of lost_bits, the numbers that an event
  // shifted out of the history unseen. The count is taken in the counter
  // stage, to keep it out of the update.
  typedef struct packed {
    logic                   passed;
    logic                   discarded;
    logic                   out_of_ord;
    logic                   rogue;
    logic                   tagless;
    logic                   resets;
    logic [SEQ_W-1:0]       lost;
    logic [MAX_HISTORY-1:0] lost_bits;
  } rcv_inc_t;

  // --------------------------------------------------------------------------
  // Timer view of a function, read by the scanner
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic               reset_armed;
    logic [STAMP_W-1:0] last_us;
    logic [US_W-1:0]    reset_to;
    logic               hold_armed;
    logic [STAMP_W-1:0] hold_us;
    logic [US_W-1:0]    hold_to;
  } timer_t;

  localparam int unsigned TIMER_W = $bits(timer_t);

  function automatic rcv_state_t rcv_state_reset();
    rcv_state_t st;
    st          = '0;
    st.hist_len = HIST_RESET;
    st.take_any = 1'b1;
    return st;
  endfunction

  // --------------------------------------------------------------------------
  // Window slots
  // --------------------------------------------------------------------------
  // Index of the first set bit, NUM_SLOTS when none. The search runs in
  // groups of eight and then across the groups, because a plain scan of all
  // 64 bits came out as one long chain in the recovery loop.
  localparam int unsigned GROUP_W = 3;
  localparam int unsigned GROUP = 1 << GROUP_W;
  localparam int unsigned NUM_GROUPS = NUM_SLOTS / GROUP;

  function automatic logic [GROUP_W-1:0] first_in_group(input logic [GROUP-1:0] bits);
    logic [GROUP_W-1:0] k;
    k = '0;
    for (int i = GROUP - 1; i >= 0; i--) begin
      if (bits[i]) begin
        k = GROUP_W'(i);
      end
    end
    return k;
  endfunction

  function automatic logic [SLOT_W:0] first_set(input logic [NUM_SLOTS-1:0] bits);
    logic [    NUM_GROUPS-1:0]              group_any;
    logic [    NUM_GROUPS-1:0][GROUP_W-1:0] group_first;
    logic [SLOT_W-GROUP_W-1:0]              group;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_any[g]   = |bits[g*GROUP+:GROUP];
      group_first[g] = first_in_group(bits[g*GROUP+:GROUP]);
    end
    group = (SLOT_W - GROUP_W)'(first_in_group(GROUP'(group_any)));
    if (group_any == '0) begin
      return (SLOT_W + 1)'(NUM_SLOTS);
    end
    return {1'b0, group, group_first[group]};
  endfunction

  function automatic logic [NUM_SLOTS-1:0] rotate_right(input logic [NUM_SLOTS-1:0] bits,
                                                        input logic [SLOT_W-1:0] amount);
    logic [NUM_SLOTS-1:0] result;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      result[i] = bits[SLOT_W'(i)+amount];
    end
    return result;
  endfunction

  // slot that the next release of a function reads
  function automatic logic [SLOT_W-1:0] next_slot(input logic [NUM_SLOTS-1:0] held,
                                                  input logic [SLOT_W-1:0] rel_slot);
    return SLOT_W'((SLOT_W + 1)'(rel_slot) + first_set(rotate_right(held, rel_slot)));
  endfunction

endpackage
