rtl/th_pkg.sv
rtl/th_secded_pkg.sv
rtl/th_trk_pkg.sv
rtl/th_secded_enc.sv
rtl/th_secded_dec.sv
rtl/th_ram_sp.sv
rtl/th_fifo.sv
rtl/th_rr_arb.sv
rtl/th_link_rx.sv
rtl/th_link_tx.sv
rtl/th_ingress_pool.sv
rtl/th_ingress_retry.sv
rtl/th_ingress.sv
rtl/th_hazard.sv
rtl/th_trk_decide.sv
rtl/th_trk_maint.sv
rtl/th_trk_pick.sv
rtl/th_trk_steps.sv
rtl/th_trk_table.sv
rtl/th_trk_store.sv
rtl/th_tracker.sv
rtl/th_tag_array.sv
rtl/th_sf.sv
rtl/th_slc_data.sv
rtl/th_slc.sv
rtl/th_snoop.sv
rtl/th_ram_1r1w.sv
rtl/th_dbuf.sv
rtl/th_dat_tx.sv
rtl/th_atomic_alu.sv
rtl/th_atomic.sv
rtl/th_excl.sv
rtl/th_mem_pool.sv
rtl/th_mem.sv
rtl/th_regs.sv
rtl/th_rsp_route.sv
rtl/th_dat_route.sv
rtl/th_rsp_tx.sv
rtl/th_reset_pipe.sv
rtl/th_home.sv
