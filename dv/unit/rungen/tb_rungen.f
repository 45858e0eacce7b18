+incdir+rtl/include
-f rtl/lib.f
-f rtl/rungen/rungen.f
dv/unit/rungen/tb_rungen.sv
