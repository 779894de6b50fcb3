# =============================================================================
# m03.eqy : equivalence of th_hazard with mutant row m03
# =============================================================================
# gold/ holds rtl/th_pkg.sv and rtl/th_hazard.sv, gate/ the same files with
# row m03 of mutants.tsv applied. Run with: eqy m03.eqy. Each partition is
# proved by k-induction at depth 4 (SymbiYosys mode prove).

[gold]
read_slang gold/th_pkg.sv gold/th_hazard.sv --top th_hazard -GNUM_TRACKERS=4 -GWB_ENTRIES=2 -GSF_SETS=8 -GSLC_SETS=4 -DSYNTHESIS
prep -top th_hazard
memory -nomap

[gate]
read_slang gate/th_pkg.sv gate/th_hazard.sv --top th_hazard -GNUM_TRACKERS=4 -GWB_ENTRIES=2 -GSF_SETS=8 -GSLC_SETS=4 -DSYNTHESIS
prep -top th_hazard
memory -nomap

[match th_hazard]
gold-nomatch p3_victim_valid_r
gold-nomatch p3_victim_match_r
gate-nomatch p3_victim_valid_r
gate-nomatch p3_victim_match_r

[strategy sby]
use sby
depth 4
engine smtbmc yices
