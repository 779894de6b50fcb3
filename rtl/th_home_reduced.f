-f rtl/th_home.f
rtl/th_home_reduced.sv
