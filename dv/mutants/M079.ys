# qae_pagedec_nulls against its copy with M079, read by
# scripts/run_mutants.py --prove
read_slang -D SYNTHESIS -I {gold}/rtl/include --top qae_pagedec_nulls {gold}/rtl/pkg/qae_pkg.sv {gold}/rtl/lib/qae_lib_pkg.sv {gold}/rtl/pagedec/qae_pagedec_pkg.sv {gold}/rtl/lib/qae_fifo.sv {gold}/rtl/pagedec/qae_pagedec_nulls.sv
prep -top qae_pagedec_nulls
flatten
memory_map
opt_clean
rename qae_pagedec_nulls gold
design -stash gold

read_slang -D SYNTHESIS -I {gate}/rtl/include --top qae_pagedec_nulls {gate}/rtl/pkg/qae_pkg.sv {gate}/rtl/lib/qae_lib_pkg.sv {gate}/rtl/pagedec/qae_pagedec_pkg.sv {gate}/rtl/lib/qae_fifo.sv {gate}/rtl/pagedec/qae_pagedec_nulls.sv
prep -top qae_pagedec_nulls
flatten
memory_map
opt_clean
rename qae_pagedec_nulls gate
design -copy-from gold -as gold gold

equiv_make gold gate equiv
hierarchy -top equiv
# Stop if nothing was paired, because an empty proof passes
select -assert-min 1 t:$equiv
async2sync
equiv_struct -icells
equiv_simple
equiv_induct -seq 1
equiv_status -assert
