[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS th_pkg.sv th_excl.sv th_fv_excl.sv --top th_fv_excl
prep -top th_fv_excl

[files]
../../../rtl/th_pkg.sv
../../../rtl/th_excl.sv
th_fv_excl.sv
