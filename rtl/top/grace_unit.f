// The grace stream routing, result emitter and chunk bitmap alone
-f rtl/lib.f
rtl/top/qae_grace_skip.sv
rtl/top/qae_grace_route.sv
rtl/top/qae_grace_emit.sv
rtl/top/qae_grace_chunk.sv
