// The grace stream routing and result emitter alone
-f rtl/lib.f
rtl/top/qae_grace_skip.sv
rtl/top/qae_grace_route.sv
rtl/top/qae_grace_emit.sv
