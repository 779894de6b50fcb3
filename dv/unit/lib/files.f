rtl/th_secded_pkg.sv
rtl/th_secded_enc.sv
rtl/th_secded_dec.sv
rtl/th_ram_sp.sv
rtl/th_fifo.sv
rtl/th_rr_arb.sv
rtl/th_link_rx.sv
rtl/th_link_tx.sv
rtl/th_ram_1r1w.sv
dv/macros/th_regfile_model.sv
dv/macros/fakeregfile_128x64.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_32x46.sv
