-f rtl/srg_reduced.f
-f rtl/srg_ram_models.f
