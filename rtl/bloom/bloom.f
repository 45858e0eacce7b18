rtl/bloom/qae_bloom.sv
