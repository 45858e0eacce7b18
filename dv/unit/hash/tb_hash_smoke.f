+incdir+rtl/include
rtl/pkg/qae_pkg.sv
rtl/lib/qae_lib_pkg.sv
rtl/lib/qae_ram_noise.sv
rtl/lib/qae_ram_macro_1p.sv
rtl/lib/qae_ram_macro_1r1w.sv
rtl/lib/qae_ram_1p.sv
rtl/lib/qae_ram_1r1w.sv
rtl/lib/qae_fifo.sv
rtl/lib/qae_rr_arb.sv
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
dv/unit/hash/tb_hash_smoke.sv
