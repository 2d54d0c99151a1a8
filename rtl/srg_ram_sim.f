+incdir+rtl
rtl/srg_ram_1r1w.v
rtl/srg_ram_1p.v
-f rtl/srg_ram_models.f
