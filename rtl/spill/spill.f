rtl/spill/qae_spill_pkg.sv
rtl/spill/qae_spill_cost.sv
rtl/spill/qae_spill_code.sv
rtl/spill/qae_spill_pack.sv
rtl/spill/qae_spill_beat_queue.sv
rtl/spill/qae_spill_enc.sv
rtl/spill/qae_spill_fetch.sv
rtl/spill/qae_spill_parse.sv
rtl/spill/qae_spill_dec.sv
rtl/spill/qae_spill.sv
