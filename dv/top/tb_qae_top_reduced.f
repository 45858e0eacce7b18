// The engine at the reduced sizes of qae_pkg, for tests that do not need the full table or merge tree
+define+QAE_REDUCED
-f dv/top/tb_qae_top.f
