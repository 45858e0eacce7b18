-f dv/unit/axi/tb_qae_axi.f
+define+QAE_TEST_GROUPS=8
