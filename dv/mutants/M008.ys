# Descriptor fetch and completion writer against their copy with M008, read by
# scripts/run_mutants.py --prove
read_slang -D SYNTHESIS -I {gold}/rtl/include --top qae_cmd_fetch_cpl {gold}/rtl/pkg/qae_pkg.sv {gold}/rtl/lib/qae_lib_pkg.sv {gold}/rtl/cmd/qae_cmd_pkg.sv {gold}/rtl/cmd/qae_cmd_check.sv {gold}/rtl/cmd/qae_cmd_fetch.sv {gold}/rtl/cmd/qae_cmd_cpl.sv {gold}/dv/mutants/qae_cmd_fetch_cpl.sv
prep -top qae_cmd_fetch_cpl
flatten
memory_map
opt_clean
rename qae_cmd_fetch_cpl gold
design -stash gold

read_slang -D SYNTHESIS -I {gate}/rtl/include --top qae_cmd_fetch_cpl {gate}/rtl/pkg/qae_pkg.sv {gate}/rtl/lib/qae_lib_pkg.sv {gate}/rtl/cmd/qae_cmd_pkg.sv {gate}/rtl/cmd/qae_cmd_check.sv {gate}/rtl/cmd/qae_cmd_fetch.sv {gate}/rtl/cmd/qae_cmd_cpl.sv {gate}/dv/mutants/qae_cmd_fetch_cpl.sv
prep -top qae_cmd_fetch_cpl
flatten
memory_map
opt_clean
rename qae_cmd_fetch_cpl gate
design -copy-from gold -as gold gold

# The signals that carry the changed detail stay unmatched, and the masked
# copies of the wrapper are matched in their place
equiv_make -blacklist {gold}/dv/mutants/M008.blacklist gold gate equiv
hierarchy -top equiv
# Stop if nothing was paired, because an empty proof passes
select -assert-min 1 t:$equiv
async2sync
equiv_struct
equiv_induct -seq 1
equiv_status -assert
