rtl/pagedec/qae_pagedec_pkg.sv
rtl/pagedec/qae_pagedec_fetch.sv
rtl/pagedec/qae_pagedec_parse.sv
rtl/pagedec/qae_pagedec_check.sv
rtl/pagedec/qae_pagedec_shift.sv
rtl/pagedec/qae_pagedec_recon.sv
rtl/pagedec/qae_pagedec_rice_step.sv
rtl/pagedec/qae_pagedec_lane.sv
rtl/pagedec/qae_pagedec_store.sv
rtl/pagedec/qae_pagedec_refetch.sv
rtl/pagedec/qae_pagedec_nullbuf.sv
rtl/pagedec/qae_pagedec_nulls.sv
rtl/pagedec/qae_pagedec_rows.sv
rtl/pagedec/qae_pagedec.sv
