# Descriptor fetch and completion writer together against their copy with M008, read by
# scripts/run_mutants.py --prove
[gold]
read_slang -D SYNTHESIS -I {gold}/rtl/include --top qae_cmd_fetch_cpl {gold}/rtl/pkg/qae_pkg.sv {gold}/rtl/lib/qae_lib_pkg.sv {gold}/rtl/cmd/qae_cmd_pkg.sv {gold}/rtl/cmd/qae_cmd_check.sv {gold}/rtl/cmd/qae_cmd_fetch.sv {gold}/rtl/cmd/qae_cmd_cpl.sv {gold}/dv/mutants/qae_cmd_fetch_cpl.sv
prep -top qae_cmd_fetch_cpl
flatten
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -I {gate}/rtl/include --top qae_cmd_fetch_cpl {gate}/rtl/pkg/qae_pkg.sv {gate}/rtl/lib/qae_lib_pkg.sv {gate}/rtl/cmd/qae_cmd_pkg.sv {gate}/rtl/cmd/qae_cmd_check.sv {gate}/rtl/cmd/qae_cmd_fetch.sv {gate}/rtl/cmd/qae_cmd_cpl.sv {gate}/dv/mutants/qae_cmd_fetch_cpl.sv
prep -top qae_cmd_fetch_cpl
flatten
memory_map
opt_clean

# The mutant changes the error detail of a descriptor that passes its checks.
# The detail and the fetch slot that holds it are left unmatched, with the slot
# state, so the proof shows that the detail of a passing descriptor never reaches
# the completion writer.
[match *]
gold-nomatch *detail_d
gate-nomatch *detail_d
gold-nomatch u_fetch.u_check.detail_o
gate-nomatch u_fetch.u_check.detail_o
gold-nomatch *check_detail
gate-nomatch *check_detail
gold-nomatch *rec_q
gate-nomatch *rec_q
gold-nomatch u_fetch.state_q
gate-nomatch u_fetch.state_q
gold-nomatch *rej_req*
gate-nomatch *rej_req*
gold-nomatch u_cpl.take_req
gate-nomatch u_cpl.take_req

# One partition per signal rather than per bit
[collect *]
group base_i
group beat_data_i
group busy_queue_o
group desc_o
group done_res_o
group job_req_i
group queue_i
group wr_data_o
group wr_err_i
group wr_req_o
group u_cpl.req_q
group u_cpl.resp_q
group u_cpl.settle_q
group u_cpl.state_q
group u_fetch.addr_q
group u_fetch.base_q
group u_fetch.desc_q
group u_fetch.index_q
group u_fetch.job_queue_q
group u_fetch.queue_q
group u_fetch.u_check.code_d
group u_fetch.u_check.code_o
group u_fetch.u_check.flags_d
group u_fetch.u_check.flags_q
group u_fetch.u_check.key_bytes
group u_fetch.u_check.key_used

# The slot state and its record form one partition that needs an invariant
# (a rejected slot holds the detail of its error), which pdr finds and
# k-induction does not
[strategy sat]
use sat
depth 2
timeout 120

[strategy pdr]
use sby
engine abc pdr
