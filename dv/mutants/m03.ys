# =============================================================================
# m03.ys : equivalence of th_tracker with th_hazard under mutant row m03
# =============================================================================
# gold/ holds the rtl/ files read below and m18_pair.sv, gate/ the same files
# with row m03 of mutants.tsv applied. Run with: TMPDIR=/tmp yosys -q m03.ys
# o_p3_victim_waits of th_hazard goes only to th_tracker in th_home, and its
# write-back inputs come from th_tracker, whose P3 is empty after reset. The
# pair is compared at the ports that leave it there. The P3 victim valid flag
# differs for a cycle after reset, so it is left unmatched. Every other
# register is matched by name.

read_slang gold/th_pkg.sv gold/th_secded_pkg.sv gold/th_trk_pkg.sv gold/th_fifo.sv gold/th_rr_arb.sv gold/th_trk_pick.sv gold/th_trk_steps.sv gold/th_trk_decide.sv gold/th_trk_table.sv gold/th_trk_maint.sv gold/th_tracker.sv gold/th_hazard.sv gold/m18_pair.sv --top m18_pair -GNUM_TRACKERS=8 -GINTERNAL_TRACKERS=2 -GWB_ENTRIES=2 -GSF_SETS=8 -GSLC_SETS=4 -DSYNTHESIS
prep -flatten -top m18_pair
memory -nomap
opt_clean -purge
rename m18_pair gold
design -stash gold
read_slang gate/th_pkg.sv gate/th_secded_pkg.sv gate/th_trk_pkg.sv gate/th_fifo.sv gate/th_rr_arb.sv gate/th_trk_pick.sv gate/th_trk_steps.sv gate/th_trk_decide.sv gate/th_trk_table.sv gate/th_trk_maint.sv gate/th_tracker.sv gate/th_hazard.sv gate/m18_pair.sv --top m18_pair -GNUM_TRACKERS=8 -GINTERNAL_TRACKERS=2 -GWB_ENTRIES=2 -GSF_SETS=8 -GSLC_SETS=4 -DSYNTHESIS
prep -flatten -top m18_pair
memory -nomap
opt_clean -purge
rename m18_pair gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist m03_unmatched.txt gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct
equiv_status -assert
