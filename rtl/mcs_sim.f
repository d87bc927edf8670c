-f rtl/mcs.f
-f rtl/models/models.f
