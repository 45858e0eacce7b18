-f rtl/rungen/rungen.f
rtl/merge/qae_merge_pool_free.sv
rtl/merge/qae_merge_pool_pick.sv
rtl/merge/qae_merge_fetch.sv
rtl/merge/qae_merge.sv
rtl/sort/qae_sort_pkg.sv
rtl/sort/qae_sort_write.sv
rtl/sort/qae_sort_pass.sv
rtl/sort/qae_sort.sv
