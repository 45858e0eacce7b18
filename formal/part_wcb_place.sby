# FAULT-ENGINE abc bmc3
# FAULT-DEFINE QAE_FV_PARTS=2
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D QAE_FV_KEEP_BITS=1 -D QAE_FV_ONE_ROW_BITS=4096 +incdir+rtl/include +incdir+formal rtl/pkg/qae_pkg.sv rtl/part/qae_part_pkg.sv formal/model/qae_ram_1r1w.sv rtl/lib/qae_fifo.sv rtl/part/qae_part_wcb.sv formal/qae_fv_part_wcb.sv --top qae_fv_part_wcb
hierarchy -top qae_fv_part_wcb
proc
delete -output o:*
opt_expr -keepdc
opt_clean
opt -noff -keepdc
wreduce -keepdc
memory_collect
opt_clean
chformal -assert -remove c:* c:*Burst* c:*Place* %u c:*Pool* %u c:*InvDrain* %u c:*InvSpare* %u c:*InvIdRange* %u c:*InvData* %u c:*InvPort* %u c:*InvBeat* %u c:*InvTrack* %u %d
memory_map
opt -keepdc -fast
async2sync
techmap
opt -keepdc -fast
opt_clean

[files]
rtl/include/qae_assert.svh ../rtl/include/qae_assert.svh
formal/qae_fv.svh qae_fv.svh
rtl/pkg/qae_pkg.sv ../rtl/pkg/qae_pkg.sv
rtl/part/qae_part_pkg.sv ../rtl/part/qae_part_pkg.sv
rtl/lib/qae_fifo.sv ../rtl/lib/qae_fifo.sv
rtl/part/qae_part_wcb.sv ../rtl/part/qae_part_wcb.sv
formal/model/qae_ram_1r1w.sv model/qae_ram_1r1w.sv
formal/qae_fv_part_wcb.sv qae_fv_part_wcb.sv
