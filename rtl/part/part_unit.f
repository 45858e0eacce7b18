-f rtl/lib.f
-f rtl/part/part.f
