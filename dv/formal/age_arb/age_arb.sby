[tasks]
n4
n20

[options]
mode prove

[engines]
abc pdr

[script]
n4: read_slang -DFORMAL -DSYNTHESIS th_age_arb.sv th_fv_age_arb.sv --top th_fv_age_arb -G N=4
n20: read_slang -DFORMAL -DSYNTHESIS th_age_arb.sv th_fv_age_arb.sv --top th_fv_age_arb -G N=20
prep -top th_fv_age_arb

[files]
../../../rtl/th_age_arb.sv
th_fv_age_arb.sv
