# qae_merge against its copy with M052, at four ways, read by
# scripts/run_mutants.py --prove
read_slang -D SYNTHESIS -I {gold}/rtl/include --top qae_merge -G Ways=4 {gold}/rtl/pkg/qae_pkg.sv {gold}/rtl/lib/qae_lib_pkg.sv {gold}/rtl/lib/qae_ram_macro_1p.sv {gold}/rtl/lib/qae_ram_macro_1r1w.sv {gold}/rtl/lib/qae_ram_1p.sv {gold}/rtl/lib/qae_ram_1r1w.sv {gold}/rtl/lib/qae_rst_sync.sv {gold}/rtl/lib/qae_clk_gate.sv {gold}/rtl/lib/qae_fifo.sv {gold}/rtl/lib/qae_rr_arb.sv {gold}/rtl/out/qae_out_pkg.sv {gold}/rtl/merge/qae_merge_pkg.sv {gold}/rtl/merge/qae_merge_window.sv {gold}/rtl/merge/qae_merge_node.sv {gold}/rtl/merge/qae_merge_pool_free.sv {gold}/rtl/merge/qae_merge_pool_pick.sv {gold}/rtl/merge/qae_merge_fetch.sv {gold}/rtl/merge/qae_merge.sv
prep -top qae_merge
flatten
memory_map
opt_clean
rename qae_merge gold
design -stash gold

read_slang -D SYNTHESIS -I {gate}/rtl/include --top qae_merge -G Ways=4 {gate}/rtl/pkg/qae_pkg.sv {gate}/rtl/lib/qae_lib_pkg.sv {gate}/rtl/lib/qae_ram_macro_1p.sv {gate}/rtl/lib/qae_ram_macro_1r1w.sv {gate}/rtl/lib/qae_ram_1p.sv {gate}/rtl/lib/qae_ram_1r1w.sv {gate}/rtl/lib/qae_rst_sync.sv {gate}/rtl/lib/qae_clk_gate.sv {gate}/rtl/lib/qae_fifo.sv {gate}/rtl/lib/qae_rr_arb.sv {gate}/rtl/out/qae_out_pkg.sv {gate}/rtl/merge/qae_merge_pkg.sv {gate}/rtl/merge/qae_merge_window.sv {gate}/rtl/merge/qae_merge_node.sv {gate}/rtl/merge/qae_merge_pool_free.sv {gate}/rtl/merge/qae_merge_pool_pick.sv {gate}/rtl/merge/qae_merge_fetch.sv {gate}/rtl/merge/qae_merge.sv
prep -top qae_merge
flatten
memory_map
opt_clean
rename qae_merge gate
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
