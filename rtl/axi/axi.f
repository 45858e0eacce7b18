rtl/axi/qae_axi_pkg.sv
rtl/axi/qae_axi_dropq.sv
rtl/axi/qae_axi_bytecnt.sv
rtl/axi/qae_axi_rob.sv
rtl/axi/qae_axi_rd.sv
rtl/axi/qae_axi_wr.sv
rtl/axi/qae_axi.sv
