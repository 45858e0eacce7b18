# LONG the k-induction proof at 32 slots took 654.2 s in its last run, which does not fit the CI budget beside the other proofs
# KNOWN proved by k-induction in 654.2 s in its last run, close to the 900 s limit, and undecided at 900 s in the runs before
[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D QAE_FV_EVERY_SLOT -D QAE_FV_KEEP_BITS=4 -D QAE_FV_ONE_ROW_BITS=512 +incdir+rtl/include +incdir+formal rtl/pkg/qae_pkg.sv rtl/hash/qae_hash_pkg.sv formal/model/qae_ram_1r1w.sv rtl/hash/qae_hash_rob.sv formal/qae_fv_hash_rob.sv -G Slots=32 --top qae_fv_hash_rob
hierarchy -top qae_fv_hash_rob
proc
opt_expr -keepdc
opt_clean
opt -noff -keepdc
wreduce -keepdc
memory_collect
opt_clean
chformal -assert2assume c:*InvSlotAll* c:*InvRowAll* %u
chformal -assert -remove c:* c:*Order* c:*Inv* %u c:*InvSlotAny* %d %d

[files]
rtl/include/qae_assert.svh ../rtl/include/qae_assert.svh
formal/qae_fv.svh qae_fv.svh
rtl/pkg/qae_pkg.sv ../rtl/pkg/qae_pkg.sv
rtl/hash/qae_hash_pkg.sv ../rtl/hash/qae_hash_pkg.sv
rtl/hash/qae_hash_rob.sv ../rtl/hash/qae_hash_rob.sv
formal/model/qae_ram_1r1w.sv model/qae_ram_1r1w.sv
formal/qae_fv_hash_rob.sv qae_fv_hash_rob.sv
