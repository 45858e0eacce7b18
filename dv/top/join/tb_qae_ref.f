+incdir+rtl/include
rtl/pkg/qae_pkg.sv
dv/tb/qae_tb_pkg.sv
dv/tb/qae_ref_pkg.sv
dv/tb/qae_ref_case.sv
dv/top/join/tb_qae_ref.sv
