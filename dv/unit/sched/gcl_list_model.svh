// ============================================================================
// gcl_list_model.svh : reference model of the oper and admin lists
// ============================================================================
// Included in the module body after gcl_engine_bench.svh.

  typedef struct {
    bit                   valid;
    longint               base;
    longint               cycle;
    longint               ext;
    int                   len;
    logic [PAYLOAD_W-1:0] pay[LEN];
    longint               intv[LEN];
  } list_t;

  list_t  oper_m;
  list_t  admin_m;
  longint change_m;
  bit     pending_m;

  // no list running, no change pending
  function automatic void clear_lists();
    oper_m.valid = 1'b0;
    oper_m.ext   = 0;
    admin_m.ext  = 0;
    pending_m    = 1'b0;
  endfunction

  function automatic longint modulo(longint a, longint b);
    longint r;
    r = a % b;
    if (r < 0) r += b;
    return r;
  endfunction

  function automatic longint entry_offset(list_t l, int i);
    longint acc;
    acc = 0;
    for (int k = 0; k < i; k++) acc += l.intv[k];
    return acc;
  endfunction

  // Entry i starts at the sum of the intervals before it, and the last entry
  // holds to the cycle end.
  function automatic int list_entry(list_t l, longint t);
    longint pos;
    longint acc;
    pos = modulo(t - l.base, l.cycle);
    acc = 0;
    for (int i = 0; i < l.len; i++) begin
      acc += l.intv[i];
      if (pos < acc) return i;
    end
    return l.len - 1;
  endfunction

  function automatic logic [PAYLOAD_W-1:0] list_state(list_t l, longint t);
    return l.pay[list_entry(l, t)];
  endfunction

  // An extended cycle has no modulo, so its entries run on past the nominal
  // cycle end and the last one holds until the change.
  function automatic logic [PAYLOAD_W-1:0] extended_state(list_t l, longint start, longint t);
    longint acc;
    acc = 0;
    for (int i = 0; i < l.len; i++) begin
      acc += l.intv[i];
      if (t - start < acc) return l.pay[i];
    end
    return l.pay[l.len-1];
  endfunction

  // List Change: the oper cycle that contains the change is replaced by an
  // extension of the cycle before it when the change lies less than the
  // extension after its start.
  function automatic bit extends_cycle(list_t l, longint change);
    longint pos;
    pos = modulo(change - l.base, l.cycle);
    return pos != 0 && pos < l.ext;
  endfunction

  function automatic longint containing_start(list_t l, longint change);
    return change - modulo(change - l.base, l.cycle);
  endfunction

  function automatic logic [PAYLOAD_W-1:0] expect_at(longint t);
    longint start;
    if (pending_m && t >= change_m) return list_state(admin_m, t);
    if (!oper_m.valid) return IDLE_PAYLOAD;
    if (pending_m && extends_cycle(oper_m, change_m)) begin
      start = containing_start(oper_m, change_m) - oper_m.cycle;
      if (t >= start) return extended_state(oper_m, start, t);
    end
    return list_state(oper_m, t);
  endfunction

  // The admin list becomes the oper list at the swap.
  function automatic void follow_swap();
    if (swap && pending_m) begin
      oper_m       = admin_m;
      oper_m.valid = 1'b1;
      pending_m    = 1'b0;
    end
  endfunction
