+incdir+rtl/include
rtl/axi/qae_axi_bytecnt.sv
dv/unit/axi/tb_qae_axi_bytecnt.sv
