rtl/merge/qae_merge_pkg.sv
rtl/merge/qae_merge_window.sv
rtl/merge/qae_merge_node.sv
rtl/merge/qae_merge_pool_free.sv
rtl/merge/qae_merge_pool_pick.sv
rtl/merge/qae_merge_fetch.sv
rtl/merge/qae_merge.sv
