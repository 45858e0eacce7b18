+incdir+rtl/include
-f rtl/lib.f
-f rtl/axi/axi.f
-f rtl/part/part.f
-f rtl/spill/spill.f
dv/unit/axi/qae_axi_tb_pkg.sv
dv/unit/axi/qae_axi_mem_model.sv
dv/unit/part/tb_part.sv
+define+TB_PART_SPILL_RTL
