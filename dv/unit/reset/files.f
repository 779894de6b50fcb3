rtl/th_reset_pipe.sv
