+define+QAE_REDUCED
+incdir+rtl/include
-f rtl/lib.f
-f rtl/merge/merge.f
rtl/sort/qae_sort_pkg.sv
rtl/sort/qae_sort_write.sv
rtl/sort/qae_sort_pass.sv
dv/unit/sort/tb_sort_pass.sv
