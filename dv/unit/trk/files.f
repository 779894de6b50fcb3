rtl/th_rr_arb.sv
rtl/th_trk_pick.sv
