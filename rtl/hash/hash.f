rtl/hash/qae_hash_pkg.sv
rtl/hash/qae_hash_alloc.sv
rtl/hash/qae_hash_wset.sv
rtl/hash/qae_hash_dir.sv
rtl/hash/qae_hash_bank.sv
rtl/hash/qae_hash_walk_pipe.sv
rtl/hash/qae_hash_walk_dec.sv
rtl/hash/qae_hash_walk.sv
rtl/hash/qae_hash_commit.sv
rtl/hash/qae_hash_ins.sv
rtl/hash/qae_hash_scan.sv
rtl/hash/qae_hash_rob.sv
rtl/hash/qae_hash.sv
