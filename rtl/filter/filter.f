rtl/filter/qae_filter_pack.sv
rtl/filter/qae_filter.sv
