rtl/th_pkg.sv
dv/model/th_ref_pkg.sv
dv/top/th_tb_seq_check.sv
