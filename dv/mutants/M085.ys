# The spill packer against its copy with M085, read by
# scripts/run_mutants.py --prove
# LONG the proof did not finish within 15 minutes of wall time, most of it spent on the bits of the tail RAM model
read_slang -D SYNTHESIS -I {gold}/rtl/include --top qae_spill_pack_proof {gold}/rtl/pkg/qae_pkg.sv {gold}/rtl/lib/qae_lib_pkg.sv {gold}/rtl/lib/qae_ram_macro_1r1w.sv {gold}/rtl/lib/qae_ram_1r1w.sv {gold}/rtl/spill/qae_spill_pkg.sv {gold}/rtl/spill/qae_spill_pack.sv {gold}/dv/mutants/qae_spill_pack_proof.sv
prep -top qae_spill_pack_proof
flatten
memory_map
opt_clean
rename qae_spill_pack_proof gold
design -stash gold

read_slang -D SYNTHESIS -I {gate}/rtl/include --top qae_spill_pack_proof {gate}/rtl/pkg/qae_pkg.sv {gate}/rtl/lib/qae_lib_pkg.sv {gate}/rtl/lib/qae_ram_macro_1r1w.sv {gate}/rtl/lib/qae_ram_1r1w.sv {gate}/rtl/spill/qae_spill_pkg.sv {gate}/rtl/spill/qae_spill_pack.sv {gate}/dv/mutants/qae_spill_pack_proof.sv
prep -top qae_spill_pack_proof
flatten
memory_map
opt_clean
rename qae_spill_pack_proof gate
design -copy-from gold -as gold gold

# Only registers, ports and the masked copy are paired
select -set keep gold/t:*dff* %co1:+[Q] gold/w:* %i gold/x:* %u gold/w:proof_* %u
rename -hide gold/w:* @keep %d
select -set keep gate/t:*dff* %co1:+[Q] gate/w:* %i gate/x:* %u gate/w:proof_* %u
rename -hide gate/w:* @keep %d
equiv_make -blacklist {gold}/dv/mutants/M085.blacklist gold gate equiv
hierarchy -top equiv
# Stop if nothing was paired, because an empty proof passes
select -assert-min 1 t:$equiv
async2sync
equiv_simple
equiv_induct -seq 1
equiv_status -assert
