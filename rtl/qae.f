-f rtl/lib.f
-f rtl/axi/axi.f
-f rtl/cmd/cmd.f
-f rtl/pagedec/pagedec.f
-f rtl/keynorm/keynorm.f
-f rtl/hash/hash.f
-f rtl/out/out.f
-f rtl/top/top.f
-f rtl/sort/sort.f
