+define+QAE_SYNTH_MACROS
-f rtl/lib.f
-f syn/models/models.f
dv/lib/tb_qae_lib.sv
