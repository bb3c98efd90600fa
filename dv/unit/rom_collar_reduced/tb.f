+define+SM_CONFIG_REDUCED
-f dv/unit/rom_collar/tb.f
