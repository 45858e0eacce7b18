# qae_filter_pack against its copy with M035, read by
# scripts/run_mutants.py --prove
read_slang -D SYNTHESIS -I {gold}/rtl/include --top qae_filter_pack {gold}/rtl/pkg/qae_pkg.sv {gold}/rtl/filter/qae_filter_pack.sv
prep -top qae_filter_pack
flatten
memory_map
opt_clean
rename qae_filter_pack gold
design -stash gold

read_slang -D SYNTHESIS -I {gate}/rtl/include --top qae_filter_pack {gate}/rtl/pkg/qae_pkg.sv {gate}/rtl/filter/qae_filter_pack.sv
prep -top qae_filter_pack
flatten
memory_map
opt_clean
rename qae_filter_pack gate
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
