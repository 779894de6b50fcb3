[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS th_pkg.sv th_ingress_pool.sv th_fv_ingress_pool.sv --top th_fv_ingress_pool
prep -top th_fv_ingress_pool
# Arrays become flip-flops, so the solver sees bit-vectors only
memory_map
opt_clean

[files]
../../../rtl/th_pkg.sv
../../../rtl/th_ingress_pool.sv
th_fv_ingress_pool.sv
