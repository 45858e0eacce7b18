+define+QAE_REDUCED
-f rtl/lib.f
-f rtl/hash/hash.f
dv/unit/hash_v/qae_hash_model_pkg.sv
dv/unit/hash_v/tb_qae_hash_if.sv
dv/unit/hash_v/qae_hash_env_pkg.sv
dv/unit/hash_v/tb_qae_hash.sv
