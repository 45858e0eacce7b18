-f rtl/lib.f
+incdir+formal
rtl/axi/qae_axi_pkg.sv
rtl/hash/qae_hash_pkg.sv
rtl/part/qae_part_pkg.sv
rtl/merge/qae_merge_pkg.sv
rtl/axi/qae_axi_dropq.sv
rtl/axi/qae_axi_rob.sv
rtl/hash/qae_hash_rob.sv
rtl/part/qae_part_stage.sv
rtl/part/qae_part_wcb.sv
rtl/merge/qae_merge_window.sv
rtl/merge/qae_merge_node.sv
formal/qae_fv_axi_rob.sv
formal/qae_fv_hash_rob.sv
formal/qae_fv_part_stage.sv
formal/qae_fv_part_wcb.sv
formal/qae_fv_merge_check.sv
formal/qae_fv_merge.sv
dv/formal/tb_qae_fv.sv
