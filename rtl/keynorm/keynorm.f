rtl/keynorm/qae_keynorm_pkg.sv
rtl/keynorm/qae_keynorm_crc.sv
rtl/keynorm/qae_keynorm.sv
