// The reorder buffer of the hash table alone
-f rtl/lib.f
rtl/hash/qae_hash_pkg.sv
rtl/hash/qae_hash_rob.sv
