-f rtl/lib.f
+incdir+formal
rtl/axi/qae_axi_pkg.sv
rtl/hash/qae_hash_pkg.sv
rtl/axi/qae_axi_dropq.sv
rtl/axi/qae_axi_rob.sv
rtl/hash/qae_hash_rob.sv
formal/qae_fv_axi_rob.sv
formal/qae_fv_hash_rob.sv
dv/formal/tb_qae_fv.sv
