-f dv/unit/psfp/rtl.f
dv/unit/psfp/tb_psfp_row.sv
