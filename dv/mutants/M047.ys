# Job and grace sequencers against their copy with M047, read by
# scripts/run_mutants.py --prove
read_slang -D SYNTHESIS -I {gold}/rtl/include --top qae_cmd_seq_grace {gold}/rtl/pkg/qae_pkg.sv {gold}/rtl/lib/qae_lib_pkg.sv {gold}/rtl/cmd/qae_cmd_pkg.sv {gold}/rtl/cmd/qae_cmd_grace_pairs.sv {gold}/rtl/cmd/qae_cmd_grace.sv {gold}/rtl/cmd/qae_cmd_seq.sv {gold}/dv/mutants/qae_cmd_seq_grace.sv
prep -top qae_cmd_seq_grace
flatten
memory_map
opt_clean
chformal -lower
rename qae_cmd_seq_grace gold
design -stash gold

read_slang -D SYNTHESIS -I {gate}/rtl/include --top qae_cmd_seq_grace {gate}/rtl/pkg/qae_pkg.sv {gate}/rtl/lib/qae_lib_pkg.sv {gate}/rtl/cmd/qae_cmd_pkg.sv {gate}/rtl/cmd/qae_cmd_grace_pairs.sv {gate}/rtl/cmd/qae_cmd_grace.sv {gate}/rtl/cmd/qae_cmd_seq.sv {gate}/dv/mutants/qae_cmd_seq_grace.sv
prep -top qae_cmd_seq_grace
flatten
memory_map
opt_clean
chformal -lower
rename qae_cmd_seq_grace gate
design -stash gate

# The invariant of the wrapper, proved on each copy alone by induction
design -load gold
async2sync
sat -tempinduct -set-init-zero -prove proof_invariant 1 -verify
design -load gate
async2sync
sat -tempinduct -set-init-zero -prove proof_invariant 1 -verify

design -load gate
design -copy-from gold -as gold gold

# The done pulse of the grace sequencer stays unmatched, and the wrapper's
# masked copy is matched in its place
equiv_make -blacklist {gold}/dv/mutants/M047.blacklist gold gate equiv
hierarchy -top equiv
async2sync

# The cone proofs run without the invariant, so the masked pulse and the
# job sequencer's state are left to the induction, which assumes it and
# still has both pairs to assume in the first cycle
equiv_struct
equiv_simple
equiv_induct -set-assumes -seq 1
equiv_status -assert
