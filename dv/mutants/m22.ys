# =============================================================================
# m22.ys : equivalence of th_mem with mutant row m22 on legal responses
# =============================================================================
# gold/ holds the rtl/ files read below and m22_legal.sv, gate/ the same files
# with row m22 of mutants.tsv applied. Run with: TMPDIR=/tmp yosys -q m22.ys
# The wrapper drops a response whose opcode the interface never sends to the
# slice, so equal netlists mean th_mem is unchanged for every legal input.
# Memories are mapped to flops because the SAT passes cannot model them.
# The decoded response bits, and the early receipt flag taken from them,
# differ on illegal opcodes even while the wrapper holds i_rsp_valid low, so
# they are left unmatched. Both are used only beside a valid response.

read_slang gold/th_pkg.sv gold/th_secded_pkg.sv gold/th_secded_enc.sv gold/th_secded_dec.sv gold/th_ram_1r1w.sv gold/th_rr_arb.sv gold/th_link_tx.sv gold/th_mem_pool.sv gold/th_mem.sv gold/m22_legal.sv --top th_mem_legal -GNUM_TRACKERS=8 -GWB_ENTRIES=2 -DSYNTHESIS
prep -flatten -top th_mem_legal
memory
opt_clean -purge
rename th_mem_legal gold
design -stash gold
read_slang gate/th_pkg.sv gate/th_secded_pkg.sv gate/th_secded_enc.sv gate/th_secded_dec.sv gate/th_ram_1r1w.sv gate/th_rr_arb.sv gate/th_link_tx.sv gate/th_mem_pool.sv gate/th_mem.sv gate/m22_legal.sv --top th_mem_legal -GNUM_TRACKERS=8 -GWB_ENTRIES=2 -DSYNTHESIS
prep -flatten -top th_mem_legal
memory
opt_clean -purge
rename th_mem_legal gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist m22_unmatched.txt gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct
equiv_status -assert
