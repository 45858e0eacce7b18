-f rtl/spill/spill_unit.f
+incdir+dv/tb
dv/unit/spill/qae_spill_model_pkg.sv
dv/unit/spill/tb_spill.sv
