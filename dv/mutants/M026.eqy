# qae_pagedec_parse against its copy with M026, read by scripts/run_mutants.py --prove
# LONG the proof took about 40 minutes of wall time on a loaded machine
[gold]
read_slang -D SYNTHESIS -I {gold}/rtl/include --top qae_pagedec_parse {gold}/rtl/pkg/qae_pkg.sv {gold}/rtl/lib/qae_lib_pkg.sv {gold}/rtl/pagedec/qae_pagedec_pkg.sv {gold}/rtl/pagedec/qae_pagedec_parse.sv
prep -top qae_pagedec_parse
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -I {gate}/rtl/include --top qae_pagedec_parse {gate}/rtl/pkg/qae_pkg.sv {gate}/rtl/lib/qae_lib_pkg.sv {gate}/rtl/pagedec/qae_pagedec_pkg.sv {gate}/rtl/pagedec/qae_pagedec_parse.sv
prep -top qae_pagedec_parse
memory_map
opt_clean

# One partition per signal rather than per bit
[collect *]
group act_d
group act_q
group arrived_i
group bhdr_d
group bhdr_end_d
group bhdr_ev_d
group bhdr_left_d
group bhdr_o
group bhdr_pos_d
group bm_ev_d
group bm_first_d
group bm_last_d
group bm_o
group bm_over_d
group bm_rows_d
group bm_values_d
group bm_word_d
group buf_raddr_o
group buf_rdata_i
group buf_re_o
group cfg_i
group clear_i
group clk_i
group ctx
group ctx_q
group ctype
group cwidth
group desc_o
group desc_push_o
group desc_space_i
group do_switch
group eligible
group free_slot_o
group free_valid_o
group fwd_d
group fwd_lane_d
group fwd_lane_q
group fwd_last_d
group fwd_last_q
group fwd_left_d
group fwd_left_q
group fwd_q
group lane_used
group line_o
group line_push2_o
group line_push_o
group line_space2_i
group line_space_i
group nctx
group next_act
group null_o
group null_push_o
group null_slot_o
group null_space_i
group ovr_ev_d
group ovr_o
group p
group pend_end_d
group pend_ev_d
group pend_o
group pend_pos_d
group phdr_d
group phdr_end_d
group phdr_ev_d
group phdr_next_row_d
group phdr_o
group phdr_pos_d
group phdr_rows_left_d
group pos
group refetch_o
group refetch_valid_o
group region_log2_i
group resv_quads_o
group resv_slot_o
group resv_valid_o
group rline_d
group rline_q
group rpend_d
group rpend_q
group rst_ni
group run_i
group send_ev_d
group send_o
group send_pos_d
group shift
group started_q
group store_ptr_i
group store_space_i
group total_i
group wcnt_d
group wcnt_q
group win_d
group win_q
group word0
group word1

# The quick sat strategy first, then the X-aware one of sby for what it
# leaves open
[strategy sat]
use sat
depth 2

[strategy smt]
use sby
depth 2
engine smtbmc yices
