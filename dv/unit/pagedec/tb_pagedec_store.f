+incdir+rtl/include
rtl/pkg/qae_pkg.sv
rtl/lib/qae_lib_pkg.sv
rtl/lib/qae_ram_noise.sv
rtl/lib/qae_ram_macro_1p.sv
rtl/lib/qae_ram_macro_1r1w.sv
rtl/lib/qae_ram_1p.sv
rtl/lib/qae_ram_1r1w.sv
rtl/lib/qae_fifo.sv
-f rtl/pagedec/pagedec.f
dv/unit/pagedec/tb_pagedec_store.sv
