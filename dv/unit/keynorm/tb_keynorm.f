+incdir+rtl/include
rtl/pkg/qae_pkg.sv
rtl/keynorm/qae_keynorm_pkg.sv
rtl/keynorm/qae_keynorm_crc.sv
rtl/keynorm/qae_keynorm.sv
dv/unit/keynorm/qae_keynorm_model_pkg.sv
dv/unit/keynorm/tb_keynorm.sv
