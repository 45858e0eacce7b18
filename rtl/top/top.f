-f rtl/filter/filter.f
-f rtl/bloom/bloom.f
-f rtl/spill/spill.f
-f rtl/part/part.f
rtl/top/qae_grace_skip.sv
rtl/top/qae_grace_route.sv
rtl/top/qae_grace_emit.sv
rtl/top/qae_grace_chunk.sv
rtl/top/qae_top_gates.sv
rtl/top/qae_top.sv
