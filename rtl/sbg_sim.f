-f rtl/models.f
-f rtl/sbg_top.f
