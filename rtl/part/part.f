rtl/part/qae_part_pkg.sv
rtl/part/qae_part_count.sv
rtl/part/qae_part_alloc.sv
rtl/part/qae_part_stage.sv
rtl/part/qae_part_wcb.sv
rtl/part/qae_part.sv
