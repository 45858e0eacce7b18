-f rtl/lib.f
-f syn/models/models.f
