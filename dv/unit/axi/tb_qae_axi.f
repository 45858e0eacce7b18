+incdir+rtl/include
-f rtl/lib.f
-f rtl/axi/axi.f
dv/tb/qae_tb_pkg.sv
dv/tb/qae_axil_if.sv
dv/tb/qae_ref_pkg.sv
dv/tb/qae_env_pkg.sv
dv/tb/qae_axi_mem.sv
dv/unit/axi/qae_axi_tb_pkg.sv
dv/unit/axi/tb_qae_axi.sv
