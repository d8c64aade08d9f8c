rtl/pkg/rbt_pkg.sv
rtl/psfp/rbt_psfp_pkg.sv
rtl/common/rbt_ram_1r1w.sv
rtl/psfp/rbt_psfp_mul.sv
rtl/psfp/rbt_psfp_meter_loop.sv
rtl/psfp/rbt_psfp_meter_ctl.sv
rtl/psfp/rbt_psfp_meter.sv
rtl/psfp/rbt_psfp_count.sv
rtl/psfp/rbt_psfp_filter.sv
rtl/common/rbt_ram_1p.sv
rtl/common/rbt_divider.sv
rtl/psfp/rbt_psfp_sgate_pkg.sv
rtl/psfp/rbt_psfp_sgate_edge.sv
rtl/psfp/rbt_psfp_sgate_time.sv
rtl/psfp/rbt_psfp_sgate_pick.sv
rtl/psfp/rbt_psfp_sgate_next.sv
rtl/psfp/rbt_psfp_sgate.sv
rtl/psfp/rbt_psfp_gates.sv
rtl/psfp/rbt_psfp_regs.sv
rtl/psfp/rbt_psfp.sv
