rtl/merge/qae_merge_pkg.sv
rtl/rungen/qae_rungen_pkg.sv
rtl/merge/qae_merge_window.sv
rtl/merge/qae_merge_node.sv
rtl/rungen/qae_rungen_intake.sv
rtl/rungen/qae_rungen_commute.sv
rtl/rungen/qae_rungen_bitonic.sv
rtl/rungen/qae_rungen_buffer.sv
rtl/rungen/qae_rungen_level.sv
rtl/rungen/qae_rungen_write.sv
rtl/rungen/qae_rungen.sv
