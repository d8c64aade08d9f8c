# ============================================================================
# fv_sgate_init.sby : stream gate ready flag, k-induction
# ============================================================================
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS rbt_pkg.sv rbt_psfp_pkg.sv rbt_psfp_sgate_pkg.sv rbt_ram_1p.sv rbt_ram_1r1w.sv rbt_divider.sv rbt_psfp_sgate_edge.sv rbt_psfp_sgate_time.sv rbt_psfp_sgate_pick.sv rbt_psfp_sgate_next.sv rbt_psfp_sgate.sv rbt_psfp_gates.sv fv_sgate_init.sv --top fv_sgate_init
prep -top fv_sgate_init

[files]
../../rtl/pkg/rbt_pkg.sv
../../rtl/psfp/rbt_psfp_pkg.sv
../../rtl/psfp/rbt_psfp_sgate_pkg.sv
../../rtl/common/rbt_ram_1p.sv
../../rtl/common/rbt_ram_1r1w.sv
../../rtl/common/rbt_divider.sv
../../rtl/psfp/rbt_psfp_sgate_edge.sv
../../rtl/psfp/rbt_psfp_sgate_time.sv
../../rtl/psfp/rbt_psfp_sgate_pick.sv
../../rtl/psfp/rbt_psfp_sgate_next.sv
../../rtl/psfp/rbt_psfp_sgate.sv
../../rtl/psfp/rbt_psfp_gates.sv
fv_sgate_init.sv
