# The page parser and its checker together against their copy with M029, read by
# scripts/run_mutants.py --prove
# LONG the proof took 2,900 s of wall time and 1,312 s of CPU
[gold]
read_slang -D SYNTHESIS -I {gold}/rtl/include --top qae_pagedec_parse_check {gold}/rtl/pkg/qae_pkg.sv {gold}/rtl/lib/qae_lib_pkg.sv {gold}/rtl/pagedec/qae_pagedec_pkg.sv {gold}/rtl/pagedec/qae_pagedec_parse.sv {gold}/rtl/pagedec/qae_pagedec_check.sv {gold}/dv/mutants/qae_pagedec_parse_check.sv
prep -top qae_pagedec_parse_check
flatten
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -I {gate}/rtl/include --top qae_pagedec_parse_check {gate}/rtl/pkg/qae_pkg.sv {gate}/rtl/lib/qae_lib_pkg.sv {gate}/rtl/pagedec/qae_pagedec_pkg.sv {gate}/rtl/pagedec/qae_pagedec_parse.sv {gate}/rtl/pagedec/qae_pagedec_check.sv {gate}/dv/mutants/qae_pagedec_parse_check.sv
prep -top qae_pagedec_parse_check
flatten
memory_map
opt_clean

# The mutant changes the header position of the parser's check event, and the
# checker's copy of it, in cycles without a page header event. These signals are
# left unmatched, so the proof shows that no output and no other register changes.
# The event's valid bit is left unmatched as well. Matched, it would be a free
# input of the checker's partition, set in cycles where the parser loads no
# position, which gives a false difference.
[match *]
gold-nomatch *phdr_pos_d
gate-nomatch *phdr_pos_d
gold-nomatch *phdr_ev_d
gate-nomatch *phdr_ev_d
gold-nomatch *phdr_o
gate-nomatch *phdr_o
gold-nomatch phdr_chk
gate-nomatch phdr_chk
gold-nomatch *phdr_i
gate-nomatch *phdr_i
gold-nomatch *phdr_q
gate-nomatch *phdr_q
gold-nomatch *phdr_bad
gate-nomatch *phdr_bad

# One partition per signal rather than per bit
[collect *]
group u_parse.act_d
group u_parse.act_q
group u_parse.arrived_i
group u_parse.bhdr_d
group u_parse.bhdr_end_d
group u_parse.bhdr_ev_d
group u_parse.bhdr_left_d
group u_parse.bhdr_o
group u_parse.bhdr_pos_d
group u_parse.bm_ev_d
group u_parse.bm_first_d
group u_parse.bm_last_d
group u_parse.bm_o
group u_parse.bm_over_d
group u_parse.bm_rows_d
group u_parse.bm_values_d
group u_parse.bm_word_d
group u_parse.buf_raddr_o
group u_parse.buf_rdata_i
group u_parse.buf_re_o
group u_parse.cfg_i
group u_parse.clear_i
group u_parse.clk_i
group u_parse.ctx
group u_parse.ctx_q
group u_parse.ctype
group u_parse.cwidth
group u_parse.desc_o
group u_parse.desc_push_o
group u_parse.desc_space_i
group u_parse.do_switch
group u_parse.eligible
group u_parse.free_slot_o
group u_parse.free_valid_o
group u_parse.fwd_d
group u_parse.fwd_lane_d
group u_parse.fwd_lane_q
group u_parse.fwd_last_d
group u_parse.fwd_last_q
group u_parse.fwd_left_d
group u_parse.fwd_left_q
group u_parse.fwd_q
group u_parse.lane_used
group u_parse.line_o
group u_parse.line_push2_o
group u_parse.line_push_o
group u_parse.line_space2_i
group u_parse.line_space_i
group u_parse.nctx
group u_parse.next_act
group u_parse.null_o
group u_parse.null_push_o
group u_parse.null_slot_o
group u_parse.null_space_i
group u_parse.ovr_ev_d
group u_parse.ovr_o
group u_parse.p
group u_parse.pend_end_d
group u_parse.pend_ev_d
group u_parse.pend_o
group u_parse.pend_pos_d
group u_parse.phdr_d
group u_parse.phdr_end_d
group u_parse.phdr_next_row_d
group u_parse.phdr_rows_left_d
group u_parse.pos
group u_parse.refetch_o
group u_parse.refetch_valid_o
group u_parse.region_log2_i
group u_parse.resv_quads_o
group u_parse.resv_slot_o
group u_parse.resv_valid_o
group u_parse.rline_d
group u_parse.rline_q
group u_parse.rpend_d
group u_parse.rpend_q
group u_parse.rst_ni
group u_parse.run_i
group u_parse.send_ev_d
group u_parse.send_o
group u_parse.send_pos_d
group u_parse.shift
group u_parse.started_q
group u_parse.store_ptr_i
group u_parse.store_space_i
group u_parse.total_i
group u_parse.wcnt_d
group u_parse.wcnt_q
group u_parse.win_d
group u_parse.win_q
group u_parse.word0
group u_parse.word1
group u_check.bhdr_bad
group u_check.bhdr_i
group u_check.bhdr_q
group u_check.bm2_ev_q
group u_check.bm2_first_q
group u_check.bm2_last_q
group u_check.bm2_nulls_q
group u_check.bm2_rows_q
group u_check.bm2_values_q
group u_check.bm_acc_q
group u_check.bm_bad
group u_check.bm_i
group u_check.bm_q
group u_check.c1_bad
group u_check.c1_loc
group u_check.col_done_q
group u_check.done_pipe_q
group u_check.err_loc_q
group u_check.err_q
group u_check.ovr_i
group u_check.ovr_q
group u_check.pend_bad
group u_check.pend_i
group u_check.pend_q
group u_check.send_bad
group u_check.send_i
group u_check.send_q

[strategy sat]
use sat
depth 2
timeout 120

[strategy smt]
use sby
depth 2
engine smtbmc yices
