+incdir+rtl/include
-f rtl/lib.f
-f rtl/out/out.f
-f rtl/merge/merge.f
dv/unit/merge/tb_merge.sv
