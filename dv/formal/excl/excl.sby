[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS th_pkg.sv th_excl.sv th_fv_excl.sv --top th_fv_excl
prep -top th_fv_excl

[files]
../../../rtl/th_pkg.sv
../../../rtl/th_excl.sv
th_fv_excl.sv
