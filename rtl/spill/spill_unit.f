// The spill unit alone, with the lanes and hashing it borrows
-f rtl/lib.f
rtl/pagedec/qae_pagedec_pkg.sv
rtl/pagedec/qae_pagedec_shift.sv
rtl/pagedec/qae_pagedec_recon.sv
rtl/pagedec/qae_pagedec_rice_step.sv
rtl/pagedec/qae_pagedec_lane.sv
rtl/keynorm/qae_keynorm_pkg.sv
rtl/keynorm/qae_keynorm_crc.sv
-f rtl/spill/spill.f
