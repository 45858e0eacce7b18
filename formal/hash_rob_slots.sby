# LONG undecided at 32 slots, kept out of the CI budget until the invariants close
# KNOWN undecided: abc pdr at 32 slots proves every invariant but InvSlotAny, which stays open past 900 s
[options]
mode prove
depth 1

[engines]
abc pdr

[script]
read_slang -D FORMAL -D QAE_FV_KEEP_BITS=4 -D QAE_FV_ONE_ROW_BITS=512 +incdir+rtl/include +incdir+formal rtl/pkg/qae_pkg.sv rtl/hash/qae_hash_pkg.sv formal/model/qae_ram_1r1w.sv rtl/hash/qae_hash_rob.sv formal/qae_fv_hash_rob.sv -G Slots=32 --top qae_fv_hash_rob
hierarchy -top qae_fv_hash_rob
proc
opt_expr -keepdc
opt_clean
opt -noff -keepdc
wreduce -keepdc
memory_collect
opt_clean
chformal -assert -remove c:* c:*InvSlotAny* c:*InvRing* %u c:*InvBankRow* %u c:*InvHeadRel* %u c:*InvStreamEmpty* %u %d

[files]
rtl/include/qae_assert.svh ../rtl/include/qae_assert.svh
formal/qae_fv.svh qae_fv.svh
rtl/pkg/qae_pkg.sv ../rtl/pkg/qae_pkg.sv
rtl/hash/qae_hash_pkg.sv ../rtl/hash/qae_hash_pkg.sv
rtl/hash/qae_hash_rob.sv ../rtl/hash/qae_hash_rob.sv
formal/model/qae_ram_1r1w.sv model/qae_ram_1r1w.sv
formal/qae_fv_hash_rob.sv qae_fv_hash_rob.sv
