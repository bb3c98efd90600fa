+define+SM_CONFIG_PLAIN
-f dv/tb/tb.f
