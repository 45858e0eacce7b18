-f dv/unit/cmd/tb_cmd.f
+define+QAE_TEST_GROUPS=4
