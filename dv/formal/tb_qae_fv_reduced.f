+define+QAE_REDUCED
-f dv/formal/tb_qae_fv.f
