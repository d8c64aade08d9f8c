-f dv/unit/psfp/rtl.f
dv/unit/psfp/tb_sgate_cut.sv
