[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS th_fifo.sv th_link_tx.sv th_link_rx.sv th_fv_link.sv --top th_fv_link
prep -top th_fv_link

[files]
../../../rtl/th_fifo.sv
../../../rtl/th_link_tx.sv
../../../rtl/th_link_rx.sv
th_fv_link.sv
