# =============================================================================
# m28.ys : equivalence of th_tracker with mutant row m28 applied
# =============================================================================
# gold/ holds the rtl/ files read below, gate/ the same files with row m28 of
# mutants.tsv applied. Run with: TMPDIR=/tmp yosys -q m28.ys
# eqy stopped in its partition step on this design, so the check uses the
# Yosys equivalence passes directly. Every register is matched by name, so a
# full pass of equiv_status means the two are equivalent from reset on.

read_slang gold/th_pkg.sv gold/th_secded_pkg.sv gold/th_trk_pkg.sv gold/th_fifo.sv gold/th_rr_arb.sv gold/th_trk_pick.sv gold/th_trk_steps.sv gold/th_trk_decide.sv gold/th_trk_table.sv gold/th_trk_maint.sv gold/th_tracker.sv --top th_tracker -GNUM_TRACKERS=8 -GINTERNAL_TRACKERS=2 -GWB_ENTRIES=2 -GSF_SETS=8 -GSLC_SETS=4 -DSYNTHESIS
prep -flatten -top th_tracker
memory -nomap
opt_clean -purge
rename th_tracker gold
design -stash gold
read_slang gate/th_pkg.sv gate/th_secded_pkg.sv gate/th_trk_pkg.sv gate/th_fifo.sv gate/th_rr_arb.sv gate/th_trk_pick.sv gate/th_trk_steps.sv gate/th_trk_decide.sv gate/th_trk_table.sv gate/th_trk_maint.sv gate/th_tracker.sv --top th_tracker -GNUM_TRACKERS=8 -GINTERNAL_TRACKERS=2 -GWB_ENTRIES=2 -GSF_SETS=8 -GSLC_SETS=4 -DSYNTHESIS
prep -flatten -top th_tracker
memory -nomap
opt_clean -purge
rename th_tracker gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct
equiv_status -assert
