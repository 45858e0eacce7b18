rtl/out/qae_out_pkg.sv
rtl/out/qae_out_lineq.sv
rtl/out/qae_out.sv
