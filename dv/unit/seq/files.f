rtl/th_pkg.sv
dv/top/th_tb_seq_check.sv
