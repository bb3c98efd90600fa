+define+SM_CONFIG_REDUCED
-f dv/tb/tb.f
