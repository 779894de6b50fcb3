[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS th_fifo.sv th_fv_fifo.sv --top th_fv_fifo
prep -top th_fv_fifo

[files]
../../../rtl/th_fifo.sv
th_fv_fifo.sv
