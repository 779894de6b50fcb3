[tasks]
n4
n20

[options]
n4: mode prove
n20: mode bmc
n20: depth 5

[engines]
n4: abc pdr
n20: abc bmc3

[script]
n4: read_slang -DFORMAL -DSYNTHESIS th_age_arb.sv th_fv_age_arb.sv --top th_fv_age_arb -G N=4
n20: read_slang -DFORMAL -DSYNTHESIS th_age_arb.sv th_fv_age_arb.sv --top th_fv_age_arb -G N=20
prep -top th_fv_age_arb

[files]
../../../rtl/th_age_arb.sv
th_fv_age_arb.sv
