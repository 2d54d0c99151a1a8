+define+SRG_REDUCED
-f rtl/srg_full.f
