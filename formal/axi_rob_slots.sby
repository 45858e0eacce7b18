[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D QAE_REDUCED -D QAE_FV_KEEP_BITS=4 +incdir+rtl/include +incdir+formal rtl/pkg/qae_pkg.sv rtl/axi/qae_axi_pkg.sv formal/model/qae_ram_1r1w.sv rtl/axi/qae_axi_dropq.sv rtl/axi/qae_axi_rob.sv formal/qae_fv_axi_rob.sv --top qae_fv_axi_rob
hierarchy -top qae_fv_axi_rob
proc
opt_expr -keepdc
opt_clean
opt -noff -keepdc
wreduce -keepdc
memory_collect
opt_clean
chformal -assert -remove c:* c:*Slot* c:*InvRing* %u %d

[files]
rtl/include/qae_assert.svh ../rtl/include/qae_assert.svh
formal/qae_fv.svh qae_fv.svh
rtl/pkg/qae_pkg.sv ../rtl/pkg/qae_pkg.sv
rtl/axi/qae_axi_pkg.sv ../rtl/axi/qae_axi_pkg.sv
rtl/axi/qae_axi_dropq.sv ../rtl/axi/qae_axi_dropq.sv
rtl/axi/qae_axi_rob.sv ../rtl/axi/qae_axi_rob.sv
formal/model/qae_ram_1r1w.sv model/qae_ram_1r1w.sv
formal/qae_fv_axi_rob.sv qae_fv_axi_rob.sv
