-f rtl/lib.f
dv/lib/tb_qae_lib.sv
