+incdir+rtl/include
-f rtl/lib.f
-f rtl/axi/axi.f
dv/unit/axi/qae_axi_tb_pkg.sv
dv/unit/axi/qae_axi_mem_model.sv
dv/unit/axi/tb_qae_axi.sv
