rtl/top/qae_top.sv
