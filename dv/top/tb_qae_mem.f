+incdir+rtl/include
rtl/pkg/qae_pkg.sv
dv/tb/qae_tb_pkg.sv
dv/tb/qae_axil_if.sv
dv/tb/qae_ref_pkg.sv
dv/tb/qae_env_pkg.sv
dv/tb/qae_axi_mem.sv
dv/top/tb_qae_mem.sv
