+incdir+rtl/include
-f rtl/lib.f
-f rtl/bloom/bloom.f
dv/unit/bloom/tb_bloom.sv
