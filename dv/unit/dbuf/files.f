rtl/th_pkg.sv
rtl/th_ram_1r1w.sv
rtl/th_dbuf.sv
dv/macros/th_regfile_model.sv
dv/macros/fakeregfile_128x64.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_32x46.sv
