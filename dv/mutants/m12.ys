# =============================================================================
# m12.ys : equivalence of th_trk_decide with mutant row m12
# =============================================================================
# gold/ holds the rtl/ files read below, gate/ the same files with row m12 of
# mutants.tsv applied. Run with: TMPDIR=/tmp yosys -q m12.ys
# The row differs only when i_hz_match and i_hz_own are both set, which the
# th_hazard proof of dv/formal (property p_owner) shows never happens. The
# miter is therefore proved twice, once with i_hz_own clear and once with
# i_hz_match clear, which together cover every other input.

read_slang gold/th_pkg.sv gold/th_trk_pkg.sv gold/th_trk_decide.sv --top th_trk_decide -GSF_SETS=8 -GSLC_SETS=4 -DSYNTHESIS
prep -flatten -top th_trk_decide
rename th_trk_decide gold
design -stash gold
read_slang gate/th_pkg.sv gate/th_trk_pkg.sv gate/th_trk_decide.sv --top th_trk_decide -GSF_SETS=8 -GSLC_SETS=4 -DSYNTHESIS
prep -flatten -top th_trk_decide
rename th_trk_decide gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_outputs gold gate miter
hierarchy -top miter
sat -verify -prove trigger 0 -set in_i_hz_own 0 miter
sat -verify -prove trigger 0 -set in_i_hz_match 0 miter
