+incdir+dv/top/tests
dv/model/th_ref_pkg.sv
dv/model/th_ref_feature_pkg.sv
dv/top/th_tb_link_mesh.sv
dv/top/th_tb_cluster.sv
dv/top/th_tb_subordinate.sv
dv/top/th_tb_apb.sv
dv/top/th_tb_checkers.sv
dv/top/th_tb_seq_check.sv
dv/top/tb_th_home.sv
