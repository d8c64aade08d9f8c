// ============================================================================
// rbt_top_join.sv : unit initialization join and START select
// ============================================================================
module rbt_top_join
  import rbt_pkg::*;
(
    // initialization, one flag per unit window from UNIT_INGRESS on
    input  logic [NUM_UNITS-1:1] i_unit_init_done,
    output logic                 o_init_done,

    // per-handle lookups of a START, answered in stage 1
    input  logic      i_evt_valid,
    input  evt_kind_e i_evt_kind,
    output logic      o_sel_valid
);

  assign o_init_done = &i_unit_init_done;
  assign o_sel_valid = i_evt_valid && (i_evt_kind == EVT_START);

endmodule
