-f rtl/srg_full.f
-f rtl/srg_ram_models.f
