[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 13

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS th_pkg.sv th_hazard.sv th_fv_hazard.sv --top th_fv_hazard -G NUM_TRACKERS=2
prep -top th_fv_hazard

[files]
../../../rtl/th_pkg.sv
../../../rtl/th_hazard.sv
th_fv_hazard.sv
