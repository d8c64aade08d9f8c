// ============================================================================
// gcl_shown_check.svh : payload shown against the list model
// ============================================================================
// Included in the module body after expect_at and change_m are declared.

  // Interface Specification, Gate Control Lists: the state shown changes in
  // the first or second cycle whose sampled time is at or after the edge, so
  // it must equal the state at one of the two samples before.
  int                              errors;
  int                              checked;
  bit                              check_en;
  longint unsigned                 hist     [3];
  logic            [PAYLOAD_W-1:0] exp1;
  logic            [PAYLOAD_W-1:0] exp2;

  function automatic void clear_checks();
    errors   = 0;
    checked  = 0;
    check_en = 1'b0;
    hist     = '{default: 0};
  endfunction

  function automatic void take_sample();
    hist[2] = hist[1];
    hist[1] = hist[0];
    hist[0] = time_ns;
  endfunction

  // Returns 0 and counts an error when the payload is neither state.
  function automatic bit check_shown(input string where);
    exp1 = expect_at(longint'(hist[1]));
    exp2 = expect_at(longint'(hist[2]));
    checked++;
    if (payload === exp1 || payload === exp2) return 1'b1;
    errors++;
    if (errors < 20)
      $error(
          "%st=%0d payload %h expected %h or %h (change at %0d)",
          where,
          hist[1],
          payload,
          exp1,
          exp2,
          change_m
      );
    return 1'b0;
  endfunction
