+incdir+rtl/include
-f rtl/lib.f
-f rtl/axi/axi.f
-f rtl/part/part.f
dv/tb/qae_tb_pkg.sv
dv/tb/qae_axil_if.sv
dv/tb/qae_ref_pkg.sv
dv/tb/qae_env_pkg.sv
dv/tb/qae_axi_mem.sv
dv/unit/axi/qae_axi_tb_pkg.sv
dv/unit/part/tb_part_spill_model.sv
dv/unit/part/tb_part.sv
