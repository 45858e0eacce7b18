+incdir+rtl/include
rtl/pkg/qae_pkg.sv
-f rtl/filter/filter.f
dv/unit/filter/qae_filter_model_pkg.sv
dv/unit/filter/tb_filter.sv
