-f rtl/filter/filter.f
-f rtl/bloom/bloom.f
rtl/top/qae_top.sv
