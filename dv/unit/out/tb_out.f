+incdir+rtl/include
rtl/pkg/qae_pkg.sv
rtl/lib/qae_lib_pkg.sv
rtl/lib/qae_ram_noise.sv
rtl/lib/qae_ram_macro_1r1w.sv
rtl/lib/qae_ram_1r1w.sv
rtl/lib/qae_fifo.sv
rtl/out/qae_out_pkg.sv
rtl/out/qae_out_lineq.sv
rtl/out/qae_out.sv
dv/unit/out/tb_out.sv
