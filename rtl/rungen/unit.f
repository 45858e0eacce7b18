-f rtl/lib.f
-f rtl/rungen/rungen.f
