# qae_filter_pack against its copy with M035, read by scripts/run_mutants.py --prove
# LONG the proof had not finished after 50 minutes
[gold]
read_slang -D SYNTHESIS -I {gold}/rtl/include --top qae_filter_pack {gold}/rtl/pkg/qae_pkg.sv {gold}/rtl/filter/qae_filter_pack.sv
prep -top qae_filter_pack
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -I {gate}/rtl/include --top qae_filter_pack {gate}/rtl/pkg/qae_pkg.sv {gate}/rtl/filter/qae_filter_pack.sv
prep -top qae_filter_pack
memory_map
opt_clean

# One partition per signal rather than per bit, because the bit-level
# partitions of the wide row registers number in the thousands
[collect *]
group total
group take
group tail_q
group tail_emit
group row_valid_o
group row_o
group ready_o
group position
group packed_valid_q
group packed_row_q
group packed_row_d
group packed_ready
group packed_load
group packed_eos_q
group packed_count_q
group packed_count_d
group out_valid_q
group out_q
group out_free
group joined
group emit
group carry_q
group carry_count_q

# The quick sat strategy first, then the X-aware one of sby for what it
# leaves open
[strategy sat]
use sat
depth 2
timeout 120

# Most registers have no reset, so the X-aware check of sby is needed, and
# smtbmc proves the wide registers far sooner than abc pdr. Bitwuzla stops
# on an internal assertion in one partition, so yices is used
[strategy smt]
use sby
depth 2
engine smtbmc yices
