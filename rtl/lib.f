+incdir+rtl/include
rtl/pkg/qae_pkg.sv
rtl/lib/qae_lib_pkg.sv
rtl/lib/qae_ram_noise.sv
rtl/lib/qae_ram_macro_1p.sv
rtl/lib/qae_ram_macro_1r1w.sv
rtl/lib/qae_ram_1p.sv
rtl/lib/qae_ram_1p_bank.sv
rtl/lib/qae_ram_1r1w.sv
rtl/lib/qae_rst_sync.sv
rtl/lib/qae_clk_gate.sv
rtl/lib/qae_fifo.sv
rtl/lib/qae_rr_arb.sv
