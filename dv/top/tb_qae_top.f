+define+QAE_JOIN_TESTS
-f rtl/lib.f
-f rtl/axi/axi.f
-f rtl/cmd/cmd.f
-f rtl/pagedec/pagedec.f
-f rtl/keynorm/keynorm.f
-f rtl/hash/hash.f
-f rtl/out/out.f
-f rtl/top/top.f
-f rtl/sort/sort.f
+incdir+dv/top
+incdir+dv/tb
+incdir+dv/top/filter
dv/tb/qae_tb_pkg.sv
dv/tb/qae_ref_pkg.sv
dv/tb/qae_ref_case.sv
dv/tb/qae_axil_if.sv
dv/tb/qae_env_pkg.sv
dv/tb/qae_axi_mem.sv
dv/unit/filter/qae_filter_model_pkg.sv
dv/top/tb_qae_top.sv
