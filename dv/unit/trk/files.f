rtl/th_pkg.sv
rtl/th_trk_pkg.sv
rtl/th_rr_arb.sv
rtl/th_trk_pick.sv
rtl/th_trk_decide.sv
