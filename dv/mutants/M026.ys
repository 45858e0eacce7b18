# qae_pagedec_parse against its copy with M026, read by
# scripts/run_mutants.py --prove
read_slang -D SYNTHESIS -I {gold}/rtl/include --top qae_pagedec_parse {gold}/rtl/pkg/qae_pkg.sv {gold}/rtl/lib/qae_lib_pkg.sv {gold}/rtl/pagedec/qae_pagedec_pkg.sv {gold}/rtl/pagedec/qae_pagedec_parse.sv
prep -top qae_pagedec_parse
flatten
memory_map
opt_clean
rename qae_pagedec_parse gold
design -stash gold

read_slang -D SYNTHESIS -I {gate}/rtl/include --top qae_pagedec_parse {gate}/rtl/pkg/qae_pkg.sv {gate}/rtl/lib/qae_lib_pkg.sv {gate}/rtl/pagedec/qae_pagedec_pkg.sv {gate}/rtl/pagedec/qae_pagedec_parse.sv
prep -top qae_pagedec_parse
flatten
memory_map
opt_clean
rename qae_pagedec_parse gate
design -copy-from gold -as gold gold

# Only registers and ports are paired, so the proof has one cell per register bit
select -set keep gold/t:*dff* %co1:+[Q] gold/w:* %i gold/x:* %u
rename -hide gold/w:* @keep %d
select -set keep gate/t:*dff* %co1:+[Q] gate/w:* %i gate/x:* %u
rename -hide gate/w:* @keep %d
equiv_make gold gate equiv
hierarchy -top equiv
# Stop if nothing was paired, because an empty proof passes
select -assert-min 1 t:$equiv
async2sync
equiv_simple
equiv_induct -seq 1
equiv_status -assert
