// The clock gates of qae_sort and qae_spill alone
-f rtl/lib.f
rtl/top/qae_top_gates.sv
