[options]
mode bmc
depth 13

[engines]
abc scorr; dc2; bmc3

[script]
read_slang -D FORMAL +incdir+rtl/include +incdir+formal rtl/pkg/qae_pkg.sv rtl/merge/qae_merge_pkg.sv rtl/merge/qae_merge_window.sv rtl/merge/qae_merge_node.sv formal/qae_fv_merge_check.sv formal/qae_fv_merge.sv --top qae_fv_merge -G Ways=4 -G RunMax=1 -G KeyBits=1 -G Clears=0
hierarchy -top qae_fv_merge
proc
delete -output o:*
opt_expr -keepdc
opt_clean
opt -noff -keepdc
wreduce -keepdc
opt_clean
chformal -assert -remove c:* c:*Merge* %d
setundef -zero -init
async2sync
opt -keepdc -fast
opt_clean

[files]
rtl/include/qae_assert.svh ../rtl/include/qae_assert.svh
formal/qae_fv.svh qae_fv.svh
rtl/pkg/qae_pkg.sv ../rtl/pkg/qae_pkg.sv
rtl/merge/qae_merge_pkg.sv ../rtl/merge/qae_merge_pkg.sv
rtl/merge/qae_merge_window.sv ../rtl/merge/qae_merge_window.sv
rtl/merge/qae_merge_node.sv ../rtl/merge/qae_merge_node.sv
formal/qae_fv_merge_check.sv qae_fv_merge_check.sv
formal/qae_fv_merge.sv qae_fv_merge.sv
