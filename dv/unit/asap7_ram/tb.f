rtl/asap7/rbt_ram_select.sv
rtl/asap7/rbt_ram_1p.sv
rtl/asap7/rbt_ram_1r1w.sv
dv/macros/rbt_fakeram_model.sv
dv/macros/rbt_fakeregfile_model.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram7_128x64.sv
dv/macros/fakeram7_256x32.sv
dv/macros/fakeram7_256x34.sv
dv/macros/fakeram7_64x28.sv
dv/macros/fakeram7_64x25.sv
dv/macros/fakeram7_64x21.sv
dv/macros/fakeregfile_128x64.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_32x46.sv
dv/unit/asap7_ram/check_ram_1p.sv
dv/unit/asap7_ram/check_ram_1r1w.sv
dv/unit/asap7_ram/tb_asap7_ram.sv
