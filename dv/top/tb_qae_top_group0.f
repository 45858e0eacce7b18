-f dv/top/tb_qae_top.f
+define+QAE_TEST_GROUPS=1031
