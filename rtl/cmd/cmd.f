rtl/cmd/qae_cmd_pkg.sv
rtl/cmd/qae_cmd_axil.sv
rtl/cmd/qae_cmd_regs.sv
rtl/cmd/qae_cmd_sched.sv
rtl/cmd/qae_cmd_check.sv
rtl/cmd/qae_cmd_rdport.sv
rtl/cmd/qae_cmd_fetch.sv
rtl/cmd/qae_cmd_tbl.sv
rtl/cmd/qae_cmd_grace_pairs.sv
rtl/cmd/qae_cmd_grace.sv
rtl/cmd/qae_cmd_seq.sv
rtl/cmd/qae_cmd_cpl.sv
rtl/cmd/qae_cmd.sv
