-f rtl/lib.f
-f rtl/merge/merge.f
