+incdir+rtl/include
-f rtl/lib.f
-f rtl/axi/axi.f
-f rtl/part/part.f
rtl/pagedec/qae_pagedec_pkg.sv
rtl/pagedec/qae_pagedec_shift.sv
rtl/pagedec/qae_pagedec_recon.sv
rtl/pagedec/qae_pagedec_rice_step.sv
rtl/pagedec/qae_pagedec_lane.sv
rtl/keynorm/qae_keynorm_pkg.sv
rtl/keynorm/qae_keynorm_crc.sv
-f rtl/spill/spill.f
dv/tb/qae_tb_pkg.sv
dv/tb/qae_axil_if.sv
dv/tb/qae_ref_pkg.sv
dv/tb/qae_env_pkg.sv
dv/tb/qae_axi_mem.sv
dv/unit/axi/qae_axi_tb_pkg.sv
dv/unit/part/tb_part.sv
+define+TB_PART_SPILL_RTL
