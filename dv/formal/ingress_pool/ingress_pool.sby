[options]
mode bmc
depth 8

[engines]
abc bmc3

[script]
read_slang -DFORMAL -DSYNTHESIS th_pkg.sv th_ingress_pool.sv th_fv_ingress_pool.sv --top th_fv_ingress_pool
prep -top th_fv_ingress_pool

[files]
../../../rtl/th_pkg.sv
../../../rtl/th_ingress_pool.sv
th_fv_ingress_pool.sv
